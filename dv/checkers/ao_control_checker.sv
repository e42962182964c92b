// =============================================================================
// ao_control_checker.sv : control state and dispatch assertions
// =============================================================================
module ao_control_checker #(
    parameter integer LANES = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      2:0] ctl_state,
    input wire             reg_clear_pending,
    input wire             hm_burst_open,
    input wire             set_valid,
    input wire             set_marker,
    input wire             ctl_ready,
    input wire [LANES-1:0] lan_rec_ready,
    input wire [LANES-1:0] ctl_rec_valid,
    input wire [LANES-1:0] lan_idle,
    input wire             arb_idle,
    input wire             rat_idle,
    input wire             rmw_idle,
    input wire             ctl_take,
    input wire             ctl_barrier_open,
    input wire             ctl_sweep_start,
    input wire             ctl_cmd_pending,
    input wire             ctl_flush_go,
    input wire             reg_run,
    input wire             ctl_run_clear,
    input wire             swp_done
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_SWEEP = 3'd3;
  localparam [2:0] STATE_CLEAR = 3'd4;

  wire all_idle = (&lan_idle) && arb_idle && rat_idle && rmw_idle;

  // Cycles in a row with every unit idle, as the drain counts them
  reg [2:0] idle_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= 3'd0;
    end else if (!all_idle) begin
      idle_run_q <= 3'd0;
    end else if (idle_run_q != 3'd7) begin
      idle_run_q <= idle_run_q + 3'd1;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_state <= STATE_CLEAR)
  else $error("illegal control state %0d", ctl_state);

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctl_state))
  else $error("unknown control state");

  a_sweep_start_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_sweep_start |-> ($past(ctl_state) == STATE_DRAIN && $past(all_idle))
      || ($past(ctl_state) == STATE_IDLE && $past(reg_clear_pending) && !$past(hm_burst_open)))
  else $error("sweep started without a drain or a clear command");

  a_sweep_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_sweep_start && $past(ctl_state) == STATE_DRAIN |-> $past(idle_run_q) >= 3'd4)
  else $error("sweep started before the units settled idle");

  a_sweep_to_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == STATE_SWEEP && reg_run ##1 ctl_state == STATE_IDLE |-> ctl_run_clear)
  else $error("sweep ended in IDLE with CTRL.RUN set and no framing error");

  a_sweep_error_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == STATE_SWEEP ##1 ctl_state == STATE_RUN |-> !ctl_run_clear)
  else $error("sweep with a framing error went on to RUN");

  a_sweep_start_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_sweep_start |-> ctl_state == STATE_SWEEP || ctl_state == STATE_CLEAR)
  else $error("sweep start outside SWEEP or CLEAR");

  a_sweep_ends_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_state == STATE_SWEEP || ctl_state == STATE_CLEAR) ##1 ctl_state != $past(ctl_state)
      |-> $past(swp_done))
  else $error("sweep left before its done pulse");

  a_leave_idle_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == STATE_IDLE ##1 ctl_state != STATE_IDLE |-> !$past(hm_burst_open))
  else $error("IDLE left with a burst open");

  a_barrier_on_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state != STATE_RUN ##1 ctl_state == STATE_RUN |-> ctl_barrier_open)
  else $error("RUN entered without reopening the barrier");

  a_barrier_only_run :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_barrier_open |-> ctl_state == STATE_RUN)
  else $error("barrier reopened outside RUN");

  a_drain_to_sweep_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == STATE_DRAIN ##1 ctl_state != STATE_DRAIN |-> $past(all_idle))
  else $error("DRAIN left with work in flight");

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  a_dispatch_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ctl_rec_valid) |-> ctl_state == STATE_RUN)
  else $error("record dispatched outside RUN");

  a_dispatch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_rec_valid))
  else $error("record offered to several lanes");

  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ctl_rec_valid) |-> (|(ctl_rec_valid & lan_rec_ready)) && ctl_ready && set_valid && !set_marker)
  else $error("record offered to a lane that is not ready");

  a_take_run :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_take |-> ctl_state == STATE_RUN)
  else $error("screen takes words outside RUN");

  a_set_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && !ctl_ready |=> set_valid)
  else $error("setup dropped a record before dispatch");

  // ===========================================================================
  // Commands
  // ===========================================================================
  a_pending_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cmd_pending |-> ctl_state == STATE_IDLE)
  else $error("command pending outside IDLE");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_flush_go |-> ctl_state == STATE_IDLE)
  else $error("flush served outside IDLE");

endmodule

bind ao_control ao_control_checker #(
    .LANES(LANES)
) u_ao_control_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_state        (ctl_state),
    .reg_clear_pending(reg_clear_pending),
    .hm_burst_open    (hm_burst_open),
    .set_valid        (set_valid),
    .set_marker       (set_marker),
    .ctl_ready        (ctl_ready),
    .lan_rec_ready    (lan_rec_ready),
    .ctl_rec_valid    (ctl_rec_valid),
    .lan_idle         (lan_idle),
    .arb_idle         (arb_idle),
    .rat_idle         (rat_idle),
    .rmw_idle         (rmw_idle),
    .ctl_take         (ctl_take),
    .ctl_barrier_open (ctl_barrier_open),
    .ctl_sweep_start  (ctl_sweep_start),
    .ctl_cmd_pending  (ctl_cmd_pending),
    .ctl_flush_go     (ctl_flush_go),
    .reg_run          (reg_run),
    .ctl_run_clear    (ctl_run_clear),
    .swp_done         (swp_done)
);
