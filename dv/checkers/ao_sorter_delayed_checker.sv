// =============================================================================
// ao_sorter_delayed_checker.sv : delayed window and opener queue assertions
// =============================================================================

module ao_sorter_delayed_checker #(
    parameter integer OPENER_DEPTH = 32,
    parameter integer ELEM_DEPTH   = 16,
    parameter integer OUT_DEPTH    = 8,
    parameter integer OUT_COUNT_W  = 4,
    parameter integer ME_W         = 59,
    parameter integer GI_W         = 271,
    parameter integer TIME_W       = 27,
    parameter integer WINDOW_W     = 16,
    parameter integer END_COUNT_W  = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [   WINDOW_W-1:0] cfg_window,
    input wire                   op_valid,
    input wire                   op_ready,
    input wire [       ME_W-1:0] op_elem,
    input wire                   grp_valid,
    input wire                   grp_ready,
    input wire [       GI_W-1:0] grp_item,
    input wire                   dly_idle,
    input wire                   queue_full,
    input wire                   elem_valid,
    input wire [     TIME_W-1:0] elem_time,
    input wire                   step,
    input wire                   load,
    input wire                   close,
    input wire                   lone,
    input wire                   consume,
    input wire                   partner,
    input wire                   end_out,
    input wire [            1:0] items,
    input wire [OUT_COUNT_W-1:0] out_count,
    input wire                   interval_open,
    input wire [     TIME_W-1:0] interval_start,
    input wire [     TIME_W-1:0] interval_end,
    input wire [     TIME_W-1:0] next_start,
    input wire [     TIME_W-1:0] next_end,
    input wire [     TIME_W-1:0] new_start,
    input wire [     TIME_W-1:0] new_end,
    input wire [END_COUNT_W-1:0] ends_pending
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A full queue stalls the prompt window for at most this many cycles in
  // which the delayed group buffer has room for two items
  localparam integer STALL_BOUND = ELEM_DEPTH + 3;

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  function automatic integer time_diff(input [TIME_W-1:0] a, input [TIME_W-1:0] b);
    reg [TIME_W-1:0] raw;
    begin
      raw = a - b;
      time_diff = raw[TIME_W-1] ? (int'(raw) - (1 << TIME_W)) : int'(raw);
    end
  endfunction

  wire              push = op_valid && op_ready;
  wire [TIME_W-1:0] op_time = op_elem[AO_EL_TIME_LSB+:TIME_W];
  wire              closing = step && close;
  wire              closing_lone = step && lone;
  wire              room_two = int'(out_count) + 2 <= OUT_DEPTH;

  // ---------------------------------------------------------------------------
  // Handshakes and group buffer
  // ---------------------------------------------------------------------------
  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      grp_valid && !grp_ready |=> grp_valid && $stable(
      grp_item
  ));

  a_items_room :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      step |-> int'(out_count) + int'(items) <= OUT_DEPTH);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) int'(out_count) <= OUT_DEPTH);

  a_step_valid :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      (consume || load || closing || closing_lone) |-> elem_valid);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      dly_idle |-> !grp_valid && !interval_open && !elem_valid);

  // ---------------------------------------------------------------------------
  // Opener queue is never overwritten
  // ---------------------------------------------------------------------------
  a_queue_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) push |-> !queue_full);

  a_ready_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) ends_pending != 0 |-> !op_ready);

  // Openers arrive more than WINDOW apart
  reg [TIME_W-1:0] last_opener;
  reg              last_opener_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_opener_known <= 1'b0;
    end else if (step && end_out) begin
      last_opener_known <= 1'b0;
    end else if (push) begin
      last_opener_known <= 1'b1;
      last_opener       <= op_time;
    end
  end

  a_openers_apart :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      push && last_opener_known |-> time_diff(
      op_time, last_opener
  ) > int'(cfg_window));

  // ---------------------------------------------------------------------------
  // Intervals never overlap
  // ---------------------------------------------------------------------------
  // A lone interval closes ahead of the one loaded in the same cycle
  reg  [TIME_W-1:0] last_end;
  reg               last_end_known;
  wire [TIME_W-1:0] before_load = closing_lone ? next_end : last_end;
  wire              before_known = closing_lone || last_end_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end_known <= 1'b0;
    end else if (step && end_out) begin
      last_end_known <= 1'b0;
    end else if (load) begin
      last_end_known <= 1'b1;
      last_end       <= new_end;
    end else if (closing_lone) begin
      last_end_known <= 1'b1;
      last_end       <= next_end;
    end
  end

  a_lone_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      closing_lone && last_end_known |-> time_diff(
      next_start, last_end
  ) > 0);

  a_load_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      load && before_known |-> time_diff(
      new_start, before_load
  ) > 0);

  a_load_vacant :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      load |-> !interval_open || closing);

  a_interval_span :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) interval_open |-> time_diff(
      interval_end, interval_start
  ) == int'(cfg_window));

  // Partners fall inside their interval, ends included
  a_partner_inside_new :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      consume && partner && load |->
      time_diff(
      elem_time, new_start
  ) >= 0 && time_diff(
      elem_time, new_end
  ) <= 0);

  a_partner_inside_open :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      consume && partner && !load |->
      interval_open && time_diff(
      elem_time, interval_start
  ) >= 0 && time_diff(
      elem_time, interval_end
  ) <= 0);

  // ---------------------------------------------------------------------------
  // Stall of a full queue ends within its bound
  // ---------------------------------------------------------------------------
  int stall_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_cycles <= 0;
    else if (!(op_valid && queue_full && ends_pending == 0)) stall_cycles <= 0;
    else if (room_two) stall_cycles <= stall_cycles + 1;
  end

  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) stall_cycles <= STALL_BOUND);

endmodule

bind ao_sorter_delayed ao_sorter_delayed_checker #(
    .OPENER_DEPTH(OPENER_DEPTH),
    .ELEM_DEPTH  (ELEM_DEPTH),
    .OUT_DEPTH   (OUT_DEPTH),
    .OUT_COUNT_W (OUT_COUNT_W),
    .ME_W        (AO_ME_W),
    .GI_W        (GI_W),
    .TIME_W      (TIME_W),
    .WINDOW_W    (AO_SO_WINDOW_W),
    .END_COUNT_W (END_COUNT_W)
) u_delayed_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_window    (cfg_window),
    .op_valid      (op_valid),
    .op_ready      (op_ready),
    .op_elem       (op_elem),
    .grp_valid     (grp_valid),
    .grp_ready     (grp_ready),
    .grp_item      (grp_item),
    .dly_idle      (dly_idle),
    .queue_full    (dly_oq_full),
    .elem_valid    (dly_eq_valid),
    .elem_time     (dly_time),
    .step          (dly_step),
    .load          (dly_load),
    .close         (dly_close),
    .lone          (dly_lone),
    .consume       (dly_consume),
    .partner       (dly_partner),
    .end_out       (dly_end_out),
    .items         (dly_items),
    .out_count     (dly_out_count),
    .interval_open (dly_open),
    .interval_start(dly_start),
    .interval_end  (dly_end),
    .next_start    (dly_next_start),
    .next_end      (dly_next_end),
    .new_start     (dly_new_start),
    .new_end       (dly_new_end),
    .ends_pending  (dly_ends)
);
