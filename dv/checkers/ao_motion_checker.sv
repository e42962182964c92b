// =============================================================================
// ao_motion_checker.sv : block credit and word balance
// =============================================================================

module ao_motion_checker #(
    parameter integer DEPTH     = 128,
    parameter integer COUNTER_W = 48,
    parameter integer COUNTERS  = 22
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [                   7:0] credit,
    input wire                          screen_s1,
    input wire                          screen_s2,
    input wire [                   6:0] in_flight,
    input wire [                   7:0] fifo_level,
    input wire [                   1:0] credit_return,
    input wire                          idle,
    input wire [COUNTERS*COUNTER_W-1:0] counters
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Counters as separate values, so that the assertions read sampled values
  wire [COUNTER_W-1:0] count[COUNTERS];

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_count
      assign count[counter] = counters[counter*COUNTER_W+:COUNTER_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Credit: every FIFO entry is free, claimed by a word or on its way back
  // ---------------------------------------------------------------------------
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(credit) + int'(screen_s1) + int'(screen_s2) + int'(in_flight) + int'(fifo_level) +
      int'(credit_return) == DEPTH);

  // ---------------------------------------------------------------------------
  // Balance: once idle, every word and pose taken has exactly one fate
  // ---------------------------------------------------------------------------
  wire [63:0] word_fates = 64'(count[AO_CM_EVENTS_WRITTEN]) + 64'(count[AO_CM_MARKERS_WRITTEN]) +
      64'(count[AO_CM_CRC]) + 64'(count[AO_CM_STALE]) + 64'(count[AO_CM_FORMAT]) +
      64'(count[AO_CM_CRYSTAL]) + 64'(count[AO_CM_MISS]) + 64'(count[AO_CM_AXIAL]) +
      64'(count[AO_CM_TOF]);
  wire [63:0] pose_fates = 64'(count[AO_CM_POSES_ACCEPTED]) + 64'(count[AO_CM_POSE_CRC]) +
      64'(count[AO_CM_POSE_FORMAT]) + 64'(count[AO_CM_POSE_ORDER]) + 64'(count[AO_CM_POSE_NORM]);

  // Saturation breaks the sums, and a testbench that deposits a value near
  // the top of a counter stands in for counts the balance never saw, so the
  // balance is checked while every counter is below 2^47.
  reg [COUNTERS-1:0] high;

  always @(*) begin
    for (int k = 0; k < COUNTERS; k++) high[k] = count[k][COUNTER_W-1];
  end

  wire balanced = idle && (high == '0);

  a_word_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      balanced |-> 64'(count[AO_CM_WORDS_RECEIVED]) == word_fates);

  a_pose_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      balanced |-> 64'(count[AO_CM_POSES_RECEIVED]) == pose_fates);

  a_marks_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      balanced |-> count[AO_CM_TIME_MARKS] <= count[AO_CM_MARKERS_WRITTEN]);

endmodule

bind ao_motion ao_motion_checker #(
    .DEPTH    (AO_MC_FIFO_DEPTH),
    .COUNTER_W(AO_MC_COUNTER_W),
    .COUNTERS (AO_CM_COUNT)
) u_motion_checker (
    .clk          (aclk),
    .rst_n        (rst_n),
    .credit       (u_screen.scr_credit),
    .screen_s1    (u_screen.scr_valid_s1),
    .screen_s2    (u_screen.scr_valid_s2),
    .in_flight    (u_format.fmt_in_flight),
    .fifo_level   (u_format.fmt_level),
    .credit_return(u_format.fmt_credit),
    .idle         (u_regs.rg_idle),
    .counters     (u_regs.rg_counter_flat[AO_CM_COUNT*AO_MC_COUNTER_W-1:0])
);
