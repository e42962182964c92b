// =============================================================================
// ao_cover.sv : test plan cover points at the top level
// =============================================================================
module ao_cover #(
    parameter integer LANES = 4,
    parameter integer BANKS = 16,
    parameter integer CNT_W = 21 * 8
) (
    input wire             clk,
    input wire             aresetn,
    input wire             rst_n,
    input wire [      2:0] ctl_state,
    input wire             ctl_sweep_start,
    input wire [      1:0] ctl_sweep_mode,
    input wire             swp_flush_done,
    input wire             early_last,
    input wire             missing_last,
    input wire [CNT_W-1:0] cnt_add,
    input wire [      6:0] sticky_set,
    input wire [BANKS-1:0] arb_img_valid,
    input wire [BANKS-1:0] arb_acc_valid,
    input wire [LANES-1:0] lan_idle,
    input wire [LANES-1:0] lan_rat_valid,
    input wire             set_valid,
    input wire             set_marker,
    input wire             ctl_ready,
    input wire             reg_run,
    input wire             reg_clear_pending,
    input wire             reg_flush_pending,
    input wire             hm_burst_open,
    input wire             irq,
    // ports
    input wire             event_valid,
    input wire             event_ready,
    input wire             axil_aw_valid,
    input wire             axil_aw_ready,
    input wire             axil_w_valid,
    input wire             axil_w_ready,
    input wire             axil_b_valid,
    input wire             axil_b_ready,
    input wire [      1:0] axil_b_resp,
    input wire             axil_ar_valid,
    input wire             axil_ar_ready,
    input wire             axil_r_valid,
    input wire             axil_r_ready,
    input wire [      1:0] axil_r_resp,
    input wire             axi_aw_valid,
    input wire             axi_aw_ready,
    input wire             axi_aw_window,
    input wire             axi_w_valid,
    input wire             axi_w_ready,
    input wire             axi_b_valid,
    input wire             axi_b_ready,
    input wire [      1:0] axi_b_resp,
    input wire             axi_ar_valid,
    input wire             axi_ar_ready,
    input wire             axi_ar_window,
    input wire             axi_r_valid,
    input wire             axi_r_ready,
    input wire [      1:0] axi_r_resp,
    input wire             invsens_valid,
    input wire             invsens_ready,
    input wire             image_valid,
    input wire             image_ready
);

  `include "ao_defs.vh"

  localparam [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Derived samples
  // ===========================================================================
  function automatic integer ones(input [BANKS-1:0] bits);
    integer k;
    begin
      ones = 0;
      for (k = 0; k < BANKS; k = k + 1) begin
        ones = ones + bits[k];
      end
    end
  endfunction

  wire    [AO_CNT_COUNT-1:0] counted;
  integer                    img_grants;
  integer                    acc_grants;
  integer                    busy_lanes;
  integer                    ratio_requests;

  genvar gi;
  generate
    for (gi = 0; gi < AO_CNT_COUNT; gi = gi + 1) begin : g_counted
      assign counted[gi] = |cnt_add[gi*AO_CNT_ADD_W+:AO_CNT_ADD_W];
    end
  endgenerate

  reg     [3:0] lane_busy;
  integer       lane;

  always @* begin
    img_grants     = ones(arb_img_valid);
    acc_grants     = ones(arb_acc_valid);
    lane_busy      = 4'd0;
    busy_lanes     = 0;
    ratio_requests = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_busy[lane] = !lan_idle[lane];
      busy_lanes      = busy_lanes + !lan_idle[lane];
      ratio_requests  = ratio_requests + lan_rat_valid[lane];
    end
  end

  wire marker_lanes_busy = set_valid && set_marker && ctl_ready && (lan_idle == {LANES{1'b0}});
  wire clear_with_run = (ctl_state == AO_ST_IDLE) && reg_clear_pending && reg_run;
  wire flush_with_run = (ctl_state == AO_ST_IDLE) && reg_flush_pending && reg_run;

  // state and burst seen at the last edge, for the reset group
  reg [2:0] state_seen;
  reg burst_seen;

  always @(posedge clk) begin
    state_seen <= ctl_state;
    burst_seen <= hm_burst_open;
  end

  // ===========================================================================
  // Control
  // ===========================================================================
  covergroup cg_control @(posedge clk);
    cp_state: coverpoint ctl_state iff (rst_n) {
      bins idle = {AO_ST_IDLE};
      bins run = {AO_ST_RUN};
      bins drain = {AO_ST_DRAIN};
      bins sweep = {AO_ST_SWEEP};
      bins clear = {AO_ST_CLEAR};
    }
    // Transition bins take literals, because Verilator 5.052 fails on a
    // parameter inside a transition.
    cp_transition: coverpoint ctl_state iff (rst_n) {
      bins idle_run = (3'd0 => 3'd1);
      bins idle_clear = (3'd0 => 3'd4);
      bins run_drain = (3'd1 => 3'd2);
      bins drain_sweep = (3'd2 => 3'd3);
      bins drain_clear = (3'd2 => 3'd4);
      bins drain_idle = (3'd2 => 3'd0);
      bins sweep_run = (3'd3 => 3'd1);
      bins sweep_idle = (3'd3 => 3'd0);
      bins clear_idle = (3'd4 => 3'd0);
    }
    cp_sweep_mode: coverpoint ctl_sweep_mode iff (rst_n && ctl_sweep_start) {
      bins update = {AO_SWEEP_UPDATE}; bins pass = {AO_SWEEP_PASS}; bins clear = {AO_SWEEP_CLEAR};
    }
    cp_early_last: coverpoint early_last iff (rst_n) {bins seen = {1'b1};}
    cp_missing_last: coverpoint missing_last iff (rst_n) {bins seen = {1'b1};}
    cp_flush_done: coverpoint swp_flush_done iff (rst_n) {bins seen = {1'b1};}
    cp_marker_lanes_busy: coverpoint marker_lanes_busy iff (rst_n) {bins seen = {1'b1};}
    cp_clear_with_run: coverpoint clear_with_run iff (rst_n) {bins seen = {1'b1};}
    cp_flush_with_run: coverpoint flush_with_run iff (rst_n) {bins seen = {1'b1};}
    cp_irq: coverpoint irq iff (rst_n) {bins seen = {1'b1};}
  endgroup

  covergroup cg_reset @(negedge aresetn);
    cp_state: coverpoint state_seen {
      bins idle = {AO_ST_IDLE};
      bins run = {AO_ST_RUN};
      bins drain = {AO_ST_DRAIN};
      bins sweep = {AO_ST_SWEEP};
      bins clear = {AO_ST_CLEAR};
    }
    cp_burst_open: coverpoint burst_seen {bins seen = {1'b1};}
  endgroup

  // ===========================================================================
  // Counters and sticky bits
  // ===========================================================================
  covergroup cg_counters @(posedge clk);
    cp_words: coverpoint counted[AO_CNT_WORDS] iff (rst_n) {bins seen = {1'b1};}
    cp_accepted: coverpoint counted[AO_CNT_ACCEPTED] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_crc: coverpoint counted[AO_CNT_REJ_CRC] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_stale: coverpoint counted[AO_CNT_REJ_STALE] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_format: coverpoint counted[AO_CNT_REJ_FORMAT] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_crystal: coverpoint counted[AO_CNT_REJ_CRYSTAL] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_tof: coverpoint counted[AO_CNT_REJ_TOF] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_near: coverpoint counted[AO_CNT_REJ_NEAR] iff (rst_n) {bins seen = {1'b1};}
    cp_reject_gate: coverpoint counted[AO_CNT_REJ_GATE] iff (rst_n) {bins seen = {1'b1};}
    cp_words_lost: coverpoint counted[AO_CNT_LOST] iff (rst_n) {bins seen = {1'b1};}
    cp_subset_marker: coverpoint counted[AO_CNT_SUBSET_MARK] iff (rst_n) {bins seen = {1'b1};}
    cp_time_mark: coverpoint counted[AO_CNT_TIME_MARK] iff (rst_n) {bins seen = {1'b1};}
    cp_empty_range: coverpoint counted[AO_CNT_EMPTY_RANGE] iff (rst_n) {bins seen = {1'b1};}
    cp_ratio_clamp: coverpoint counted[AO_CNT_CLAMP] iff (rst_n) {bins seen = {1'b1};}
    cp_acc_saturated: coverpoint counted[AO_CNT_ACC_SAT] iff (rst_n) {bins seen = {1'b1};}
    cp_update_saturated: coverpoint counted[AO_CNT_UPDATE_SAT] iff (rst_n) {bins seen = {1'b1};}
    cp_frame_error: coverpoint counted[AO_CNT_FRAME_ERR] iff (rst_n) {bins seen = {1'b1};}
    cp_empty_subset: coverpoint counted[AO_CNT_EMPTY_SUBSET] iff (rst_n) {bins seen = {1'b1};}
    cp_sweep: coverpoint counted[AO_CNT_SWEEPS] iff (rst_n) {bins seen = {1'b1};}
    cp_subset_error: coverpoint counted[AO_CNT_SUBSET_ERR] iff (rst_n) {bins seen = {1'b1};}
    cp_resync: coverpoint counted[AO_CNT_RESYNC] iff (rst_n) {bins seen = {1'b1};}
  endgroup

  covergroup cg_sticky @(posedge clk);
    cp_sweep_done: coverpoint sticky_set[AO_STICKY_SWEEP_DONE] iff (rst_n) {bins seen = {1'b1};}
    cp_acc_sat: coverpoint sticky_set[AO_STICKY_ACC_SAT] iff (rst_n) {bins seen = {1'b1};}
    cp_update_sat: coverpoint sticky_set[AO_STICKY_UPDATE_SAT] iff (rst_n) {bins seen = {1'b1};}
    cp_frame_err: coverpoint sticky_set[AO_STICKY_FRAME_ERR] iff (rst_n) {bins seen = {1'b1};}
    cp_subset_err: coverpoint sticky_set[AO_STICKY_SUBSET_ERR] iff (rst_n) {bins seen = {1'b1};}
    cp_clear_done: coverpoint sticky_set[AO_STICKY_CLEAR_DONE] iff (rst_n) {bins seen = {1'b1};}
    cp_empty_subset: coverpoint sticky_set[AO_STICKY_EMPTY_SUBSET] iff (rst_n) {bins seen = {1'b1};}
  endgroup

  // ===========================================================================
  // Lanes and arbitration
  // ===========================================================================
  covergroup cg_lanes @(posedge clk);
    cp_lane0_busy: coverpoint lane_busy[0] iff (rst_n) {bins seen = {1'b1};}
    cp_lane1_busy: coverpoint lane_busy[1] iff (rst_n) {bins seen = {1'b1};}
    cp_lane2_busy: coverpoint lane_busy[2] iff (rst_n) {bins seen = {1'b1};}
    cp_lane3_busy: coverpoint lane_busy[3] iff (rst_n) {bins seen = {1'b1};}
    cp_busy_lanes: coverpoint busy_lanes iff (rst_n) {bins lanes[] = {[1 : 4]};}
    cp_ratio_requests: coverpoint ratio_requests iff (rst_n) {bins lanes[] = {[1 : 4]};}
    cp_image_grants: coverpoint img_grants iff (rst_n) {bins grants[] = {[1 : 16]};}
    cp_acc_grants: coverpoint acc_grants iff (rst_n) {bins grants[] = {[1 : 16]};}
  endgroup

  // ===========================================================================
  // Ports
  // ===========================================================================
  covergroup cg_ports @(posedge clk);
    cp_event_stall: coverpoint (event_valid && !event_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_aw_stall: coverpoint (axil_aw_valid && !axil_aw_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_w_stall: coverpoint (axil_w_valid && !axil_w_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_b_stall: coverpoint (axil_b_valid && !axil_b_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_ar_stall: coverpoint (axil_ar_valid && !axil_ar_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_r_stall: coverpoint (axil_r_valid && !axil_r_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axi_aw_stall: coverpoint (axi_aw_valid && !axi_aw_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axi_w_stall: coverpoint (axi_w_valid && !axi_w_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axi_b_stall: coverpoint (axi_b_valid && !axi_b_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axi_ar_stall: coverpoint (axi_ar_valid && !axi_ar_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axi_r_stall: coverpoint (axi_r_valid && !axi_r_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_invsens_stall: coverpoint (invsens_valid && !invsens_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_image_stall: coverpoint (image_valid && !image_ready) iff (rst_n) {bins seen = {1'b1};}
    cp_axil_b_error: coverpoint (axil_b_valid && axil_b_resp == RESP_SLVERR) iff (rst_n) {
      bins seen = {1'b1};
    }
    cp_axil_r_error: coverpoint (axil_r_valid && axil_r_resp == RESP_SLVERR) iff (rst_n) {
      bins seen = {1'b1};
    }
    cp_axi_b_error: coverpoint (axi_b_valid && axi_b_resp == RESP_SLVERR) iff (rst_n) {
      bins seen = {1'b1};
    }
    cp_axi_r_error: coverpoint (axi_r_valid && axi_r_resp == RESP_SLVERR) iff (rst_n) {
      bins seen = {1'b1};
    }
    cp_axi_write_window: coverpoint axi_aw_window iff (rst_n && axi_aw_valid && axi_aw_ready) {
      bins image = {1'b0}; bins accumulator = {1'b1};
    }
    cp_axi_read_window: coverpoint axi_ar_window iff (rst_n && axi_ar_valid && axi_ar_ready) {
      bins image = {1'b0}; bins accumulator = {1'b1};
    }
  endgroup

  cg_control  control_cover = new;
  cg_reset    reset_cover = new;
  cg_counters counters_cover = new;
  cg_sticky   sticky_cover = new;
  cg_lanes    lanes_cover = new;
  cg_ports    ports_cover = new;

endmodule

// =============================================================================
// Binds
// =============================================================================
`ifdef AO_SENS
bind ao_sens ao_cover #(
    .LANES(LANES),
    .BANKS(BANKS),
    .CNT_W(CNT_W)
) u_cover (
    .clk              (aclk),
    .aresetn          (aresetn),
    .rst_n            (rst_n),
    .ctl_state        (ctl_state),
    .ctl_sweep_start  (ctl_sweep_start),
    .ctl_sweep_mode   (ctl_sweep_mode),
    .swp_flush_done   (swp_flush_done),
    .early_last       (1'b0),
    .missing_last     (1'b0),
    .cnt_add          (cnt_add),
    .sticky_set       (sticky_set),
    .arb_img_valid    ({BANKS{1'b0}}),
    .arb_acc_valid    (arb_acc_valid),
    .lan_idle         (lan_idle),
    .lan_rat_valid    ({LANES{1'b0}}),
    .set_valid        (set_valid),
    .set_marker       (set_marker),
    .ctl_ready        (ctl_ready),
    .reg_run          (reg_run),
    .reg_clear_pending(reg_clear_pending),
    .reg_flush_pending(reg_flush_pending),
    .hm_burst_open    (hm_burst_open),
    .irq              (irq),
    .event_valid      (s_axis_event_tvalid),
    .event_ready      (s_axis_event_tready),
    .axil_aw_valid    (s_axil_awvalid),
    .axil_aw_ready    (s_axil_awready),
    .axil_w_valid     (s_axil_wvalid),
    .axil_w_ready     (s_axil_wready),
    .axil_b_valid     (s_axil_bvalid),
    .axil_b_ready     (s_axil_bready),
    .axil_b_resp      (s_axil_bresp),
    .axil_ar_valid    (s_axil_arvalid),
    .axil_ar_ready    (s_axil_arready),
    .axil_r_valid     (s_axil_rvalid),
    .axil_r_ready     (s_axil_rready),
    .axil_r_resp      (s_axil_rresp),
    .axi_aw_valid     (s_axi_awvalid),
    .axi_aw_ready     (s_axi_awready),
    .axi_aw_window    (s_axi_awaddr[23]),
    .axi_w_valid      (s_axi_wvalid),
    .axi_w_ready      (s_axi_wready),
    .axi_b_valid      (s_axi_bvalid),
    .axi_b_ready      (s_axi_bready),
    .axi_b_resp       (s_axi_bresp),
    .axi_ar_valid     (s_axi_arvalid),
    .axi_ar_ready     (s_axi_arready),
    .axi_ar_window    (s_axi_araddr[23]),
    .axi_r_valid      (s_axi_rvalid),
    .axi_r_ready      (s_axi_rready),
    .axi_r_resp       (s_axi_rresp),
    .invsens_valid    (1'b0),
    .invsens_ready    (1'b0),
    .image_valid      (m_axis_image_tvalid),
    .image_ready      (m_axis_image_tready)
);
`else
bind ao_recon ao_cover #(
    .LANES(LANES),
    .BANKS(BANKS),
    .CNT_W(CNT_W)
) u_cover (
    .clk              (aclk),
    .aresetn          (aresetn),
    .rst_n            (rst_n),
    .ctl_state        (ctl_state),
    .ctl_sweep_start  (ctl_sweep_start),
    .ctl_sweep_mode   (ctl_sweep_mode),
    .swp_flush_done   (swp_flush_done),
    .early_last       (u_sweep.early_last),
    .missing_last     (u_sweep.missing_last),
    .cnt_add          (cnt_add),
    .sticky_set       (sticky_set),
    .arb_img_valid    (arb_img_valid),
    .arb_acc_valid    (arb_acc_valid),
    .lan_idle         (lan_idle),
    .lan_rat_valid    (lan_rat_valid),
    .set_valid        (set_valid),
    .set_marker       (set_marker),
    .ctl_ready        (ctl_ready),
    .reg_run          (reg_run),
    .reg_clear_pending(reg_clear_pending),
    .reg_flush_pending(reg_flush_pending),
    .hm_burst_open    (hm_burst_open),
    .irq              (irq),
    .event_valid      (s_axis_event_tvalid),
    .event_ready      (s_axis_event_tready),
    .axil_aw_valid    (s_axil_awvalid),
    .axil_aw_ready    (s_axil_awready),
    .axil_w_valid     (s_axil_wvalid),
    .axil_w_ready     (s_axil_wready),
    .axil_b_valid     (s_axil_bvalid),
    .axil_b_ready     (s_axil_bready),
    .axil_b_resp      (s_axil_bresp),
    .axil_ar_valid    (s_axil_arvalid),
    .axil_ar_ready    (s_axil_arready),
    .axil_r_valid     (s_axil_rvalid),
    .axil_r_ready     (s_axil_rready),
    .axil_r_resp      (s_axil_rresp),
    .axi_aw_valid     (s_axi_awvalid),
    .axi_aw_ready     (s_axi_awready),
    .axi_aw_window    (s_axi_awaddr[23]),
    .axi_w_valid      (s_axi_wvalid),
    .axi_w_ready      (s_axi_wready),
    .axi_b_valid      (s_axi_bvalid),
    .axi_b_ready      (s_axi_bready),
    .axi_b_resp       (s_axi_bresp),
    .axi_ar_valid     (s_axi_arvalid),
    .axi_ar_ready     (s_axi_arready),
    .axi_ar_window    (s_axi_araddr[23]),
    .axi_r_valid      (s_axi_rvalid),
    .axi_r_ready      (s_axi_rready),
    .axi_r_resp       (s_axi_rresp),
    .invsens_valid    (s_axis_invsens_tvalid),
    .invsens_ready    (s_axis_invsens_tready),
    .image_valid      (m_axis_image_tvalid),
    .image_ready      (m_axis_image_tready)
);
`endif
