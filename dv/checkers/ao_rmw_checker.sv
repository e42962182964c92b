// =============================================================================
// ao_rmw_checker.sv : accumulator read-modify-write assertions
// =============================================================================
module ao_rmw_checker #(
    parameter int BANK_AW     = 10,
    parameter int DEPTH       = 1 << BANK_AW,
    parameter int RAM_LATENCY = 1,
    parameter int ACC_W       = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arb_bank_valid,
    input logic [BANK_AW+ACC_W-1:0] arb_bank_payload,
    input logic                     dir_sel,
    input logic                     dir_rd_en,
    input logic [      BANK_AW-1:0] dir_rd_addr,
    input logic                     dir_wr_en,
    input logic [      BANK_AW-1:0] dir_wr_addr,
    input logic [        ACC_W-1:0] dir_wr_data,
    input logic [        ACC_W-1:0] dir_wr_mask,
    input logic [        ACC_W-1:0] rmw_rd_data,
    input logic                     rmw_valid_wb,
    input logic [      BANK_AW-1:0] rmw_addr_wb,
    input logic [        ACC_W-1:0] rmw_data_wb,
    input logic [        ACC_W-1:0] rmw_other_wb,
    input logic                     rmw_sat_pulse,
    input logic                     rmw_inc_pulse,
    input logic                     rmw_idle
);

  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  // Cycles from an increment's issue to its write-back, and to its pulses
  localparam int WB_DELAY = RAM_LATENCY + 2;
  localparam int PULSE_DELAY = WB_DELAY + 1;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  a_no_increment_in_direct :
  assert property (@(posedge clk) disable iff (!rst_n) arb_bank_valid |-> !dir_sel);

  a_direct_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dir_sel |-> rmw_idle);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_bank_valid && !dir_sel |-> ##(PULSE_DELAY) rmw_inc_pulse);

  a_inc_pulse_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rmw_inc_pulse == $past(rmw_valid_wb));

  a_sat_with_inc :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_sat_pulse |-> rmw_inc_pulse);

  // ---------------------------------------------------------------------------
  // Shadow of every written word
  // ---------------------------------------------------------------------------
  // Each write-back must equal the last value written to its word plus its
  // own increment, saturated. Words are checked once every bit is known.
  logic [ACC_W-1:0] shadow         [   DEPTH];
  logic [ACC_W-1:0] known          [   DEPTH];
  logic [ACC_W-1:0] inc_line       [WB_DELAY];
  logic [  ACC_W:0] sum;
  logic [ACC_W-1:0] expected;
  logic             word_known;
  logic             data_ok;
  logic             data_ok_q;
  logic             sat_check;
  logic             sat_expected;
  logic             sat_check_q;
  logic             sat_expected_q;

  initial begin
    for (int i = 0; i < DEPTH; i++) known[i] = '0;
  end

  always_ff @(posedge clk) begin
    inc_line[0] <= arb_bank_payload[BANK_AW+:ACC_W];
    for (int i = 1; i < WB_DELAY; i++) inc_line[i] <= inc_line[i-1];
  end

  always_comb begin
    sum = {1'b0, shadow[rmw_addr_wb]} + {1'b0, inc_line[WB_DELAY-1]};
    expected = sum[ACC_W] ? ACC_MAX : sum[ACC_W-1:0];
    word_known = (known[rmw_addr_wb] == ACC_MAX);
    data_ok = !rmw_valid_wb || !word_known || (rmw_data_wb == expected);
    sat_check = rmw_valid_wb && word_known;
    sat_expected = (shadow[rmw_addr_wb] != ACC_MAX) && (expected == ACC_MAX);
  end

  // Compares that read the shadow arrays are registered and asserted a cycle
  // late, because a property that reads a value computed from an array makes
  // the simulator copy the whole array every cycle. The saturation pulse
  // follows its write-back by one cycle anyway.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_ok_q      <= 1'b1;
      sat_check_q    <= 1'b0;
      sat_expected_q <= 1'b0;
    end else begin
      data_ok_q      <= data_ok;
      sat_check_q    <= sat_check;
      sat_expected_q <= sat_expected;
    end
  end

  always @(posedge clk) begin
    if (dir_sel && dir_wr_en) begin
      shadow[dir_wr_addr] <= (shadow[dir_wr_addr] & ~dir_wr_mask) | (dir_wr_data & dir_wr_mask);
      known[dir_wr_addr]  <= known[dir_wr_addr] | dir_wr_mask;
    end else if (!dir_sel && rmw_valid_wb) begin
      shadow[rmw_addr_wb] <= rmw_data_wb;
    end
  end

  // A write-back writes its whole row, so the other word of the row must be
  // written as it last was.
  logic neighbour_ok;
  logic neighbour_ok_q;

  always_comb begin
    neighbour_ok = dir_sel || !rmw_valid_wb || known[rmw_addr_wb^1] != ACC_MAX
        || rmw_other_wb == shadow[rmw_addr_wb^1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neighbour_ok_q <= 1'b1;
    end else begin
      neighbour_ok_q <= neighbour_ok;
    end
  end

  a_neighbour_kept :
  assert property (@(posedge clk) disable iff (!rst_n) neighbour_ok_q);

  a_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok_q);

  a_sat_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_check_q |-> rmw_sat_pulse == sat_expected_q);

  // ---------------------------------------------------------------------------
  // Increments in flight
  // ---------------------------------------------------------------------------
  // issue_line[k] holds the increments issued k + 1 cycles ago. The idle flag
  // is compared one cycle late, against a registered copy, so the property
  // reads flops only.
  logic [PULSE_DELAY-1:0] issue_line;
  logic [PULSE_DELAY-1:0] issue_line_q;
  logic                   idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_line   <= '0;
      issue_line_q <= '0;
      idle_q       <= 1'b1;
    end else begin
      issue_line   <= {issue_line[PULSE_DELAY-2:0], arb_bank_valid && !dir_sel};
      issue_line_q <= issue_line;
      idle_q       <= rmw_idle;
    end
  end

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q == (issue_line_q == '0));

  a_inc_pulse_issued :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_inc_pulse == issue_line[PULSE_DELAY-1]);

  // ---------------------------------------------------------------------------
  // Direct reads against the shadow
  // ---------------------------------------------------------------------------
  // A read returns the word as it was before a write in the same cycle. The
  // data is registered once more before the compare.
  logic [RAM_LATENCY:0] read_line;
  logic [ACC_W-1:0] read_expected[RAM_LATENCY+1];
  logic [ACC_W-1:0] read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line <= '0;
    end else begin
      read_line <= {
        read_line[RAM_LATENCY-1:0], dir_sel && dir_rd_en && known[dir_rd_addr] == ACC_MAX
      };
    end
  end

  always_ff @(posedge clk) begin
    read_expected[0] <= shadow[dir_rd_addr];
    for (int i = 1; i <= RAM_LATENCY; i++) read_expected[i] <= read_expected[i-1];
    read_data_q <= rmw_rd_data;
  end

  a_direct_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_line[RAM_LATENCY] |-> read_data_q == read_expected[RAM_LATENCY]);

endmodule

bind ao_rmw ao_rmw_checker #(
    .BANK_AW    (BANK_AW),
    .DEPTH      (DEPTH),
    .RAM_LATENCY(RAM_LATENCY),
    .ACC_W      (ACC_W)
) u_rmw_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .arb_bank_valid  (arb_bank_valid),
    .arb_bank_payload(arb_bank_payload),
    .dir_sel         (dir_sel),
    .dir_rd_en       (dir_rd_en),
    .dir_rd_addr     (dir_rd_addr),
    .dir_wr_en       (dir_wr_en),
    .dir_wr_addr     (dir_wr_addr),
    .dir_wr_data     (dir_wr_data),
    .dir_wr_mask     (dir_wr_mask),
    .rmw_rd_data     (rmw_rd_data),
    .rmw_valid_wb    (rmw_valid_wb),
    .rmw_addr_wb     (rmw_addr_wb),
    .rmw_data_wb     (rmw_data_wb),
    .rmw_other_wb    (rmw_other_wb),
    .rmw_sat_pulse   (rmw_sat_pulse),
    .rmw_inc_pulse   (rmw_inc_pulse),
    .rmw_idle        (rmw_idle)
);
