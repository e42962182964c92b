// =============================================================================
// ao_sorter_input_checker.sv : input screen handshake and class assertions
// =============================================================================

module ao_sorter_input_checker #(
    parameter integer EL_W        = 56,
    parameter integer TIME_W      = 27,
    parameter integer COUNT_W     = 9,
    parameter integer OUT_DEPTH   = 4,
    parameter integer OUT_COUNT_W = 3,
    parameter integer TIMEOUT_W   = 24
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [           63:0] s_axis_tdata,
    input wire                   s_axis_tvalid,
    input wire                   s_axis_tready,
    input wire                   cfg_run,
    input wire                   cfg_flush,
    input wire                   in_valid,
    input wire                   in_ready,
    input wire [       EL_W-1:0] in_elem,
    input wire                   in_quiet,
    input wire [    COUNT_W-1:0] in_count,
    input wire                   in_idle,
    input wire                   valid_s1,
    input wire                   valid_s2,
    input wire [OUT_COUNT_W-1:0] out_count,
    input wire                   push,
    input wire [     TIME_W-1:0] push_time,
    input wire [       EL_W-1:0] push_elem,
    input wire                   resync,
    input wire                   flush_clear,
    input wire [  TIMEOUT_W-1:0] timer
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_CLASSES = AO_CI_ENERGY + 1;

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  wire take = s_axis_tvalid & s_axis_tready;
  wire deliver = in_valid & in_ready;
  wire [WORD_CLASSES-1:0] word_class = in_count[WORD_CLASSES-1:0];

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------
  a_tready_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |-> !s_axis_tready);

  a_tready_run :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) s_axis_tready |-> cfg_run);

  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ));

  a_elem_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_valid && !in_ready |=> in_valid && $stable(
      in_elem
  ));

  a_elem_kind :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_valid |-> in_elem[AO_EL_KIND_LSB+1] == 1'b0);

  a_time_word_bare :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_valid && (in_elem[AO_EL_KIND_LSB+:2] == AO_EL_KIND_TIME) |->
      in_elem[AO_MEMBER_W-1:AO_EL_ENERGY_LSB] == '0);

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) int'(out_count) <= OUT_DEPTH);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      push |-> (int'(out_count) < OUT_DEPTH) || deliver);

  a_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) in_valid == (out_count != 0));

  a_words_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      int'(out_count) + int'(valid_s1) + int'(valid_s2) <= OUT_DEPTH);

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_idle == (!valid_s1 && !valid_s2 && (out_count == 0) && (in_count == '0)));

  // ---------------------------------------------------------------------------
  // Every word taken is counted once, three cycles later
  // ---------------------------------------------------------------------------
  a_word_counted :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) take |-> ##3 $onehot(
      word_class
  ));

  a_class_has_word :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) (word_class != '0) |-> $past(
      take, 3
  ));

  a_resync_is_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_count[AO_CI_RESYNCS] |-> in_count[AO_CI_ORDER]);

  // Words taken equal the classes counted plus the words on their way
  integer taken_total;
  integer counted_total;
  integer counted_now;

  always @(*) begin
    counted_now = 0;
    for (int class_index = 0; class_index < WORD_CLASSES; class_index++) begin
      counted_now += int'(word_class[class_index]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total   <= 0;
      counted_total <= 0;
    end else begin
      taken_total   <= taken_total + int'(take);
      counted_total <= counted_total + counted_now;
    end
  end

  a_counter_balance :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      taken_total == counted_total + counted_now + int'(valid_s1) + int'(valid_s2));

  // ---------------------------------------------------------------------------
  // Elements pushed in time order, unless a resynchronization came between
  // ---------------------------------------------------------------------------
  reg              pushed_before;
  reg              resync_since;
  reg [TIME_W-1:0] pushed_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_before <= 1'b0;
      resync_since  <= 1'b0;
      pushed_time   <= '0;
    end else if (flush_clear) begin
      pushed_before <= 1'b0;
      resync_since  <= 1'b0;
    end else begin
      if (push) begin
        pushed_before <= 1'b1;
        pushed_time   <= push_time;
        resync_since  <= 1'b0;
      end else if (resync) begin
        resync_since <= 1'b1;
      end
    end
  end

  wire [TIME_W-1:0] push_step = push_time - pushed_time;

  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      push && pushed_before && !resync_since |-> !push_step[TIME_W-1]);

  // Elements leave the buffer in the order they were pushed, with their fields
  logic [EL_W-1:0] pushed_elems    [$];
  logic            buffer_order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_elems.delete();
      buffer_order_ok <= 1'b1;
    end else begin
      if (deliver) begin
        buffer_order_ok <= (pushed_elems.size() != 0) && (pushed_elems[0] == in_elem);
        if (pushed_elems.size() != 0) void'(pushed_elems.pop_front());
      end else begin
        buffer_order_ok <= 1'b1;
      end
      if (push) pushed_elems.push_back(push_elem);
    end
  end

  a_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) buffer_order_ok);

  // ---------------------------------------------------------------------------
  // Timer and quiet mark
  // ---------------------------------------------------------------------------
  a_quiet_with_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) $rose(
      in_quiet
  ) |-> in_count[AO_CI_TIMEOUTS]);

  a_timeout_marks :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      in_count[AO_CI_TIMEOUTS] |-> in_quiet);

  a_timer_holds :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      !cfg_run && !cfg_flush && !deliver |=> $stable(
      timer
  ));

  a_quiet_clears :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      deliver || cfg_flush |=> !in_quiet);

endmodule

bind ao_sorter_input ao_sorter_input_checker #(
    .EL_W       (AO_EL_W),
    .TIME_W     (TIME_W),
    .COUNT_W    (COUNT_W),
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W),
    .TIMEOUT_W  (AO_SO_TIMEOUT_W)
) u_input_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .cfg_run      (cfg_run),
    .cfg_flush    (cfg_flush),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_elem      (in_elem),
    .in_quiet     (in_quiet),
    .in_count     (in_count),
    .in_idle      (in_idle),
    .valid_s1     (in_valid_s1),
    .valid_s2     (in_valid_s2),
    .out_count    (in_out_count),
    .push         (in_push),
    .push_time    (in_time_s2),
    .push_elem    (in_elem_s2),
    .resync       (in_resync),
    .flush_clear  (in_flush_clear),
    .timer        (in_timer)
);
