// =============================================================================
// ao_control.v : run state, dispatch and drain
// =============================================================================
module ao_control (
    clk,
    rst_n,
    reg_run,
    reg_clear_pending,
    reg_flush_pending,
    hm_burst_open,
    set_valid,
    ctl_ready,
    set_marker,
    set_marker_bad,
    set_rec,
    scr_busy,
    set_busy,
    lan_rec_ready,
    ctl_rec_valid,
    ctl_rec,
    lan_idle,
    arb_idle,
    rat_idle,
    rmw_idle,
    rmw_inc_pulse,
    hm_acc_write_nonzero,
    swp_done,
    swp_frame_err,
    swp_flush_done,
    ctl_state,
    ctl_cmd_pending,
    ctl_take,
    ctl_barrier_open,
    ctl_sweep_start,
    ctl_sweep_mode,
    ctl_flush_go,
    ctl_clear_ack,
    ctl_run_clear,
    ctl_subset_next,
    ctl_subset_err,
    ctl_acc_dirty,
    ctl_sticky_set,
    ctl_cnt_add
);

  parameter integer LANES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_run;
  input reg_clear_pending;
  input reg_flush_pending;
  input hm_burst_open;
  input set_valid;
  output ctl_ready;
  input set_marker;
  input set_marker_bad;
  input [AO_REC_W-1:0] set_rec;
  input scr_busy;
  input set_busy;
  input [LANES-1:0] lan_rec_ready;
  output [LANES-1:0] ctl_rec_valid;
  output [AO_REC_W-1:0] ctl_rec;
  input [LANES-1:0] lan_idle;
  input arb_idle;
  input rat_idle;
  input rmw_idle;
  input rmw_inc_pulse;
  input hm_acc_write_nonzero;
  input swp_done;
  input swp_frame_err;
  input swp_flush_done;
  output [2:0] ctl_state;
  output ctl_cmd_pending;
  output ctl_take;
  output ctl_barrier_open;
  output ctl_sweep_start;
  output [1:0] ctl_sweep_mode;
  output ctl_flush_go;
  output ctl_clear_ack;
  output ctl_run_clear;
  output ctl_subset_next;
  output ctl_subset_err;
  output ctl_acc_dirty;
  output [AO_STICKY_W-1:0] ctl_sticky_set;
  output [AO_CNT_COUNT*AO_CNT_ADD_W-1:0] ctl_cnt_add;

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // Unit idle flags can trail a hand-off between units by a cycle, so DRAIN
  // only ends after every flag has read idle for this many cycles in a row.
  localparam integer SETTLE_CYCLES = 4;
  localparam integer SETTLE_W = 3;

  // ===========================================================================
  // State registers
  // ===========================================================================
  reg [2:0] state_q;
  reg [2:0] state_next;
  reg marker_taken_q;
  reg marker_bad_q;
  reg flush_active_q;
  reg frame_err_q;
  reg acc_dirty_q;
  reg [LANE_W-1:0] lane_ptr_q;
  reg [SETTLE_W-1:0] settle_q;

  // Registered pulses
  reg barrier_open_q;
  reg sweep_start_q;
  reg [1:0] sweep_mode_q;
  reg clear_ack_q;
  reg run_clear_q;
  reg subset_next_q;
  reg subset_err_q;
  reg sweep_done_q;
  reg clear_done_q;
  reg empty_subset_q;
  reg frame_error_q;

  wire in_idle = (state_q == AO_ST_IDLE);
  wire in_run = (state_q == AO_ST_RUN);
  wire in_drain = (state_q == AO_ST_DRAIN);
  wire in_sweep = (state_q == AO_ST_SWEEP);
  wire in_clear = (state_q == AO_ST_CLEAR);

  // ===========================================================================
  // IDLE commands
  // ===========================================================================
  wire idle_free = in_idle && !hm_burst_open && !flush_active_q;
  wire start_clear = idle_free && reg_clear_pending;
  wire start_flush = idle_free && !reg_clear_pending && reg_flush_pending;
  // CTRL.RUN still reads one in the cycle of a hardware clear, so a RUN is
  // not started while that pulse is out.
  wire start_run = idle_free && !reg_clear_pending && !reg_flush_pending && reg_run && !run_clear_q;

  assign ctl_cmd_pending = in_idle
                         && (reg_clear_pending
                             || reg_run
                             || (reg_flush_pending && !flush_active_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
    end else if (flush_active_q && swp_flush_done) begin
      flush_active_q <= 1'b0;
    end else if (start_flush) begin
      flush_active_q <= 1'b1;
    end
  end

  assign ctl_flush_go = flush_active_q;

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  wire              marker_head = in_run && set_valid && set_marker;
  wire              record_head = in_run && set_valid && !set_marker;
  reg  [ LANES-1:0] lane_pick;
  reg  [LANE_W-1:0] lane_pick_index;
  reg               lane_found;
  reg  [  LANE_W:0] lane_probe;

  // Rotating choice from lane_ptr_q
  always @* begin
    lane_pick       = {LANES{1'b0}};
    lane_pick_index = lane_ptr_q;
    lane_found      = 1'b0;
    lane_probe      = {(LANE_W + 1) {1'b0}};
    for (integer offset = 0; offset < LANES; offset = offset + 1) begin
      lane_probe = {1'b0, lane_ptr_q} + offset[LANE_W:0];
      if (lane_probe >= LANES[LANE_W:0]) begin
        lane_probe = lane_probe - LANES[LANE_W:0];
      end
      if (!lane_found && lan_rec_ready[lane_probe[LANE_W-1:0]]) begin
        lane_found = 1'b1;
        lane_pick_index = lane_probe[LANE_W-1:0];
      end
    end
    if (lane_found) begin
      lane_pick[lane_pick_index] = 1'b1;
    end
  end

  wire record_taken = record_head && lane_found;

  assign ctl_rec_valid = record_head ? lane_pick : {LANES{1'b0}};
  assign ctl_rec = set_rec;
  assign ctl_ready = marker_head || record_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ptr_q <= {LANE_W{1'b0}};
    end else if (record_taken) begin
      if (lane_pick_index == LANES[LANE_W-1:0] - 1'b1) begin
        lane_ptr_q <= {LANE_W{1'b0}};
      end else begin
        lane_ptr_q <= lane_pick_index + 1'b1;
      end
    end
  end

  assign ctl_take = in_run && reg_run;

  // ===========================================================================
  // Drain detection
  // ===========================================================================
  wire all_idle = (&lan_idle) && arb_idle && rat_idle && rmw_idle;
  wire drained = in_drain && all_idle && (settle_q == SETTLE_CYCLES[SETTLE_W-1:0]);
  wire upstream_empty = !scr_busy && !set_busy && !set_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (!in_drain || !all_idle) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (settle_q != SETTLE_CYCLES[SETTLE_W-1:0]) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Marker held from dispatch to the end of DRAIN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_taken_q <= 1'b0;
      marker_bad_q   <= 1'b0;
    end else if (marker_head) begin
      marker_taken_q <= 1'b1;
      marker_bad_q   <= set_marker_bad;
    end else if (drained) begin
      marker_taken_q <= 1'b0;
      marker_bad_q   <= 1'b0;
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================
  wire sweep_end = in_sweep && swp_done;
  wire clear_end = in_clear && swp_done;
  wire frame_err_end = sweep_end && (frame_err_q || swp_frame_err);
  wire drain_to_sweep = drained && marker_taken_q && !marker_bad_q;
  wire drain_to_clear = drained && marker_taken_q && marker_bad_q;
  wire sweep_to_run = sweep_end && !frame_err_end && reg_run;
  wire enter_run = start_run || sweep_to_run;

  always @* begin
    state_next = state_q;
    case (state_q)
      AO_ST_IDLE: begin
        if (start_clear) begin
          state_next = AO_ST_CLEAR;
        end else if (start_run) begin
          state_next = AO_ST_RUN;
        end
      end
      AO_ST_RUN: begin
        if (marker_head) begin
          state_next = AO_ST_DRAIN;
        end else if (!reg_run && upstream_empty) begin
          state_next = AO_ST_DRAIN;
        end
      end
      AO_ST_DRAIN: begin
        if (drain_to_sweep) begin
          state_next = AO_ST_SWEEP;
        end else if (drain_to_clear) begin
          state_next = AO_ST_CLEAR;
        end else if (drained) begin
          state_next = AO_ST_IDLE;
        end
      end
      AO_ST_SWEEP: begin
        if (sweep_to_run) begin
          state_next = AO_ST_RUN;
        end else if (sweep_end) begin
          state_next = AO_ST_IDLE;
        end
      end
      AO_ST_CLEAR: begin
        if (clear_end) begin
          state_next = AO_ST_IDLE;
        end
      end
      default: begin
        state_next = AO_ST_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AO_ST_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Frame error seen at any point of the sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_err_q <= 1'b0;
    end else if (!in_sweep || swp_done) begin
      frame_err_q <= 1'b0;
    end else if (swp_frame_err) begin
      frame_err_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Accumulator dirty flag
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_dirty_q <= 1'b0;
    end else if (rmw_inc_pulse || hm_acc_write_nonzero) begin
      acc_dirty_q <= 1'b1;
    end else if (sweep_end || clear_end) begin
      acc_dirty_q <= 1'b0;
    end
  end

  assign ctl_acc_dirty = acc_dirty_q;

  // ===========================================================================
  // Pulses
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_open_q <= 1'b0;
      sweep_start_q  <= 1'b0;
      sweep_mode_q   <= AO_SWEEP_PASS;
      clear_ack_q    <= 1'b0;
      run_clear_q    <= 1'b0;
      subset_next_q  <= 1'b0;
      subset_err_q   <= 1'b0;
      sweep_done_q   <= 1'b0;
      clear_done_q   <= 1'b0;
      empty_subset_q <= 1'b0;
      frame_error_q  <= 1'b0;
    end else begin
      barrier_open_q <= enter_run;
      sweep_start_q  <= start_clear || drain_to_sweep || drain_to_clear;
      clear_ack_q    <= start_clear;
      run_clear_q    <= drain_to_clear || frame_err_end;
      subset_next_q  <= sweep_end;
      subset_err_q   <= drain_to_clear;
      sweep_done_q   <= sweep_end;
      clear_done_q   <= clear_end;
      empty_subset_q <= drain_to_sweep && !acc_dirty_q;
      frame_error_q  <= frame_err_end;
      if (drain_to_sweep) begin
        sweep_mode_q <= acc_dirty_q ? AO_SWEEP_UPDATE : AO_SWEEP_PASS;
      end else if (start_clear || drain_to_clear) begin
        sweep_mode_q <= AO_SWEEP_CLEAR;
      end
    end
  end

  assign ctl_state                              = state_q;
  assign ctl_barrier_open                       = barrier_open_q;
  assign ctl_sweep_start                        = sweep_start_q;
  assign ctl_sweep_mode                         = sweep_mode_q;
  assign ctl_clear_ack                          = clear_ack_q;
  assign ctl_run_clear                          = run_clear_q;
  assign ctl_subset_next                        = subset_next_q;
  assign ctl_subset_err                         = subset_err_q;

  // ===========================================================================
  // Sticky bits and counters
  // ===========================================================================
  assign ctl_sticky_set[AO_STICKY_SWEEP_DONE]   = sweep_done_q;
  assign ctl_sticky_set[AO_STICKY_ACC_SAT]      = 1'b0;
  assign ctl_sticky_set[AO_STICKY_UPDATE_SAT]   = 1'b0;
  assign ctl_sticky_set[AO_STICKY_FRAME_ERR]    = frame_error_q;
  assign ctl_sticky_set[AO_STICKY_SUBSET_ERR]   = subset_err_q;
  assign ctl_sticky_set[AO_STICKY_CLEAR_DONE]   = clear_done_q;
  assign ctl_sticky_set[AO_STICKY_EMPTY_SUBSET] = empty_subset_q;

  genvar counter;
  generate
    for (counter = 0; counter < AO_CNT_COUNT; counter = counter + 1) begin : g_cnt
      if (counter == AO_CNT_SWEEPS) begin : g_sweeps
        assign ctl_cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {
          {(AO_CNT_ADD_W - 1) {1'b0}}, sweep_done_q
        };
      end else if (counter == AO_CNT_EMPTY_SUBSET) begin : g_empty
        assign ctl_cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {
          {(AO_CNT_ADD_W - 1) {1'b0}}, empty_subset_q
        };
      end else if (counter == AO_CNT_SUBSET_ERR) begin : g_subset_err
        assign ctl_cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {
          {(AO_CNT_ADD_W - 1) {1'b0}}, subset_err_q
        };
      end else if (counter == AO_CNT_FRAME_ERR) begin : g_frame_err
        assign ctl_cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {
          {(AO_CNT_ADD_W - 1) {1'b0}}, frame_error_q
        };
      end else begin : g_zero
        assign ctl_cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {AO_CNT_ADD_W{1'b0}};
      end
    end
  endgenerate

endmodule
