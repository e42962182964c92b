// =============================================================================
// ao_screen_checker.sv : event screen stream and class assertions
// =============================================================================

module ao_screen_checker #(
    parameter integer SENS        = 0,
    parameter integer EVENT_W     = 128,
    parameter integer CNT_COUNT   = 21,
    parameter integer CNT_ADD_W   = 8,
    parameter integer OUT_COUNT_W = 3,
    parameter integer OUT_DEPTH   = 4,
    parameter integer PAYLOAD_W   = 92
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [            EVENT_W-1:0] s_axis_event_tdata,
    input wire                           s_axis_event_tvalid,
    input wire                           s_axis_event_tready,
    input wire                           ctl_take,
    input wire                           scr_valid,
    input wire                           set_ready,
    input wire                           scr_marker,
    input wire                           scr_marker_bad,
    input wire [          PAYLOAD_W-1:0] scr_payload,
    input wire                           scr_time_valid,
    input wire [CNT_COUNT*CNT_ADD_W-1:0] scr_cnt_add,
    input wire [        OUT_COUNT_W-1:0] out_count,
    input wire                           out_push
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Counter slots
  // ---------------------------------------------------------------------------
  localparam integer WORDS = AO_CNT_WORDS;
  localparam integer ACCEPTED = AO_CNT_ACCEPTED;
  localparam integer LOST = AO_CNT_LOST;
  localparam integer SUBSET_MARK = AO_CNT_SUBSET_MARK;
  localparam integer TIME_MARK = AO_CNT_TIME_MARK;
  localparam integer RESYNC = AO_CNT_RESYNC;

  // Slots read by the properties, as nets so they are sampled
  wire [CNT_ADD_W-1:0] words_add = scr_cnt_add[WORDS*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] accepted_add = scr_cnt_add[ACCEPTED*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] crc_add = scr_cnt_add[AO_CNT_REJ_CRC*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] stale_add = scr_cnt_add[AO_CNT_REJ_STALE*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] lost_add = scr_cnt_add[LOST*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] subset_add = scr_cnt_add[SUBSET_MARK*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] time_add = scr_cnt_add[TIME_MARK*CNT_ADD_W+:CNT_ADD_W];
  wire [CNT_ADD_W-1:0] resync_add = scr_cnt_add[RESYNC*CNT_ADD_W+:CNT_ADD_W];

  // One-bit outcomes of the word counted this cycle
  wire [9:0] outcome;
  genvar outcome_index;
  generate
    for (outcome_index = 0; outcome_index < 8; outcome_index = outcome_index + 1) begin : g_outcome
      assign outcome[outcome_index] = |scr_cnt_add[(ACCEPTED+outcome_index)*CNT_ADD_W+:CNT_ADD_W];
    end
  endgenerate
  assign outcome[8] = |subset_add;
  assign outcome[9] = |time_add;

  wire take = s_axis_event_tvalid & s_axis_event_tready;
  wire take_marker = take &
      (s_axis_event_tdata[AO_EV_KIND_MSB:AO_EV_KIND_LSB] == AO_KIND_MARKER) &
      (s_axis_event_tdata[AO_MK_CODE_MSB:AO_MK_CODE_LSB] == AO_MARK_SUBSET_END);

  // Reset and the cycle after it
  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------
  a_tready_reset :
  assert property (@(posedge clk) after_reset |-> !s_axis_event_tready);

  a_tready_take :
  assert property (@(posedge clk) disable iff (after_reset) s_axis_event_tready |-> ctl_take);

  a_event_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axis_event_tvalid && !s_axis_event_tready |=>
      s_axis_event_tvalid && $stable(
      s_axis_event_tdata
  ));

  a_barrier_closes :
  assert property (@(posedge clk) disable iff (after_reset) take_marker |=> !s_axis_event_tready);

  a_scr_held :
  assert property (@(posedge clk) disable iff (after_reset)
      scr_valid && !set_ready |=>
      scr_valid && $stable(
      {scr_marker, scr_marker_bad, scr_payload}
  ));

  a_marker_bad_only_marker :
  assert property (@(posedge clk) disable iff (after_reset) scr_valid && scr_marker_bad |-> scr_marker);

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (after_reset) int'(out_count) <= OUT_DEPTH);

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (after_reset) out_push |-> int'(out_count) < OUT_DEPTH);

  // ---------------------------------------------------------------------------
  // Every word taken gets exactly one outcome
  // ---------------------------------------------------------------------------
  a_word_counted :
  assert property (@(posedge clk) disable iff (after_reset) take |-> ##3 words_add == 1);

  a_no_phantom_word :
  assert property (@(posedge clk) disable iff (after_reset) !take |-> ##3 words_add == 0);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (after_reset) words_add != 0 |-> $onehot(outcome));

  a_no_outcome :
  assert property (@(posedge clk) disable iff (after_reset)
      words_add == 0 |-> outcome == 0 && lost_add == 0 && resync_add == 0);

  a_unit_slots :
  assert property (@(posedge clk) disable iff (after_reset)
      words_add <= 1 && accepted_add <= 1 && subset_add <= 1 &&
      time_add <= 1 && resync_add <= 1 && lost_add <= 127);

  a_other_slots_zero :
  assert property (@(posedge clk) disable iff (after_reset)
      scr_cnt_add[RESYNC*CNT_ADD_W-1:(TIME_MARK+1)*CNT_ADD_W] == 0);

  a_sens_no_tof_reject :
  assert property (@(posedge clk) disable iff (after_reset)
      SENS != 0 |-> scr_cnt_add[AO_CNT_REJ_TOF*CNT_ADD_W+:CNT_ADD_W] == 0);

  a_resync_in_order :
  assert property (@(posedge clk) disable iff (after_reset)
      resync_add != 0 |-> crc_add == 0 && stale_add == 0);

  a_time_pulse :
  assert property (@(posedge clk) disable iff (after_reset) scr_time_valid == (time_add != 0));

  a_push_outcome :
  assert property (@(posedge clk) disable iff (after_reset)
      out_push |=> accepted_add != 0 || subset_add != 0);

  // ---------------------------------------------------------------------------
  // Forwarded words in order
  // ---------------------------------------------------------------------------
  // Each taken word is followed to its count three cycles later. A word
  // counted as accepted or as a subset marker joins the expected queue, and
  // every other word must never leave. The word is pushed one cycle before its
  // count shows, so a pop in that cycle takes it straight from the line.
  localparam integer ENTRY_W = PAYLOAD_W + 1;

  wire                 pop = scr_valid && set_ready;
  wire                 forward_add = accepted_add != 0 || subset_add != 0;

  reg  [  EVENT_W-1:0] take_word   [3];
  reg  [OUT_COUNT_W-1:0] forward_held;
  reg  [  ENTRY_W-1:0] expected_entry[OUT_DEPTH];
  reg                  popped_q;
  reg  [  ENTRY_W-1:0] popped_expected_q;
  reg  [  ENTRY_W-1:0] popped_seen_q;

  wire [  EVENT_W-1:0] count_word = take_word[2];
  wire                 count_subset =
      count_word[AO_EV_KIND_MSB:AO_EV_KIND_LSB] == AO_KIND_MARKER &&
      count_word[AO_MK_CODE_MSB:AO_MK_CODE_LSB] == AO_MARK_SUBSET_END;
  wire [  ENTRY_W-1:0] count_entry = {
    count_subset,
    count_word[AO_EV_RING_A_MSB:AO_EV_RING_A_LSB],
    count_word[AO_EV_INDEX_A_MSB:AO_EV_INDEX_A_LSB],
    count_word[AO_EV_RING_B_MSB:AO_EV_RING_B_LSB],
    count_word[AO_EV_INDEX_B_MSB:AO_EV_INDEX_B_LSB],
    count_word[AO_EV_TOF_MSB:AO_EV_TOF_LSB],
    count_word[AO_EV_MULT_MSB:AO_EV_MULT_LSB],
    count_word[AO_EV_ADD_MSB:AO_EV_ADD_LSB]
  };

  always @(posedge clk) begin
    take_word[0] <= s_axis_event_tdata;
    take_word[1] <= take_word[0];
    take_word[2] <= take_word[1];
  end

  always @(posedge clk or negedge rst_n) begin : expected_queue
    integer entry;
    integer slot;
    if (!rst_n) begin
      forward_held <= {OUT_COUNT_W{1'b0}};
      popped_q     <= 1'b0;
    end else begin
      slot = int'(forward_held) - int'(pop && forward_held != 0);
      for (entry = 0; entry + 1 < OUT_DEPTH; entry = entry + 1) begin
        if (pop && forward_held != 0) expected_entry[entry] <= expected_entry[entry+1];
      end
      if (forward_add && !(pop && forward_held == 0) && slot < OUT_DEPTH) begin
        expected_entry[slot] <= count_entry;
      end
      forward_held      <= forward_held + OUT_COUNT_W'(forward_add) - OUT_COUNT_W'(pop);
      popped_q          <= pop;
      popped_expected_q <= (forward_held != 0) ? expected_entry[0] : count_entry;
      popped_seen_q     <= {scr_marker, scr_payload};
    end
  end

  a_held_is_forwarded :
  assert property (@(posedge clk) disable iff (after_reset)
      out_count == forward_held + OUT_COUNT_W'(forward_add));

  a_forward_in_order :
  assert property (@(posedge clk) disable iff (after_reset)
      popped_q |-> popped_seen_q == popped_expected_q);

endmodule

bind ao_screen ao_screen_checker #(
    .SENS       (SENS),
    .EVENT_W    (AO_EVENT_W),
    .CNT_COUNT  (AO_CNT_COUNT),
    .CNT_ADD_W  (AO_CNT_ADD_W),
    .OUT_COUNT_W(OUT_COUNT_W),
    .OUT_DEPTH  (OUT_DEPTH),
    .PAYLOAD_W  (OUT_W - 2)
) u_screen_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_event_tdata(s_axis_event_tdata),
    .s_axis_event_tvalid(s_axis_event_tvalid),
    .s_axis_event_tready(s_axis_event_tready),
    .ctl_take(ctl_take),
    .scr_valid(scr_valid),
    .set_ready(set_ready),
    .scr_marker(scr_marker),
    .scr_marker_bad(scr_marker_bad),
    .scr_payload({scr_ring_a, scr_index_a, scr_ring_b, scr_index_b, scr_tof, scr_mult, scr_add}),
    .scr_time_valid(scr_time_valid),
    .scr_cnt_add(scr_cnt_add),
    .out_count(scr_out_count),
    .out_push(scr_push_s2)
);
