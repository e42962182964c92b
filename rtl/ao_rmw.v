// =============================================================================
// ao_rmw.v : accumulator bank with read-modify-write
// =============================================================================
module ao_rmw #(
    parameter integer BANK_AW     = 10,
    parameter integer DEPTH       = 1 << BANK_AW,
    parameter integer RAM_LATENCY = 1,
    // Derived, keep the default
    parameter integer ACC_W       = 32
) (
    clk,
    rst_n,
    arb_bank_valid,
    arb_bank_payload,
    dir_sel,
    dir_rd_en,
    dir_rd_addr,
    dir_wr_en,
    dir_wr_addr,
    dir_wr_data,
    dir_wr_mask,
    rmw_rd_data,
    rmw_sat_pulse,
    rmw_inc_pulse,
    rmw_idle
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire arb_bank_valid;
  input wire [BANK_AW+ACC_W-1:0] arb_bank_payload;
  input wire dir_sel;
  input wire dir_rd_en;
  input wire [BANK_AW-1:0] dir_rd_addr;
  input wire dir_wr_en;
  input wire [BANK_AW-1:0] dir_wr_addr;
  input wire [ACC_W-1:0] dir_wr_data;
  input wire [ACC_W-1:0] dir_wr_mask;
  output wire [ACC_W-1:0] rmw_rd_data;
  output reg rmw_sat_pulse;
  output reg rmw_inc_pulse;
  output wire rmw_idle;

  // ---------------------------------------------------------------------------
  // Pipeline layout
  // ---------------------------------------------------------------------------
  // An increment reads its word in s0, adds in s(RAM_LATENCY + 1) and writes
  // in the write-back stage wb. The adder's base is chosen one stage ahead,
  // from the RAM word and the older results, so the adder stage only picks
  // between that word and the result of the add just before it. A read
  // issued up to RAM_LATENCY + 2 cycles after an older increment to the same
  // word misses that write, so the results of the last RAM_LATENCY + 2 adds
  // are kept for forwarding (history entry 0 is wb). The forward select is
  // decided in s0 and travels with the increment.
  //
  // The RAM holds two words a row and every write-back writes the whole row,
  // because a macro row read on the edge that writes it returns undefined
  // data, also in the columns that are not written. Forwarding therefore
  // works on rows: the word's neighbour travels with it and a hit on either
  // word of a row forwards both.
  localparam integer PIPE = RAM_LATENCY + 1;
  localparam integer HISTORY = PIPE + 1;
  localparam integer SOURCES = HISTORY + 1;
  localparam integer ROW_AW = BANK_AW - 1;
  localparam integer ROW_W = 2 * ACC_W;
  localparam integer ROW_DEPTH = DEPTH / 2;

  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};
  localparam [ROW_W-1:0] ROW_MAX = {ROW_W{1'b1}};
  localparam [HISTORY-1:0] HIST_ONE = 1;

  // An instance of a module that does not exist stops elaboration.
  generate
    if ((DEPTH % 2 != 0) || (BANK_AW < 2)) begin : g_bad_depth
      ao_rmw_depth_must_be_even u_stop ();
    end
  endgenerate

  wire [BANK_AW-1:0] rmw_addr_s0 = arb_bank_payload[0+:BANK_AW];
  wire [ROW_AW-1:0] rmw_row_s0 = rmw_addr_s0[BANK_AW-1:1];
  wire [ACC_W-1:0] rmw_inc_s0 = arb_bank_payload[BANK_AW+:ACC_W];
  wire rmw_valid_s0 = arb_bank_valid & ~dir_sel;

  // Element k is stage s(k+1)
  reg [PIPE-1:0] rmw_valid_s;
  reg [PIPE*BANK_AW-1:0] rmw_addr_s;
  reg [PIPE*ACC_W-1:0] rmw_inc_s;
  reg [PIPE*SOURCES-1:0] rmw_sel_s;

  // The written word and its neighbour
  reg rmw_valid_wb;
  reg [BANK_AW-1:0] rmw_addr_wb;
  reg [ACC_W-1:0] rmw_data_wb;
  reg [ACC_W-1:0] rmw_other_wb;
  wire    [        ROW_W-1:0] rmw_row_wb = rmw_addr_wb[0] ? {rmw_data_wb, rmw_other_wb}
                                                          : {rmw_other_wb, rmw_data_wb};

  // Element k is history entry k + 1
  reg [PIPE*ROW_W-1:0] rmw_hist;
  wire [HISTORY*ROW_W-1:0] rmw_hist_all = {rmw_hist, rmw_row_wb};

  // ---------------------------------------------------------------------------
  // Forward select
  // ---------------------------------------------------------------------------
  // The increment in stage s(k+1) now becomes history entry k when this one
  // adds, and the one in wb becomes the oldest entry. The youngest hit wins,
  // and the top select bit takes the RAM row when nothing hits.
  reg [HISTORY-1:0] rmw_hit_s0;
  wire [HISTORY-1:0] rmw_fwd_s0 = rmw_hit_s0 & (~rmw_hit_s0 + HIST_ONE);
  wire [SOURCES-1:0] rmw_sel_s0 = {~|rmw_hit_s0, rmw_fwd_s0};
  integer hk;

  always @* begin
    for (hk = 0; hk < PIPE; hk = hk + 1) begin
      rmw_hit_s0[hk] = rmw_valid_s[hk] & (rmw_addr_s[hk*BANK_AW+1+:ROW_AW] == rmw_row_s0);
    end
    rmw_hit_s0[HISTORY-1] = rmw_valid_wb & (rmw_addr_wb[BANK_AW-1:1] == rmw_row_s0);
  end

  // ---------------------------------------------------------------------------
  // Read stages
  // ---------------------------------------------------------------------------
  integer st;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s <= {PIPE{1'b0}};
    end else begin
      rmw_valid_s[0] <= rmw_valid_s0;
      for (st = 1; st < PIPE; st = st + 1) begin
        rmw_valid_s[st] <= rmw_valid_s[st-1];
      end
    end
  end

  always @(posedge clk) begin
    rmw_addr_s[0+:BANK_AW] <= rmw_addr_s0;
    rmw_inc_s[0+:ACC_W]    <= rmw_inc_s0;
    rmw_sel_s[0+:SOURCES]  <= rmw_sel_s0;
    for (st = 1; st < PIPE; st = st + 1) begin
      rmw_addr_s[st*BANK_AW+:BANK_AW] <= rmw_addr_s[(st-1)*BANK_AW+:BANK_AW];
      rmw_inc_s[st*ACC_W+:ACC_W]      <= rmw_inc_s[(st-1)*ACC_W+:ACC_W];
      rmw_sel_s[st*SOURCES+:SOURCES]  <= rmw_sel_s[(st-1)*SOURCES+:SOURCES];
    end
  end

  // ---------------------------------------------------------------------------
  // Base pick, one stage ahead of the add
  // ---------------------------------------------------------------------------
  localparam integer LAST = PIPE - 1;
  localparam integer AHEAD = LAST - 1;

  // The RAM row arrives with the increment's own word in its low half.
  wire    [  ROW_W-1:0] rmw_ram_row;
  wire    [SOURCES-1:0] rmw_fwd_ahead = rmw_sel_s[AHEAD*SOURCES+:SOURCES];
  wire    [SOURCES-1:0] rmw_fwd_add = rmw_sel_s[LAST*SOURCES+:SOURCES];
  wire    [  ACC_W-1:0] rmw_inc_add = rmw_inc_s[LAST*ACC_W+:ACC_W];
  wire                  rmw_half_ahead = rmw_addr_s[AHEAD*BANK_AW];
  wire                  rmw_half_last = rmw_addr_s[LAST*BANK_AW];
  reg     [  ROW_W-1:0] rmw_pick;
  wire    [  ROW_W-1:0] rmw_pick_ram = {ROW_W{rmw_fwd_ahead[SOURCES-1]}} & rmw_ram_row;
  reg     [  ACC_W-1:0] rmw_pick_q;
  reg     [  ACC_W-1:0] rmw_keep_q;
  reg                   rmw_same_half_q;
  integer               fk;

  // Entry k one cycle ahead is entry k - 1 now.
  always @* begin
    rmw_pick = {ROW_W{1'b0}};
    for (fk = 1; fk < HISTORY; fk = fk + 1) begin
      rmw_pick = rmw_pick | ({ROW_W{rmw_fwd_ahead[fk]}} & rmw_hist_all[(fk-1)*ROW_W+:ROW_W]);
    end
  end

  // The increment one stage ahead is in wb when this one adds, so whether
  // the two share a word is known a cycle early.
  always @(posedge clk) begin
    rmw_pick_q      <= rmw_pick_ram[0+:ACC_W]
                     | (rmw_half_ahead ? rmw_pick[ACC_W+:ACC_W] : rmw_pick[0+:ACC_W]);
    rmw_keep_q      <= rmw_pick_ram[ACC_W+:ACC_W]
                     | (rmw_half_ahead ? rmw_pick[0+:ACC_W] : rmw_pick[ACC_W+:ACC_W]);
    rmw_same_half_q <= rmw_half_ahead == rmw_half_last;
  end

  // ---------------------------------------------------------------------------
  // Add with saturation
  // ---------------------------------------------------------------------------
  wire [ACC_W-1:0] rmw_prev = rmw_same_half_q ? rmw_data_wb : rmw_other_wb;
  wire [ACC_W-1:0] rmw_prev_keep = rmw_same_half_q ? rmw_other_wb : rmw_data_wb;
  wire [ACC_W-1:0] rmw_base = rmw_fwd_add[0] ? rmw_prev : rmw_pick_q;
  wire [ACC_W-1:0] rmw_keep = rmw_fwd_add[0] ? rmw_prev_keep : rmw_keep_q;

  // The other select bits were used one stage ahead.
  wire unused_fwd_add = &{1'b0, rmw_fwd_add[SOURCES-1:1]};

  // The increment is added to both candidates and the sum is selected after
  // the adders, which keeps the select's fanout off the carry path.
  wire [ACC_W:0] rmw_sum_prev = {1'b0, rmw_prev} + {1'b0, rmw_inc_add};
  wire [ACC_W:0] rmw_sum_pick = {1'b0, rmw_pick_q} + {1'b0, rmw_inc_add};
  wire [ACC_W:0] rmw_sum = rmw_fwd_add[0] ? rmw_sum_prev : rmw_sum_pick;
  wire [ACC_W-1:0] rmw_result = rmw_sum[ACC_W] ? ACC_MAX : rmw_sum[ACC_W-1:0];

  // ---------------------------------------------------------------------------
  // Write-back and history
  // ---------------------------------------------------------------------------
  reg rmw_base_max_wb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_wb <= 1'b0;
    end else begin
      rmw_valid_wb <= rmw_valid_s[LAST];
    end
  end

  always @(posedge clk) begin
    rmw_addr_wb     <= rmw_addr_s[LAST*BANK_AW+:BANK_AW];
    rmw_data_wb     <= rmw_result;
    rmw_other_wb    <= rmw_keep;
    rmw_base_max_wb <= &rmw_base;
    rmw_hist        <= rmw_hist_all[0+:PIPE*ROW_W];
  end

  // ---------------------------------------------------------------------------
  // Count pulses
  // ---------------------------------------------------------------------------
  // The pulses follow the write-back by one cycle, so that the saturation test
  // reads the written word instead of sitting behind the adder. A word reached
  // the maximum when it is written as 2^32 - 1 and was below that before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_inc_pulse <= 1'b0;
      rmw_sat_pulse <= 1'b0;
    end else begin
      rmw_inc_pulse <= rmw_valid_wb;
      rmw_sat_pulse <= rmw_valid_wb & ~rmw_base_max_wb & (&rmw_data_wb);
    end
  end

  assign rmw_idle = ~|rmw_valid_s & ~rmw_valid_wb & ~rmw_inc_pulse;

  // ---------------------------------------------------------------------------
  // Bank RAM, two words a row
  // ---------------------------------------------------------------------------
  wire             ram_rd_en = dir_sel ? dir_rd_en : rmw_valid_s0;
  wire [ACC_W-1:0] dir_mask_low = dir_wr_addr[0] ? {ACC_W{1'b0}} : dir_wr_mask;
  wire [ACC_W-1:0] dir_mask_high = dir_wr_addr[0] ? dir_wr_mask : {ACC_W{1'b0}};

  ao_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (ROW_DEPTH),
      .LATENCY(RAM_LATENCY),
      .WORDS  (2)
  ) u_ram (
      .clk        (clk),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(dir_sel ? dir_rd_addr : rmw_addr_s0),
      .ram_rd_data(rmw_ram_row),
      .ram_wr_en  (dir_sel ? dir_wr_en : rmw_valid_wb),
      .ram_wr_addr(dir_sel ? dir_wr_addr[BANK_AW-1:1] : rmw_addr_wb[BANK_AW-1:1]),
      .ram_wr_data(dir_sel ? {dir_wr_data, dir_wr_data} : rmw_row_wb),
      .ram_wr_mask(dir_sel ? {dir_mask_high, dir_mask_low} : ROW_MAX)
  );

  assign rmw_rd_data = rmw_ram_row[0+:ACC_W];

endmodule
