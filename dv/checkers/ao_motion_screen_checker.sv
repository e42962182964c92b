// =============================================================================
// ao_motion_screen_checker.sv : screen handshake, mark wait and credit
// =============================================================================

module ao_motion_screen_checker #(
    parameter integer COUNT_W  = 15,
    parameter integer CREDIT_W = 8,
    parameter integer DEPTH    = 128
) (
    input wire                clk,
    input wire                rst_n,
    input wire                s_axis_event_tvalid,
    input wire                s_axis_event_tready,
    input wire                reg_run,
    input wire                pose_mark_done,
    input wire [CREDIT_W-1:0] scr_credit,
    input wire                scr_valid_s1,
    input wire                scr_valid_s2,
    input wire                scr_time_s2,
    input wire                scr_return_s1,
    input wire                scr_mark_wait,
    input wire                scr_valid,
    input wire                scr_marker,
    input wire [       111:0] scr_word,
    input wire                scr_mark_valid,
    input wire [        47:0] scr_mark_time,
    input wire                scr_idle,
    input wire [ COUNT_W-1:0] scr_count
);

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  wire take = s_axis_event_tvalid && s_axis_event_tready;
  wire [1:0] word_kind = scr_word[111:110];
  wire [3:0] word_code = scr_word[109:106];

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |-> !s_axis_event_tready);

  a_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_run |-> !s_axis_event_tready);

  a_ready_mark :
  assert property (@(posedge clk) disable iff (!rst_n) scr_mark_wait |-> !s_axis_event_tready);

  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> scr_credit != '0);

  // ---------------------------------------------------------------------------
  // Credit
  // ---------------------------------------------------------------------------
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(scr_credit) <= DEPTH);

  // Every word taken is in the screen, issued or given back
  integer taken;
  integer issued;
  integer returned;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 0;
      issued <= 0;
      returned <= 0;
    end else begin
      taken <= taken + int'(take);
      issued <= issued + int'(scr_valid);
      returned <= returned + int'(scr_return_s1);
    end
  end

  a_words_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken - issued - returned == int'(scr_valid_s1) + int'(scr_valid_s2));

  // ---------------------------------------------------------------------------
  // Issue and the mark wait
  // ---------------------------------------------------------------------------
  a_issue_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_valid |-> (word_kind == 2'b00 && !scr_marker) ||
      (word_kind == 2'b01 && scr_marker && (word_code == 4'd0 || word_code == 4'd1)));

  a_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_mark_valid && !pose_mark_done |=> scr_mark_valid && $stable(
      scr_mark_time
  ) && $stable(
      scr_word
  ));

  a_mark_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_mark_valid |-> scr_mark_time == scr_word[47:0]);

  a_done_with_mark :
  assert property (@(posedge clk) disable iff (!rst_n) pose_mark_done |-> scr_mark_valid);

  a_mark_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_valid_s2 && scr_time_s2 |-> scr_valid == pose_mark_done);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scr_idle |-> !scr_valid && !scr_mark_valid);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // A word that is not issued is counted in one reject class
  // ---------------------------------------------------------------------------
  wire [3:0] rejects = scr_count[AO_SC_CRYSTAL:AO_SC_CRC];

  a_one_reject :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rejects));

  a_reject_counted :
  assert property (@(posedge clk) disable iff (!rst_n) scr_return_s1 |=> $onehot(rejects));

endmodule

bind ao_motion_screen ao_motion_screen_checker #(
    .CREDIT_W(CREDIT_W),
    .DEPTH   (AO_MC_FIFO_DEPTH)
) u_screen_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_event_tvalid(s_axis_event_tvalid),
    .s_axis_event_tready(s_axis_event_tready),
    .reg_run            (reg_run),
    .pose_mark_done     (pose_mark_done),
    .scr_credit         (scr_credit),
    .scr_valid_s1       (scr_valid_s1),
    .scr_valid_s2       (scr_valid_s2),
    .scr_time_s2        (scr_time_s2),
    .scr_return_s1      (scr_return_s1),
    .scr_mark_wait      (scr_mark_wait),
    .scr_valid          (scr_valid),
    .scr_marker         (scr_marker),
    .scr_word           (scr_word),
    .scr_mark_valid     (scr_mark_valid),
    .scr_mark_time      (scr_mark_time),
    .scr_idle           (scr_idle),
    .scr_count          (scr_count)
);
