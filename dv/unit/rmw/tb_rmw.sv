// =============================================================================
// tb_rmw.sv : accumulator read-modify-write unit testbench
// =============================================================================
`timescale 1ns / 1ps

`ifndef TB_BANK_AW
`define TB_BANK_AW 6
`endif
`ifndef TB_RAM_LATENCY
`define TB_RAM_LATENCY 1
`endif
`ifndef TB_PHASE_CYCLES
`define TB_PHASE_CYCLES 4000
`endif
`ifndef TB_SEED
`define TB_SEED 1
`endif

module tb_rmw #(
    parameter int BANK_AW      = `TB_BANK_AW,
    parameter int RAM_LATENCY  = `TB_RAM_LATENCY,
    parameter int PHASE_CYCLES = `TB_PHASE_CYCLES,
    parameter int SEED         = `TB_SEED
);

  localparam int DEPTH = 1 << BANK_AW;
  localparam int ACC_W = 32;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  typedef enum int {
    MODE_RANDOM,
    MODE_SAME,
    MODE_ALTERNATE,
    MODE_TRIPLE,
    MODE_FEW_GAPS,
    MODE_SATURATE,
    MODE_RESET
  } mode_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     arb_bank_valid;
  logic [BANK_AW+ACC_W-1:0] arb_bank_payload;
  logic                     dir_sel;
  logic                     dir_rd_en;
  logic [      BANK_AW-1:0] dir_rd_addr;
  logic                     dir_wr_en;
  logic [      BANK_AW-1:0] dir_wr_addr;
  logic [        ACC_W-1:0] dir_wr_data;
  logic [        ACC_W-1:0] dir_wr_mask;
  logic [        ACC_W-1:0] rmw_rd_data;
  logic                     rmw_sat_pulse;
  logic                     rmw_inc_pulse;
  logic                     rmw_idle;

  ao_rmw #(
      .BANK_AW    (BANK_AW),
      .DEPTH      (DEPTH),
      .RAM_LATENCY(RAM_LATENCY)
  ) u_dut (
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
      .rmw_sat_pulse   (rmw_sat_pulse),
      .rmw_inc_pulse   (rmw_inc_pulse),
      .rmw_idle        (rmw_idle)
  );

  always #1.302 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Tallies and random numbers
  // ---------------------------------------------------------------------------
  `include "ao_unit_tb.svh"

  // ---------------------------------------------------------------------------
  // Model and results
  // ---------------------------------------------------------------------------
  logic        [ACC_W-1:0] expected           [int];
  int unsigned             sat_expected = 0;
  int unsigned             sat_total = 0;
  int unsigned             inc_expected = 0;
  int unsigned             sat_seen = 0;
  int unsigned             inc_seen = 0;
  bit          [     15:0] issued = '0;
  mode_t                   mode = MODE_RANDOM;

  function automatic string where();
    return $sformatf("mode %s", mode.name());
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (rmw_inc_pulse) inc_seen <= inc_seen + 1;
      if (rmw_sat_pulse) sat_seen <= sat_seen + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    arb_bank_valid   = 1'b0;
    arb_bank_payload = {BANK_AW + ACC_W{1'b0}};
    dir_rd_en        = 1'b0;
    dir_rd_addr      = '0;
    dir_wr_en        = 1'b0;
    dir_wr_addr      = '0;
    dir_wr_data      = '0;
    dir_wr_mask      = '0;
  endtask

  // Called at a falling edge: drives one increment, or none, for the next
  // rising edge and adds it to the model at once. Idle must follow the last
  // RAM_LATENCY + 3 issues.
  task automatic cycle_increment(bit valid, int addr, logic [ACC_W-1:0] inc);
    logic [  ACC_W:0] sum;
    logic [ACC_W-1:0] old;
    if (rmw_idle !== (issued[RAM_LATENCY+2:0] == '0)) fail("idle flag wrong");
    else passed++;
    issued = {issued[14:0], valid};
    arb_bank_valid = valid;
    arb_bank_payload = {inc, BANK_AW'(addr)};
    if (valid) begin
      old = expected[addr];
      sum = {1'b0, old} + {1'b0, inc};
      expected[addr] = sum[ACC_W] ? ACC_MAX : sum[ACC_W-1:0];
      if (old != ACC_MAX && expected[addr] == ACC_MAX) begin
        sat_expected++;
        sat_total++;
      end
      inc_expected++;
    end
    @(negedge clk);
  endtask

  function automatic logic [ACC_W-1:0] random_inc();
    int unsigned pick = below(100);
    if (pick < 60) return ACC_W'(below(1 << 16));
    if (pick < 90) return ACC_W'(below(1 << 24));
    return rand32();
  endfunction

  task automatic drain();
    repeat (RAM_LATENCY + 5) cycle_increment(1'b0, 0, '0);
    if (!rmw_idle) fail("not idle after drain");
  endtask

  // Direct writes of every word, from a fixed mix of values
  task automatic direct_fill(int first, int last, bit high = 1'b0);
    logic [ACC_W-1:0] value;
    @(negedge clk);
    idle_inputs();
    dir_sel = 1'b1;
    for (int a = first; a <= last; a++) begin
      case (high ? 9 : below(
          10
      ))
        0, 1, 2, 3, 4, 5: value = '0;
        6, 7: value = ACC_W'(below(1 << 20));
        default: value = ACC_MAX - ACC_W'(below(4096));
      endcase
      dir_wr_en   = 1'b1;
      dir_wr_addr = BANK_AW'(a);
      dir_wr_data = value;
      dir_wr_mask = ACC_MAX;
      expected[a] = value;
      @(negedge clk);
    end
    dir_wr_en = 1'b0;
    @(negedge clk);
    dir_sel = 1'b0;
  endtask

  // Direct reads of every word, pipelined, compared RAM_LATENCY later
  task automatic direct_check(string what);
    int pending[$];
    int mismatches = 0;
    @(negedge clk);
    idle_inputs();
    dir_sel = 1'b1;
    for (int a = 0; a < DEPTH + RAM_LATENCY; a++) begin
      dir_rd_en   = (a < DEPTH);
      dir_rd_addr = BANK_AW'(a);
      if (a < DEPTH) pending.push_back(a);
      @(negedge clk);
      if (a >= RAM_LATENCY - 1 && pending.size() != 0 && a - pending[0] == RAM_LATENCY - 1) begin
        if (rmw_rd_data !== expected[pending[0]]) begin
          mismatches++;
          fail(
              $sformatf(
              "%s word %0d read %h expected %h", what, pending[0], rmw_rd_data, expected[pending[0]]
              ));
        end else begin
          passed++;
        end
        void'(pending.pop_front());
      end
    end
    dir_rd_en = 1'b0;
    @(negedge clk);
    dir_sel = 1'b0;
    if (mismatches == 0) $display("tb_rmw: %s contents match", what);
  endtask

  task automatic check_counts(string what);
    repeat (2) @(negedge clk);
    if (inc_seen != inc_expected)
      fail($sformatf("%s increments %0d expected %0d", what, inc_seen, inc_expected));
    else passed++;
    if (sat_seen != sat_expected)
      fail($sformatf("%s saturations %0d expected %0d", what, sat_seen, sat_expected));
    else passed++;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  task automatic run_phase(mode_t phase_mode, int cycles);
    int hot[3];
    int addr;
    logic [ACC_W-1:0] inc;
    mode = phase_mode;
    for (int k = 0; k < 3; k++) hot[k] = below(DEPTH);
    for (int c = 0; c < cycles; c++) begin
      inc = random_inc();
      case (mode)
        MODE_RANDOM: cycle_increment(below(100) < 80, below(DEPTH), inc);
        MODE_SAME: cycle_increment(1'b1, hot[0], inc);
        MODE_ALTERNATE: cycle_increment(1'b1, hot[c%2], inc);
        MODE_TRIPLE: cycle_increment(1'b1, hot[c%3], inc);
        MODE_FEW_GAPS: cycle_increment(below(100) < 50, hot[below(3)], inc);
        MODE_SATURATE: begin
          addr = below(4);
          inc  = (below(8) == 0) ? '0 : ACC_W'(below(1 << 11));
          cycle_increment(1'b1, addr, inc);
        end
        default: cycle_increment(1'b0, 0, '0);
      endcase
      if (c % 500 == 499) begin
        for (int k = 0; k < 3; k++) hot[k] = below(DEPTH);
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed_random(64'hD1B5_4A32_D192_ED03);
    idle_inputs();
    dir_sel = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill and read back, with a masked write on top
    direct_fill(0, DEPTH - 1);
    @(negedge clk);
    dir_sel           = 1'b1;
    dir_wr_en         = 1'b1;
    dir_wr_addr       = BANK_AW'(DEPTH - 1);
    dir_wr_data       = 32'hA5A5_A5A5;
    dir_wr_mask       = 32'h00FF_FF00;
    expected[DEPTH-1] = (expected[DEPTH-1] & ~32'h00FF_FF00) | (32'hA5A5_A5A5 & 32'h00FF_FF00);
    @(negedge clk);
    dir_wr_en = 1'b0;
    dir_sel   = 1'b0;
    direct_check("fill");

    // Increments
    run_phase(MODE_RANDOM, PHASE_CYCLES);
    run_phase(MODE_SAME, PHASE_CYCLES / 4);
    run_phase(MODE_ALTERNATE, PHASE_CYCLES / 4);
    run_phase(MODE_TRIPLE, PHASE_CYCLES / 4);
    run_phase(MODE_FEW_GAPS, PHASE_CYCLES);
    check_counts("traffic");
    direct_check("traffic");

    // Saturation on four words set near the top
    repeat (4) begin
      direct_fill(0, 3, 1'b1);
      run_phase(MODE_SATURATE, PHASE_CYCLES / 16);
    end
    check_counts("saturation");
    direct_check("saturation");

    // Reset in mid-traffic on the low half, then an increment to the high half
    // in the first cycle after reset. The low half is rewritten afterwards.
    mode = MODE_RESET;
    for (int c = 0; c < 200; c++) cycle_increment(1'b1, below(DEPTH / 2), random_inc());
    rst_n = 1'b0;
    idle_inputs();
    issued = '0;
    repeat (3) @(negedge clk);
    if (!rmw_idle || rmw_inc_pulse || rmw_sat_pulse) fail("outputs not cleared in reset");
    else passed++;
    rst_n = 1'b1;
    inc_seen = 0;
    sat_seen = 0;
    inc_expected = 0;
    sat_expected = 0;
    cycle_increment(1'b1, DEPTH - 2, 32'd12345);
    cycle_increment(1'b1, DEPTH - 2, 32'd1);
    drain();
    check_counts("reset");
    direct_fill(0, DEPTH / 2 - 1);
    run_phase(MODE_FEW_GAPS, PHASE_CYCLES / 4);
    check_counts("after reset");
    direct_check("after reset");

    $display("tb_rmw: BANK_AW %0d RAM_LATENCY %0d, %0d saturations", BANK_AW, RAM_LATENCY,
             sat_total);
    finish_test("tb_rmw");
  end

endmodule
