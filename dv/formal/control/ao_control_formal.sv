// =============================================================================
// ao_control_formal.sv : sweep start never overlaps work in flight
// =============================================================================
`include "ao_size_formal.vh"

module ao_control_formal #(
    parameter int LANES = CFG_LANES
) (
    clk,
    rst_n,
    reg_run,
    reg_clear_pending,
    reg_flush_pending,
    hm_burst_open,
    set_valid,
    set_marker,
    set_marker_bad,
    set_rec,
    scr_busy,
    set_busy,
    lan_rec_ready,
    lan_idle,
    arb_idle,
    rat_idle,
    rmw_idle,
    rmw_inc_pulse,
    hm_acc_write_nonzero,
    swp_done,
    swp_frame_err,
    swp_flush_done
);

  `include "ao_defs.vh"

  // ---------------------------------------------------------------------------
  // Free inputs
  // ---------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic reg_run;
  input logic reg_clear_pending;
  input logic reg_flush_pending;
  input logic hm_burst_open;
  input logic set_valid;
  input logic set_marker;
  input logic set_marker_bad;
  input logic [AO_REC_W-1:0] set_rec;
  input logic scr_busy;
  input logic set_busy;
  input logic [LANES-1:0] lan_rec_ready;
  input logic [LANES-1:0] lan_idle;
  input logic arb_idle;
  input logic rat_idle;
  input logic rmw_idle;
  input logic rmw_inc_pulse;
  input logic hm_acc_write_nonzero;
  input logic swp_done;
  input logic swp_frame_err;
  input logic swp_flush_done;

  // The drain must see every idle flag high for this many cycles in a row
  localparam int SETTLE_CYCLES = 4;
  localparam int RUN_W = 3;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                                 ctl_ready;
  logic [                    LANES-1:0] ctl_rec_valid;
  logic [                 AO_REC_W-1:0] ctl_rec;
  logic [                          2:0] ctl_state;
  logic                                 ctl_cmd_pending;
  logic                                 ctl_take;
  logic                                 ctl_barrier_open;
  logic                                 ctl_sweep_start;
  logic [                          1:0] ctl_sweep_mode;
  logic                                 ctl_flush_go;
  logic                                 ctl_clear_ack;
  logic                                 ctl_run_clear;
  logic                                 ctl_subset_next;
  logic                                 ctl_subset_err;
  logic                                 ctl_acc_dirty;
  logic [              AO_STICKY_W-1:0] ctl_sticky_set;
  logic [AO_CNT_COUNT*AO_CNT_ADD_W-1:0] ctl_cnt_add;

  ao_control #(
      .LANES(LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_run             (reg_run),
      .reg_clear_pending   (reg_clear_pending),
      .reg_flush_pending   (reg_flush_pending),
      .hm_burst_open       (hm_burst_open),
      .set_valid           (set_valid),
      .ctl_ready           (ctl_ready),
      .set_marker          (set_marker),
      .set_marker_bad      (set_marker_bad),
      .set_rec             (set_rec),
      .scr_busy            (scr_busy),
      .set_busy            (set_busy),
      .lan_rec_ready       (lan_rec_ready),
      .ctl_rec_valid       (ctl_rec_valid),
      .ctl_rec             (ctl_rec),
      .lan_idle            (lan_idle),
      .arb_idle            (arb_idle),
      .rat_idle            (rat_idle),
      .rmw_idle            (rmw_idle),
      .rmw_inc_pulse       (rmw_inc_pulse),
      .hm_acc_write_nonzero(hm_acc_write_nonzero),
      .swp_done            (swp_done),
      .swp_frame_err       (swp_frame_err),
      .swp_flush_done      (swp_flush_done),
      .ctl_state           (ctl_state),
      .ctl_cmd_pending     (ctl_cmd_pending),
      .ctl_take            (ctl_take),
      .ctl_barrier_open    (ctl_barrier_open),
      .ctl_sweep_start     (ctl_sweep_start),
      .ctl_sweep_mode      (ctl_sweep_mode),
      .ctl_flush_go        (ctl_flush_go),
      .ctl_clear_ack       (ctl_clear_ack),
      .ctl_run_clear       (ctl_run_clear),
      .ctl_subset_next     (ctl_subset_next),
      .ctl_subset_err      (ctl_subset_err),
      .ctl_acc_dirty       (ctl_acc_dirty),
      .ctl_sticky_set      (ctl_sticky_set),
      .ctl_cnt_add         (ctl_cnt_add)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  // ---------------------------------------------------------------------------
  // Idle history
  // ---------------------------------------------------------------------------
  wire              all_idle = (&lan_idle) && arb_idle && rat_idle && rmw_idle;
  logic [RUN_W-1:0] idle_run;
  logic [RUN_W-1:0] idle_run_q;
  logic [      2:0] state_q;
  logic             sweep_start_q;

  always_comb begin
    idle_run = '0;
    if (all_idle) idle_run = (idle_run_q == '1) ? idle_run_q : idle_run_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q    <= '0;
      state_q       <= AO_ST_IDLE;
      sweep_start_q <= 1'b0;
    end else begin
      idle_run_q    <= idle_run;
      state_q       <= ctl_state;
      sweep_start_q <= ctl_sweep_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep start
  // ---------------------------------------------------------------------------
  // The start pulse follows the cycle that decided it. From DRAIN every idle
  // flag must have been high for SETTLE_CYCLES cycles up to that decision,
  // and from IDLE only a CLEAR may start.
  always_comb begin
    if (checking && ctl_sweep_start) begin
      assert (state_q == AO_ST_DRAIN || state_q == AO_ST_IDLE);
      if (state_q == AO_ST_DRAIN) assert (idle_run_q >= RUN_W'(SETTLE_CYCLES));
      if (state_q == AO_ST_IDLE) assert (ctl_sweep_mode == AO_SWEEP_CLEAR);
      assert (!sweep_start_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep runs alone
  // ---------------------------------------------------------------------------
  // The pulse starts SWEEP or CLEAR, and only the done pulse of the sweep
  // ends them.
  logic swp_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) swp_done_q <= 1'b0;
    else swp_done_q <= swp_done;
  end

  always_comb begin
    if (checking) begin
      if (ctl_sweep_start) assert (ctl_state == AO_ST_SWEEP || ctl_state == AO_ST_CLEAR);
      if ((state_q == AO_ST_SWEEP || state_q == AO_ST_CLEAR) && ctl_state != state_q) begin
        assert (swp_done_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch and stream take only in RUN
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking && ctl_rec_valid != '0) begin
      assert (ctl_state == AO_ST_RUN);
      assert ((ctl_rec_valid & (ctl_rec_valid - 1'b1)) == '0);
    end
    if (checking && ctl_take) assert (ctl_state == AO_ST_RUN);
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (ctl_sweep_start && state_q == AO_ST_DRAIN && ctl_sweep_mode == AO_SWEEP_UPDATE);
      cover (ctl_sweep_start && state_q == AO_ST_IDLE);
    end
  end

endmodule
