// =============================================================================
// ao_sorter_window_checker.sv : prompt window grouping assertions
// =============================================================================

module ao_sorter_window_checker #(
    parameter integer MULT_MAX  = 4,
    parameter integer ME_W      = 59,
    parameter integer GI_W      = 271,
    parameter integer TIME_W    = 27,
    parameter integer WINDOW_W  = 16,
    parameter integer COUNT_W   = 4,
    parameter integer OUT_COUNT = 2
) (
    input wire                clk,
    input wire                rst_n,
    input wire [WINDOW_W-1:0] cfg_window,
    input wire                win_valid,
    input wire                win_ready,
    input wire [    ME_W-1:0] win_elem,
    input wire                op_valid,
    input wire                op_ready,
    input wire [    ME_W-1:0] op_elem,
    input wire                grp_valid,
    input wire                grp_ready,
    input wire [    GI_W-1:0] grp_item,
    input wire                win_single,
    input wire                win_idle,
    input wire                advance,
    input wire                opens,
    input wire                joins,
    input wire                closes,
    input wire                single_elem,
    input wire                end_elem,
    input wire [  TIME_W-1:0] elem_time,
    input wire                group_open,
    input wire [ COUNT_W-1:0] group_count,
    input wire                group_overflow,
    input wire [         1:0] out_count,
    input wire                stage_valid
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // Signed difference of two times, modulo 2^27
  function automatic integer time_diff(input [TIME_W-1:0] a, input [TIME_W-1:0] b);
    reg [TIME_W-1:0] raw;
    begin
      raw = a - b;
      time_diff = raw[TIME_W-1] ? (int'(raw) - (1 << TIME_W)) : int'(raw);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      op_valid && !op_ready |=> op_valid && $stable(
      op_elem
  ));

  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      grp_valid && !grp_ready |=> grp_valid && $stable(
      grp_item
  ));

  // An opener is written in exactly the cycle its group opens
  a_opener_written_on_open :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      (op_valid && op_ready) == (advance && opens));

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) !stage_valid |-> win_ready);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) int'(out_count) <= OUT_COUNT);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      win_idle |-> !grp_valid && !group_open && !stage_valid);

  // ---------------------------------------------------------------------------
  // Window decision against the rule d(time, t0) <= WINDOW
  // ---------------------------------------------------------------------------
  reg [TIME_W-1:0] opener_time;

  always @(posedge clk) begin
    if (advance && opens) opener_time <= elem_time;
  end

  a_single_one_role :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      advance && single_elem |-> $onehot(
      {opens, joins}
  ));

  a_join_inside :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      advance && joins |-> group_open && time_diff(
      elem_time, opener_time
  ) <= int'(cfg_window));

  a_close_outside :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      advance && group_open && !end_elem |->
      closes == (time_diff(
      elem_time, opener_time
  ) > int'(cfg_window)));

  a_end_closes :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      advance && end_elem |-> closes == group_open && !opens);

  a_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      win_single == (advance && single_elem));

  // ---------------------------------------------------------------------------
  // Every single lies in exactly one group
  // ---------------------------------------------------------------------------
  // The checker keeps each group's full size, so the singles taken equal the
  // sizes of the closed groups plus the open one.
  longint singles_taken;
  longint singles_grouped;
  int     group_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singles_taken   <= 0;
      singles_grouped <= 0;
      group_size      <= 0;
    end else if (advance) begin
      if (single_elem) singles_taken <= singles_taken + 1;
      if (closes) singles_grouped <= singles_grouped + group_size;
      if (opens) group_size <= 1;
      else if (joins) group_size <= group_size + 1;
      else if (closes) group_size <= 0;
    end
  end

  a_singles_balance :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      singles_taken == singles_grouped + (group_open ? group_size : 0));

  a_group_fields :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      group_open |-> int'(group_count) == ((group_size < MULT_MAX) ? group_size : MULT_MAX) &&
      group_overflow == (group_size > MULT_MAX));

  a_item_fields :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      grp_valid && grp_item[AO_GI_KIND_LSB+:2] == AO_GI_KIND_GROUP |->
      grp_item[AO_GI_COUNT_LSB+:COUNT_W] >= 1 &&
      int'(grp_item[AO_GI_COUNT_LSB+:COUNT_W]) <= MULT_MAX &&
      (!grp_item[AO_GI_OVERFLOW] || int'(grp_item[AO_GI_COUNT_LSB+:COUNT_W]) == MULT_MAX));

  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      grp_valid |-> grp_item[AO_GI_KIND_LSB+:2] != 2'b11);

  // The merged stream carries no reserved kind
  a_elem_kind :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      win_valid |-> win_elem[AO_EL_KIND_LSB+:2] != 2'b11);

endmodule

bind ao_sorter_window ao_sorter_window_checker #(
    .MULT_MAX (MULT_MAX),
    .ME_W     (AO_ME_W),
    .GI_W     (GI_W),
    .TIME_W   (TIME_W),
    .WINDOW_W (AO_SO_WINDOW_W),
    .COUNT_W  (COUNT_W),
    .OUT_COUNT(OUT_DEPTH)
) u_window_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_window    (cfg_window),
    .win_valid     (win_valid),
    .win_ready     (win_ready),
    .win_elem      (win_elem),
    .op_valid      (op_valid),
    .op_ready      (op_ready),
    .op_elem       (op_elem),
    .grp_valid     (grp_valid),
    .grp_ready     (grp_ready),
    .grp_item      (grp_item),
    .win_single    (win_single),
    .win_idle      (win_idle),
    .advance       (win_advance_s0),
    .opens         (win_opens_s0),
    .joins         (win_joins_s0),
    .closes        (win_closes_s0),
    .single_elem   (win_single_s0),
    .end_elem      (win_end_elem_s0),
    .elem_time     (win_time_s0),
    .group_open    (win_open),
    .group_count   (win_count),
    .group_overflow(win_overflow),
    .out_count     (win_out_count),
    .stage_valid   (win_valid_s0)
);
