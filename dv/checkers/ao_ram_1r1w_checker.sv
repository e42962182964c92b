// =============================================================================
// ao_ram_1r1w_checker.sv : RAM wrapper assertions
// =============================================================================
module ao_ram_1r1w_checker #(
    parameter integer WIDTH   = 16,
    parameter integer DEPTH   = 1024,
    parameter integer LATENCY = 1,
    parameter integer WORDS   = 1,
    parameter integer ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer RD_AW   = ADDR_W + $clog2(WORDS)
) (
    input wire              clk,
    input wire              ram_rd_en,
    input wire [ RD_AW-1:0] ram_rd_addr,
    input wire [ WIDTH-1:0] ram_rd_data,
    input wire              ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr,
    input wire [ WIDTH-1:0] ram_wr_mask
);

  // ===========================================================================
  // Written bits
  // ===========================================================================
  localparam integer WORD_BITS = WIDTH / WORDS;

  reg [WIDTH-1:0] written_q[0:DEPTH-1];

  wire [ADDR_W-1:0] rd_row = ram_rd_addr[RD_AW-1-:ADDR_W];
  wire [RD_AW-1:0] rd_word = ram_rd_addr % WORDS;
  wire [WIDTH-1:0] written_row = written_q[rd_row];
  wire [WIDTH-1:0] written_rotated = (WORDS == 1) ? written_row
      : (written_row >> (rd_word * WORD_BITS)) | (written_row << (WIDTH - rd_word * WORD_BITS));

  reg [WIDTH-1:0] known_s1;
  reg [WIDTH-1:0] known_s2;
  wire [WIDTH-1:0] known_out = (LATENCY == 2) ? known_s2 : known_s1;

  // Checker state starts known, the RAM itself does not
  initial begin
    for (int i = 0; i < DEPTH; i++) written_q[i] = '0;
    known_s1 = '0;
    known_s2 = '0;
  end

  // A read of the word written on the same edge is undefined, because the
  // macros leave a row read and written together undefined. Its user must
  // discard it, which the scoreboard checks. The read data is the row turned
  // so that the addressed word is lowest.
  always @(posedge clk) begin
    if (ram_rd_en) known_s1 <= (ram_wr_en && ram_wr_addr == rd_row) ? '0 : written_rotated;
    known_s2 <= known_s1;
    if (ram_wr_en) written_q[ram_wr_addr] <= written_q[ram_wr_addr] | ram_wr_mask;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_rd_addr_range :
  assert property (@(posedge clk) ram_rd_en |-> rd_row < DEPTH)
  else $error("read row %0d beyond depth %0d", rd_row, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) ram_wr_en |-> ram_wr_addr < DEPTH)
  else $error("write address %0d beyond depth %0d", ram_wr_addr, DEPTH);

  a_rd_known :
  assert property (@(posedge clk) (|known_out) |-> !$isunknown(ram_rd_data & known_out))
  else $error("unknown read data in written bits");

  a_ctl_known :
  assert property (@(posedge clk) !$isunknown({ram_rd_en, ram_wr_en}))
  else $error("unknown RAM enable");

endmodule

bind ao_ram_1r1w ao_ram_1r1w_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LATENCY(LATENCY),
    .WORDS  (WORDS)
) u_ao_ram_1r1w_checker (
    .clk        (clk),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_rd_data(ram_rd_data),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_mask(ram_wr_mask)
);
