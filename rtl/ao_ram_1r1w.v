// =============================================================================
// ao_ram_1r1w.v : 1R1W RAM wrapper
// =============================================================================
module ao_ram_1r1w #(
    parameter integer WIDTH   = 16,
    parameter integer DEPTH   = 1024,
    parameter integer LATENCY = 1,
    parameter integer WORDS   = 1,
    // derived, leave at their defaults
    parameter integer ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer RD_AW   = ADDR_W + $clog2(WORDS)
) (
    clk,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_wr_mask
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire ram_rd_en;
  input wire [RD_AW-1:0] ram_rd_addr;
  output wire [WIDTH-1:0] ram_rd_data;
  input wire ram_wr_en;
  input wire [ADDR_W-1:0] ram_wr_addr;
  input wire [WIDTH-1:0] ram_wr_data;
  input wire [WIDTH-1:0] ram_wr_mask;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam [ADDR_W:0] DEPTH_END = DEPTH[ADDR_W:0];

  // Word select of the read port, below the row address
  localparam integer WORD_SEL_W = RD_AW - ADDR_W;
  localparam integer WORD_BITS = WIDTH / WORDS;
  localparam integer SEL_BITS = (WORD_SEL_W > 0) ? WORD_SEL_W : 1;

`ifdef AO_USE_MACROS
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer ARRAY_BITS = WIDTH * DEPTH;
  localparam integer USE_MACROS = (ARRAY_BITS > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  // Macro tiles: 128 x 64 register files, narrow words packed per row
  localparam integer MACRO_ROWS = 128;
  localparam integer MACRO_ROW_W = 7;
  localparam integer MACRO_BITS = 64;
  localparam integer PACK = (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
  localparam integer PACK_W = (PACK == 8) ? 3 : (PACK == 4) ? 2 : (PACK == 2) ? 1 : 0;
  localparam integer SLOT_W = (PACK_W > 0) ? PACK_W : 1;
  localparam integer COLUMNS = (WIDTH * PACK + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer ROW_BITS = COLUMNS * MACRO_BITS;
  localparam integer ROWS = (DEPTH + PACK - 1) / PACK;
  localparam integer TILES = (ROWS + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam integer TILE_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam integer ROW_AW = ADDR_W + MACRO_ROW_W;

  wire [ADDR_W-1:0] rd_row_addr = ram_rd_addr[RD_AW-1-:ADDR_W];
  wire [SEL_BITS-1:0] rd_word_sel;
  wire [WIDTH-1:0] rd_word_mux;

  // Row rotated so that the selected word sits in the low bits
  function automatic [WIDTH-1:0] rotate_row;
    input [WIDTH-1:0] row;
    input [SEL_BITS-1:0] sel;
    integer word;
    begin
      rotate_row = row;
      for (word = 1; word < WORDS; word = word + 1) begin
        if (sel == word[SEL_BITS-1:0]) begin
          rotate_row = (row >> (word * WORD_BITS)) | (row << (WIDTH - word * WORD_BITS));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // An instance of a module that does not exist stops elaboration, which
  // Verilog-2005 has no system task for.
  generate
    if ((LATENCY != 1) && (LATENCY != 2)) begin : g_bad_latency
      ao_ram_1r1w_latency_must_be_1_or_2 u_stop ();
    end
    if ((WORDS < 1) || (WORDS * WORD_BITS != WIDTH) || ((1 << WORD_SEL_W) != WORDS)) begin : g_bad_words
      ao_ram_1r1w_words_must_split_the_row u_stop ();
    end
  endgenerate

  generate
    if (WORD_SEL_W > 0) begin : g_word_sel
      assign rd_word_sel = ram_rd_addr[WORD_SEL_W-1:0];
    end else begin : g_no_word_sel
      assign rd_word_sel = 1'b0;
    end
  endgenerate

  generate
    if (USE_MACROS == 0) begin : g_array
      // =======================================================================
      // Behavioral array or flops
      // =======================================================================
      reg [WIDTH-1:0] array_q[0:DEPTH-1];
      reg [WIDTH-1:0] rd_word_s1;

      always @(posedge clk) begin
        if (ram_wr_en && ({1'b0, ram_wr_addr} < DEPTH_END)) begin
          array_q[ram_wr_addr] <= (array_q[ram_wr_addr] & ~ram_wr_mask)
                                | (ram_wr_data & ram_wr_mask);
        end
      end

      always @(posedge clk) begin
        // An address past the last word reads zero, so a depth that is not a
        // power of two has a defined result.
        if (ram_rd_en) begin
          rd_word_s1 <= ({1'b0, rd_row_addr} < DEPTH_END) ?
              rotate_row(array_q[rd_row_addr], rd_word_sel) : {WIDTH{1'b0}};
        end
      end

      assign rd_word_mux = rd_word_s1;

    end else begin : g_macros
      // =======================================================================
      // Macro tiles
      // =======================================================================
      // Only the tile and slot fields of the row index are used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_AW-1:0] rd_row = {{MACRO_ROW_W{1'b0}}, rd_row_addr} >> PACK_W;
      wire [ROW_AW-1:0] wr_row = {{MACRO_ROW_W{1'b0}}, ram_wr_addr} >> PACK_W;
      /* verilator lint_on UNUSEDSIGNAL */

      wire [MACRO_ROW_W-1:0] rd_macro_addr = rd_row[MACRO_ROW_W-1:0];
      wire [MACRO_ROW_W-1:0] wr_macro_addr = wr_row[MACRO_ROW_W-1:0];
      wire [TILE_W-1:0] rd_tile = rd_row[MACRO_ROW_W+:TILE_W];
      wire [TILE_W-1:0] wr_tile = wr_row[MACRO_ROW_W+:TILE_W];
      wire [SLOT_W-1:0] rd_slot;
      wire [SLOT_W-1:0] wr_slot;

      reg [TILE_W-1:0] rd_tile_s1;
      reg [SLOT_W-1:0] rd_slot_s1;
      reg [SEL_BITS-1:0] rd_word_sel_s1;

      wire [ROW_BITS-1:0] wr_row_data;
      wire [ROW_BITS-1:0] wr_row_mask;
      wire [TILES*ROW_BITS-1:0] rd_rows;
      wire [ROW_BITS-1:0] rd_row_data;

      genvar slot;
      genvar tile;
      genvar column;

      // Slot of the word within its row
      if (PACK_W > 0) begin : g_slot
        assign rd_slot = rd_row_addr[SLOT_W-1:0];
        assign wr_slot = ram_wr_addr[SLOT_W-1:0];
      end else begin : g_no_slot
        assign rd_slot = 1'b0;
        assign wr_slot = 1'b0;
      end

      // Write data replicated, mask steered to the slot
      for (slot = 0; slot < PACK; slot = slot + 1) begin : g_pack
        assign wr_row_data[slot*WIDTH+:WIDTH] = ram_wr_data;
        assign wr_row_mask[slot*WIDTH+:WIDTH] = (wr_slot == slot) ? ram_wr_mask : {WIDTH{1'b0}};
      end

      if (ROW_BITS > PACK * WIDTH) begin : g_pad
        assign wr_row_data[ROW_BITS-1:PACK*WIDTH] = {(ROW_BITS - PACK * WIDTH) {1'b0}};
        assign wr_row_mask[ROW_BITS-1:PACK*WIDTH] = {(ROW_BITS - PACK * WIDTH) {1'b0}};
      end

      // Tile array
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        wire tile_rd_en = ram_rd_en && (rd_tile == tile);
        wire tile_wr_en = ram_wr_en && (wr_tile == tile);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_rows[tile*ROW_BITS+column*MACRO_BITS+:MACRO_BITS]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_row_data[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in (wr_row_mask[column*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      // Read select, held until the next read
      always @(posedge clk) begin
        if (ram_rd_en) begin
          rd_tile_s1     <= rd_tile;
          rd_slot_s1     <= rd_slot;
          rd_word_sel_s1 <= rd_word_sel;
        end
      end

      // Read mux tree
      assign rd_row_data = rd_rows[rd_tile_s1*ROW_BITS+:ROW_BITS];
      assign rd_word_mux = rotate_row(rd_row_data[rd_slot_s1*WIDTH+:WIDTH], rd_word_sel_s1);
    end
  endgenerate

  // ===========================================================================
  // Output register
  // ===========================================================================
  // The stage loads every cycle; its input only changes on a read, so the
  // data still holds between reads without an enable flop that needs reset.
  generate
    if (LATENCY == 2) begin : g_latency2
      reg [WIDTH-1:0] rd_word_s2;

      always @(posedge clk) begin
        rd_word_s2 <= rd_word_mux;
      end

      assign ram_rd_data = rd_word_s2;
    end else begin : g_latency1
      assign ram_rd_data = rd_word_mux;
    end
  endgenerate

endmodule
