// =============================================================================
// ao_motion_screen_checker.sv : event screen count, credit and mark assertions
// =============================================================================
module ao_motion_screen_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_event_tvalid,
    input wire         s_axis_event_tready,
    input wire         pose_mark_done,
    input wire         scr_valid,
    input wire         scr_mark_valid,
    input wire [ 47:0] scr_mark_time,
    input wire [ 14:0] scr_count,
    input wire [  7:0] scr_credit,
    input wire         scr_commit_s1,
    input wire         scr_accept_s1,
    input wire         scr_valid_s2,
    input wire [127:0] scr_word_s1,
    input wire [111:0] scr_word_s2
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  localparam [7:0] DEPTH = AO_MC_FIFO_DEPTH[7:0];

  wire take = s_axis_event_tvalid & s_axis_event_tready;
  wire [3:0] rejects = scr_count[AO_SC_CRYSTAL:AO_SC_CRC];

  // ---------------------------------------------------------------------------
  // Handshake and credit
  // ---------------------------------------------------------------------------
  a_tready_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |-> !s_axis_event_tready);

  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> scr_credit != 8'd0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) scr_credit <= DEPTH);

  // ---------------------------------------------------------------------------
  // Every word taken is counted once
  // ---------------------------------------------------------------------------
  a_word_counted :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> scr_count[AO_SC_WORDS]);

  a_one_reject :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rejects));

  a_reject_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_commit_s1 && !scr_accept_s1 |=> $onehot(rejects));

  a_accept_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_commit_s1 && scr_accept_s1 |=> rejects == 4'd0 && scr_valid_s2
      && scr_word_s2 == $past(scr_word_s1[127:16]));

  // ---------------------------------------------------------------------------
  // A mark holds the screen until it is released
  // ---------------------------------------------------------------------------
  a_mark_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_mark_valid && !pose_mark_done |-> !scr_valid ##1 scr_mark_valid && $stable(scr_mark_time));

  a_mark_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_mark_valid && pose_mark_done |-> scr_valid);

endmodule

bind ao_motion_screen ao_motion_screen_checker u_ao_motion_screen_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_event_tvalid(s_axis_event_tvalid),
    .s_axis_event_tready(s_axis_event_tready),
    .pose_mark_done     (pose_mark_done),
    .scr_valid          (scr_valid),
    .scr_mark_valid     (scr_mark_valid),
    .scr_mark_time      (scr_mark_time),
    .scr_count          (scr_count),
    .scr_credit         (scr_credit),
    .scr_commit_s1      (scr_commit_s1),
    .scr_accept_s1      (scr_accept_s1),
    .scr_valid_s2       (scr_valid_s2),
    .scr_word_s1        (scr_word_s1),
    .scr_word_s2        (scr_word_s2)
);
