// =============================================================================
// ao_setup_checker.sv : LOR setup handshake and FIFO assertions
// =============================================================================
module ao_setup_checker #(
    parameter int NX         = 128,
    parameter int NY         = 128,
    parameter int NZ         = 96,
    parameter int REC_W      = 317,
    parameter int CREDIT_W   = 6,
    parameter int FIFO_DEPTH = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                scr_valid,
    input logic                set_ready,
    input logic                set_valid,
    input logic                ctl_ready,
    input logic                set_marker,
    input logic                set_marker_bad,
    input logic [   REC_W-1:0] set_rec,
    input logic                set_empty_pulse,
    input logic                set_busy,
    input logic [CREDIT_W-1:0] credit,
    input logic [CREDIT_W-1:0] fifo_count,
    input logic [         1:0] out_count,
    input logic                fifo_rd_pending,
    input logic                fifo_push,
    input logic                pipe_enter,
    input logic                pipe_out,
    input logic                pipe_marker
);

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  localparam int AXIS_LSB = 0;
  localparam int START_LSB = 2;
  localparam int STEPS_LSB = 10;
  localparam int PLANE_W = 8;

  logic [1:0] axis;
  logic [PLANE_W:0] start;
  logic [PLANE_W:0] steps;
  int unsigned planes;

  assign axis   = set_rec[AXIS_LSB+:2];
  assign start  = {1'b0, set_rec[START_LSB+:PLANE_W]};
  assign steps  = {1'b0, set_rec[STEPS_LSB+:PLANE_W]};
  assign planes = (axis == 2'd0) ? NX : (axis == 2'd1) ? NY : NZ;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && !ctl_ready |=> set_valid && $stable(
      set_rec
  ) && $stable(
      set_marker
  ) && $stable(
      set_marker_bad
  ));

  a_intake_rate :
  assert property (@(posedge clk) disable iff (!rst_n) scr_valid && set_ready |=> !set_ready);

  // The carried-field buffers are sized for one event every two cycles.
  a_event_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_enter |=> !pipe_enter);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({set_valid, set_ready}));

  // ---------------------------------------------------------------------------
  // Credits and output FIFO
  // ---------------------------------------------------------------------------
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(FIFO_DEPTH));

  a_stored_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count + out_count + fifo_rd_pending <= credit);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> fifo_count < CREDIT_W'(FIFO_DEPTH));

  a_busy_covers_output :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> set_busy);

  // ---------------------------------------------------------------------------
  // Markers and empty events
  // ---------------------------------------------------------------------------
  a_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_out && pipe_marker |-> fifo_push);

  a_drop_or_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_empty_pulse && fifo_push));

  a_empty_is_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_empty_pulse |-> pipe_out && !pipe_marker);

  a_marker_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid && set_marker |-> set_rec == '0);

  a_range_in_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && !set_marker |-> steps != '0 && axis != 2'd3 && start + steps <= planes);

endmodule

bind ao_setup ao_setup_checker #(
    .NX        (NX),
    .NY        (NY),
    .NZ        (NZ),
    .REC_W     (AO_REC_W),
    .CREDIT_W  (CREDIT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_setup_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .scr_valid      (scr_valid),
    .set_ready      (set_ready),
    .set_valid      (set_valid),
    .ctl_ready      (ctl_ready),
    .set_marker     (set_marker),
    .set_marker_bad (set_marker_bad),
    .set_rec        (set_rec),
    .set_empty_pulse(set_empty_pulse),
    .set_busy       (set_busy),
    .credit         (credit_q),
    .fifo_count     (fifo_count),
    .out_count      (out_count),
    .fifo_rd_pending(fifo_rd_pending),
    .fifo_push      (fifo_push),
    .pipe_enter     (valid_s[1]),
    .pipe_out       (pipe_out),
    .pipe_marker    (marker_s44)
);
