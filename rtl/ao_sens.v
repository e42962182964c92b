// =============================================================================
// ao_sens.v : sens build top level
// =============================================================================
module ao_sens #(
    parameter integer NX          = 128,
    parameter integer NY          = 128,
    parameter integer NZ          = 96,
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 2,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer MATCH_ITER  = 2
) (
    aclk,
    aresetn,
    s_axis_event_tdata,
    s_axis_event_tvalid,
    s_axis_event_tready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    m_axis_image_tdata,
    m_axis_image_tvalid,
    m_axis_image_tready,
    m_axis_image_tlast,
    irq
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  `include "ao_kernel_ports.vh"

  // Shared include, of which this module uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Derived sizes
  // ===========================================================================
  localparam integer NVOX = NX * NY * NZ;
  localparam integer BANK_DEPTH = NVOX / BANKS;
  localparam integer BANK_AW = $clog2(BANK_DEPTH);
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer PUSHES = LANES * AO_PORTS;
  localparam integer IMG_PAYLOAD_W = BANK_AW + AO_WEIGHT_W + AO_TAG_W;
  localparam integer ACC_PAYLOAD_W = BANK_AW + AO_ACC_W;
  localparam integer RET_W = AO_WEIGHT_W + AO_TAG_W + AO_VOXEL_W;
  localparam integer RAT_REQ_W = AO_TAG_W + AO_FSUM_W + AO_MULT_W + AO_ADD_W + AO_LEN_W;
  localparam integer RAT_RET_W = AO_TAG_W + AO_MANT_W + AO_SHIFT_W;
  localparam integer CNT_W = AO_CNT_COUNT * AO_CNT_ADD_W;

  // empty-subset fields of the counter and sticky buses
  localparam [CNT_W-1:0] EMPTY_SUBSET_COUNT = {{(CNT_W - AO_CNT_ADD_W) {1'b0}}, {AO_CNT_ADD_W{1'b1}}}
      << (AO_CNT_EMPTY_SUBSET * AO_CNT_ADD_W);
  localparam [AO_STICKY_W-1:0] EMPTY_SUBSET_STICKY = {{(AO_STICKY_W - 1) {1'b0}}, 1'b1}
      << AO_STICKY_EMPTY_SUBSET;

  // ===========================================================================
  // Reset
  // ===========================================================================
  wire rst_n;

  ao_reset_sync u_reset_sync (
      .clk   (aclk),
      .arst_n(aresetn),
      .rst_n (rst_n)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================
  // registers
  wire    [                     7:0] reg_ring_count;
  wire    [                    10:0] reg_crystals;
  wire    [                     9:0] reg_near_min;
  wire    [                     8:0] reg_tof_limit;
  wire    [                    15:0] reg_gate_mask;
  wire    [                     7:0] reg_resync_len;
  wire    [                    15:0] reg_subset_next;
  wire                               reg_tof_en;
  wire    [         AO_TOFREG_W-1:0] reg_tof_bin;
  wire    [         AO_TOFREG_W-1:0] reg_tof_window;
  wire    [         AO_TOFREG_W-1:0] reg_tof_scale;
  wire    [                     5:0] reg_acc_frac;
  wire    [                     5:0] reg_update_shift;
  wire    [                    31:0] reg_sens_scale;
  wire                               reg_run;
  wire                               reg_clear_pending;
  wire                               reg_flush_pending;
  wire                               reg_resync;
  wire                               reg_tbl_wr;
  wire    [                     1:0] reg_tbl_sel;
  wire    [                     9:0] reg_tbl_addr;
  wire    [                    31:0] reg_tbl_data;

  // screen
  wire                               scr_valid;
  wire                               scr_marker;
  wire                               scr_marker_bad;
  wire    [           AO_RING_W-1:0] scr_ring_a;
  wire    [          AO_INDEX_W-1:0] scr_index_a;
  wire    [           AO_RING_W-1:0] scr_ring_b;
  wire    [          AO_INDEX_W-1:0] scr_index_b;
  wire    [                     9:0] scr_tof;
  wire    [           AO_MULT_W-1:0] scr_mult;
  wire    [            AO_ADD_W-1:0] scr_add;
  wire                               scr_time_valid;
  wire    [                    47:0] scr_time;
  wire    [               CNT_W-1:0] scr_cnt_add;
  wire                               scr_seeded;
  wire                               scr_busy;

  // setup
  wire                               set_ready;
  wire                               set_valid;
  wire                               set_marker;
  wire                               set_marker_bad;
  wire    [            AO_REC_W-1:0] set_rec;
  wire                               set_empty_pulse;
  wire                               set_busy;

  // control
  wire    [                     2:0] ctl_state;
  wire                               ctl_take;
  wire                               ctl_barrier_open;
  wire                               ctl_ready;
  wire    [               LANES-1:0] ctl_rec_valid;
  wire    [            AO_REC_W-1:0] ctl_rec;
  wire                               ctl_sweep_start;
  wire    [                     1:0] ctl_sweep_mode;
  wire                               ctl_flush_go;
  wire                               ctl_clear_ack;
  wire                               ctl_run_clear;
  wire                               ctl_subset_next;
  wire                               ctl_cmd_pending;
  wire                               ctl_acc_dirty;
  wire    [         AO_STICKY_W-1:0] ctl_sticky_set;
  wire    [               CNT_W-1:0] ctl_cnt_add;

  // lanes
  wire    [               LANES-1:0] lan_rec_ready;
  wire    [               LANES-1:0] lan_idle;
  wire    [              PUSHES-1:0] lan_acc_valid;
  wire    [       PUSHES*BANK_W-1:0] lan_acc_bank;
  wire    [PUSHES*ACC_PAYLOAD_W-1:0] lan_acc_entry;

  // accumulator arbiter
  wire    [         LANES*BANKS-1:0] arb_acc_full;
  wire    [               BANKS-1:0] arb_acc_valid;
  wire    [ BANKS*ACC_PAYLOAD_W-1:0] arb_acc_payload;
  wire                               arb_acc_idle;

  // accumulator banks
  wire    [               BANKS-1:0] rmw_sat_pulse;
  wire    [               BANKS-1:0] rmw_inc_pulse;
  wire    [               BANKS-1:0] rmw_idle;
  wire    [      BANKS*AO_ACC_W-1:0] acc_rd_data;

  // sweep
  wire    [               BANKS-1:0] swp_acc_rd_en;
  wire    [       BANKS*BANK_AW-1:0] swp_acc_rd_addr;
  wire    [               BANKS-1:0] swp_acc_wr_en;
  wire    [       BANKS*BANK_AW-1:0] swp_acc_wr_addr;
  wire    [      BANKS*AO_ACC_W-1:0] swp_acc_wr_data;
  wire    [      BANKS*AO_ACC_W-1:0] swp_acc_wr_mask;
  wire                               swp_done;
  wire                               swp_frame_err;
  wire    [                     4:0] swp_update_sat_add;
  wire                               swp_flush_done;
  wire                               swp_flushing;

  // host memory port
  wire    [               BANKS-1:0] hm_acc_rd_en;
  wire    [       BANKS*BANK_AW-1:0] hm_acc_rd_addr;
  wire    [               BANKS-1:0] hm_acc_wr_en;
  wire    [       BANKS*BANK_AW-1:0] hm_acc_wr_addr;
  wire    [      BANKS*AO_ACC_W-1:0] hm_acc_wr_data;
  wire    [      BANKS*AO_ACC_W-1:0] hm_acc_wr_mask;
  wire                               hm_burst_open;
  wire                               hm_acc_write_nonzero;

  // Outputs this build does not use. The lanes, sweep and host port keep
  // their image-side ports, which the sens build leaves open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                     4:0] unused_img_frac;
  wire    [                    23:0] unused_floor;
  wire    [                    15:0] unused_subset_count;
  wire                               unused_cnt_clear;
  wire                               unused_subset_err;
  wire    [              PUSHES-1:0] unused_lan_img_valid;
  wire    [       PUSHES*BANK_W-1:0] unused_lan_img_bank;
  wire    [PUSHES*IMG_PAYLOAD_W-1:0] unused_lan_img_entry;
  wire    [               LANES-1:0] unused_lan_rat_valid;
  wire    [     LANES*RAT_REQ_W-1:0] unused_lan_rat_entry;
  wire    [        BANKS*LANE_W-1:0] arb_acc_lane;
  wire                               unused_invsens_tready;
  wire    [               BANKS-1:0] unused_swp_img_rd_en;
  wire    [       BANKS*BANK_AW-1:0] unused_swp_img_rd_addr;
  wire    [               BANKS-1:0] unused_swp_img_wr_en;
  wire    [       BANKS*BANK_AW-1:0] unused_swp_img_wr_addr;
  wire    [    BANKS*AO_VOXEL_W-1:0] unused_swp_img_wr_data;
  wire    [    BANKS*AO_VOXEL_W-1:0] unused_swp_img_wr_mask;
  wire                               swp_busy;
  wire    [               BANKS-1:0] unused_hm_img_rd_en;
  wire    [       BANKS*BANK_AW-1:0] unused_hm_img_rd_addr;
  wire    [               BANKS-1:0] unused_hm_img_wr_en;
  wire    [       BANKS*BANK_AW-1:0] unused_hm_img_wr_addr;
  wire    [    BANKS*AO_VOXEL_W-1:0] unused_hm_img_wr_data;
  wire    [    BANKS*AO_VOXEL_W-1:0] unused_hm_img_wr_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Counters and sticky bits
  // ===========================================================================
  reg     [                     4:0] acc_sat_count;
  integer                            sat_bank;

  always @(*) begin
    acc_sat_count = 5'd0;
    for (sat_bank = 0; sat_bank < BANKS; sat_bank = sat_bank + 1) begin
      acc_sat_count = acc_sat_count + {4'd0, rmw_sat_pulse[sat_bank]};
    end
  end

  wire [CNT_W-1:0] unit_cnt_add;
  wire [CNT_W-1:0] cnt_add;
  wire [AO_STICKY_W-1:0] sticky_set;

  assign unit_cnt_add[AO_CNT_EMPTY_RANGE*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {7'd0, set_empty_pulse};
  assign unit_cnt_add[AO_CNT_ACC_SAT*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {3'd0, acc_sat_count};
  assign unit_cnt_add[AO_CNT_UPDATE_SAT*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {3'd0, swp_update_sat_add};

  genvar gi;
  generate
    for (gi = 0; gi < AO_CNT_COUNT; gi = gi + 1) begin : g_cnt_zero
      if (gi != AO_CNT_EMPTY_RANGE && gi != AO_CNT_ACC_SAT && gi != AO_CNT_UPDATE_SAT)
      begin : g_zero
        assign unit_cnt_add[gi*AO_CNT_ADD_W+:AO_CNT_ADD_W] = {AO_CNT_ADD_W{1'b0}};
      end
    end
  endgenerate

  // The control's empty-subset count and sticky bit are masked off, because
  // the sens sweep has no pass-through and never leaves the image as it was.
  assign cnt_add = scr_cnt_add | (ctl_cnt_add & ~EMPTY_SUBSET_COUNT) | unit_cnt_add;

  assign sticky_set = (ctl_sticky_set & ~EMPTY_SUBSET_STICKY)
      | ({{(AO_STICKY_W - 1) {1'b0}}, |rmw_sat_pulse} << AO_STICKY_ACC_SAT)
      | ({{(AO_STICKY_W - 1) {1'b0}}, |swp_update_sat_add} << AO_STICKY_UPDATE_SAT);

  // ===========================================================================
  // Registers
  // ===========================================================================
  ao_regs #(
      .NX         (NX),
      .NY         (NY),
      .NZ         (NZ),
      .LANES      (LANES),
      .BANKS      (BANKS),
      .RAM_LATENCY(RAM_LATENCY),
      .SENS       (1)
  ) u_regs (
      .clk              (aclk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .ctl_state        (ctl_state),
      .ctl_clear_ack    (ctl_clear_ack),
      .ctl_run_clear    (ctl_run_clear),
      .ctl_subset_next  (ctl_subset_next),
      .ctl_acc_dirty    (ctl_acc_dirty),
      .swp_flush_done   (swp_flush_done),
      .swp_flushing     (swp_flushing),
      .hm_burst_open    (hm_burst_open),
      .scr_seeded       (scr_seeded),
      .scr_time_valid   (scr_time_valid),
      .scr_time         (scr_time),
      .sticky_set       (sticky_set),
      .cnt_add          (cnt_add),
      .reg_ring_count   (reg_ring_count),
      .reg_crystals     (reg_crystals),
      .reg_near_min     (reg_near_min),
      .reg_tof_limit    (reg_tof_limit),
      .reg_gate_mask    (reg_gate_mask),
      .reg_resync_len   (reg_resync_len),
      .reg_subset_next  (reg_subset_next),
      .reg_subset_count (unused_subset_count),
      .reg_tof_en       (reg_tof_en),
      .reg_tof_bin      (reg_tof_bin),
      .reg_tof_window   (reg_tof_window),
      .reg_tof_scale    (reg_tof_scale),
      .reg_img_frac     (unused_img_frac),
      .reg_acc_frac     (reg_acc_frac),
      .reg_update_shift (reg_update_shift),
      .reg_floor        (unused_floor),
      .reg_sens_scale   (reg_sens_scale),
      .reg_run          (reg_run),
      .reg_clear_pending(reg_clear_pending),
      .reg_flush_pending(reg_flush_pending),
      .reg_cnt_clear    (unused_cnt_clear),
      .reg_resync       (reg_resync),
      .reg_tbl_wr       (reg_tbl_wr),
      .reg_tbl_sel      (reg_tbl_sel),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_data     (reg_tbl_data),
      .irq              (irq)
  );

  // ===========================================================================
  // Event screen
  // ===========================================================================
  ao_screen #(
      .SENS(1)
  ) u_screen (
      .clk                (aclk),
      .rst_n              (rst_n),
      .s_axis_event_tdata (s_axis_event_tdata),
      .s_axis_event_tvalid(s_axis_event_tvalid),
      .s_axis_event_tready(s_axis_event_tready),
      .ctl_take           (ctl_take),
      .ctl_barrier_open   (ctl_barrier_open),
      .reg_ring_count     (reg_ring_count),
      .reg_crystals       (reg_crystals),
      .reg_near_min       (reg_near_min),
      .reg_tof_limit      (reg_tof_limit),
      .reg_gate_mask      (reg_gate_mask),
      .reg_resync_len     (reg_resync_len),
      .reg_subset_next    (reg_subset_next),
      .reg_resync         (reg_resync),
      .scr_valid          (scr_valid),
      .set_ready          (set_ready),
      .scr_marker         (scr_marker),
      .scr_marker_bad     (scr_marker_bad),
      .scr_ring_a         (scr_ring_a),
      .scr_index_a        (scr_index_a),
      .scr_ring_b         (scr_ring_b),
      .scr_index_b        (scr_index_b),
      .scr_tof            (scr_tof),
      .scr_mult           (scr_mult),
      .scr_add            (scr_add),
      .scr_time_valid     (scr_time_valid),
      .scr_time           (scr_time),
      .scr_cnt_add        (scr_cnt_add),
      .scr_seeded         (scr_seeded),
      .scr_busy           (scr_busy)
  );

  // ===========================================================================
  // LOR setup
  // ===========================================================================
  ao_setup #(
      .NX         (NX),
      .NY         (NY),
      .NZ         (NZ),
      .RAM_LATENCY(RAM_LATENCY),
      .SENS       (1)
  ) u_setup (
      .clk            (aclk),
      .rst_n          (rst_n),
      .scr_valid      (scr_valid),
      .set_ready      (set_ready),
      .scr_marker     (scr_marker),
      .scr_marker_bad (scr_marker_bad),
      .scr_ring_a     (scr_ring_a),
      .scr_index_a    (scr_index_a),
      .scr_ring_b     (scr_ring_b),
      .scr_index_b    (scr_index_b),
      .scr_tof        (scr_tof),
      .scr_mult       (scr_mult),
      .scr_add        (scr_add),
      .reg_tbl_wr     (reg_tbl_wr),
      .reg_tbl_sel    (reg_tbl_sel),
      .reg_tbl_addr   (reg_tbl_addr),
      .reg_tbl_data   (reg_tbl_data),
      .reg_tof_en     (reg_tof_en),
      .reg_tof_bin    (reg_tof_bin),
      .reg_tof_window (reg_tof_window),
      .reg_tof_scale  (reg_tof_scale),
      .set_valid      (set_valid),
      .ctl_ready      (ctl_ready),
      .set_marker     (set_marker),
      .set_marker_bad (set_marker_bad),
      .set_rec        (set_rec),
      .set_empty_pulse(set_empty_pulse),
      .set_busy       (set_busy)
  );

  // ===========================================================================
  // Control
  // ===========================================================================
  ao_control #(
      .LANES(LANES)
  ) u_control (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .reg_run             (reg_run),
      .reg_clear_pending   (reg_clear_pending),
      .reg_flush_pending   (reg_flush_pending),
      .hm_burst_open       (hm_burst_open),
      .hm_acc_write_nonzero(hm_acc_write_nonzero),
      .scr_busy            (scr_busy),
      .set_busy            (set_busy),
      .set_valid           (set_valid),
      .set_marker          (set_marker),
      .set_marker_bad      (set_marker_bad),
      .set_rec             (set_rec),
      .ctl_ready           (ctl_ready),
      .lan_rec_ready       (lan_rec_ready),
      .lan_idle            (lan_idle),
      .arb_idle            (arb_acc_idle),
      .rat_idle            (1'b1),
      .rmw_idle            (&rmw_idle),
      .rmw_inc_pulse       (|rmw_inc_pulse),
      .swp_done            (swp_done),
      .swp_frame_err       (swp_frame_err),
      .swp_flush_done      (swp_flush_done),
      .ctl_state           (ctl_state),
      .ctl_take            (ctl_take),
      .ctl_barrier_open    (ctl_barrier_open),
      .ctl_rec_valid       (ctl_rec_valid),
      .ctl_rec             (ctl_rec),
      .ctl_sweep_start     (ctl_sweep_start),
      .ctl_sweep_mode      (ctl_sweep_mode),
      .ctl_flush_go        (ctl_flush_go),
      .ctl_clear_ack       (ctl_clear_ack),
      .ctl_run_clear       (ctl_run_clear),
      .ctl_subset_next     (ctl_subset_next),
      .ctl_subset_err      (unused_subset_err),
      .ctl_cmd_pending     (ctl_cmd_pending),
      .ctl_acc_dirty       (ctl_acc_dirty),
      .ctl_sticky_set      (ctl_sticky_set),
      .ctl_cnt_add         (ctl_cnt_add)
  );

  // ===========================================================================
  // Ray lanes
  // ===========================================================================
  // image and ratio inputs held inactive
  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_lane
      ao_lane #(
          .NX   (NX),
          .NY   (NY),
          .NZ   (NZ),
          .BANKS(BANKS),
          .SENS (1)
      ) u_lane (
          .clk          (aclk),
          .rst_n        (rst_n),
          .ctl_rec_valid(ctl_rec_valid[gi]),
          .ctl_rec      (ctl_rec),
          .lan_rec_ready(lan_rec_ready[gi]),
          .lan_idle     (lan_idle[gi]),
          .reg_tbl_wr   (reg_tbl_wr),
          .reg_tbl_sel  (reg_tbl_sel),
          .reg_tbl_addr (reg_tbl_addr),
          .reg_tbl_data (reg_tbl_data),
          .reg_tof_en   (reg_tof_en),
          .reg_acc_frac (reg_acc_frac),
          .lan_img_valid(unused_lan_img_valid[gi*AO_PORTS+:AO_PORTS]),
          .lan_img_bank (unused_lan_img_bank[gi*AO_PORTS*BANK_W+:AO_PORTS*BANK_W]),
          .lan_img_entry(unused_lan_img_entry[gi*AO_PORTS*IMG_PAYLOAD_W+:AO_PORTS*IMG_PAYLOAD_W]),
          .arb_img_full ({BANKS{1'b1}}),
          .ret_valid    ({AO_PORTS{1'b0}}),
          .ret_entry    ({(AO_PORTS * RET_W) {1'b0}}),
          .lan_rat_valid(unused_lan_rat_valid[gi]),
          .rat_grant    (1'b0),
          .lan_rat_entry(unused_lan_rat_entry[gi*RAT_REQ_W+:RAT_REQ_W]),
          .rat_ret_valid(1'b0),
          .rat_ret_entry({RAT_RET_W{1'b0}}),
          .lan_acc_valid(lan_acc_valid[gi*AO_PORTS+:AO_PORTS]),
          .lan_acc_bank (lan_acc_bank[gi*AO_PORTS*BANK_W+:AO_PORTS*BANK_W]),
          .lan_acc_entry(lan_acc_entry[gi*AO_PORTS*ACC_PAYLOAD_W+:AO_PORTS*ACC_PAYLOAD_W]),
          .arb_acc_full (arb_acc_full[gi*BANKS+:BANKS])
      );
    end
  endgenerate

  // ===========================================================================
  // Accumulator arbiter
  // ===========================================================================
  ao_arbiter #(
      .LANES      (LANES),
      .BANKS      (BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MATCH_ITER (MATCH_ITER),
      .PAYLOAD_W  (ACC_PAYLOAD_W),
      .BANK_AW    (BANK_AW)
  ) u_acc_arbiter (
      .clk             (aclk),
      .rst_n           (rst_n),
      .push_valid      (lan_acc_valid),
      .push_bank       (lan_acc_bank),
      .push_payload    (lan_acc_entry),
      .arb_full        (arb_acc_full),
      .arb_bank_valid  (arb_acc_valid),
      .arb_bank_lane   (arb_acc_lane),
      .arb_bank_payload(arb_acc_payload),
      .arb_idle        (arb_acc_idle)
  );

  // ===========================================================================
  // Accumulator banks
  // ===========================================================================
  wire sel_lanes = (ctl_state == AO_ST_RUN) || (ctl_state == AO_ST_DRAIN);
  wire sel_sweep = (ctl_state == AO_ST_SWEEP) || (ctl_state == AO_ST_CLEAR);

  generate
    for (gi = 0; gi < BANKS; gi = gi + 1) begin : g_bank
      wire                acc_rd_en;
      wire [ BANK_AW-1:0] acc_rd_addr;
      wire                acc_wr_en;
      wire [ BANK_AW-1:0] acc_wr_addr;
      wire [AO_ACC_W-1:0] acc_wr_data;
      wire [AO_ACC_W-1:0] acc_wr_mask;

      // accumulator direct port owner
      assign acc_rd_en = sel_sweep ? swp_acc_rd_en[gi] : hm_acc_rd_en[gi];
      assign acc_rd_addr = sel_sweep ? swp_acc_rd_addr[gi*BANK_AW+:BANK_AW]
          : hm_acc_rd_addr[gi*BANK_AW+:BANK_AW];
      assign acc_wr_en = sel_sweep ? swp_acc_wr_en[gi] : hm_acc_wr_en[gi];
      assign acc_wr_addr = sel_sweep ? swp_acc_wr_addr[gi*BANK_AW+:BANK_AW]
          : hm_acc_wr_addr[gi*BANK_AW+:BANK_AW];
      assign acc_wr_data = sel_sweep ? swp_acc_wr_data[gi*AO_ACC_W+:AO_ACC_W]
          : hm_acc_wr_data[gi*AO_ACC_W+:AO_ACC_W];
      assign acc_wr_mask = sel_sweep ? swp_acc_wr_mask[gi*AO_ACC_W+:AO_ACC_W]
          : hm_acc_wr_mask[gi*AO_ACC_W+:AO_ACC_W];

      ao_rmw #(
          .BANK_AW    (BANK_AW),
          .DEPTH      (BANK_DEPTH),
          .RAM_LATENCY(RAM_LATENCY)
      ) u_rmw (
          .clk             (aclk),
          .rst_n           (rst_n),
          .arb_bank_valid  (arb_acc_valid[gi]),
          .arb_bank_payload(arb_acc_payload[gi*ACC_PAYLOAD_W+:ACC_PAYLOAD_W]),
          .dir_sel         (!sel_lanes),
          .dir_rd_en       (acc_rd_en),
          .dir_rd_addr     (acc_rd_addr),
          .dir_wr_en       (acc_wr_en),
          .dir_wr_addr     (acc_wr_addr),
          .dir_wr_data     (acc_wr_data),
          .dir_wr_mask     (acc_wr_mask),
          .rmw_rd_data     (acc_rd_data[gi*AO_ACC_W+:AO_ACC_W]),
          .rmw_sat_pulse   (rmw_sat_pulse[gi]),
          .rmw_inc_pulse   (rmw_inc_pulse[gi]),
          .rmw_idle        (rmw_idle[gi])
      );
    end
  endgenerate

  // ===========================================================================
  // Sens sweep
  // ===========================================================================
  ao_sweep #(
      .NX         (NX),
      .NY         (NY),
      .NZ         (NZ),
      .BANKS      (BANKS),
      .RAM_LATENCY(RAM_LATENCY),
      .SENS       (1)
  ) u_sweep (
      .clk                  (aclk),
      .rst_n                (rst_n),
      .ctl_sweep_start      (ctl_sweep_start),
      .ctl_sweep_mode       (ctl_sweep_mode),
      .ctl_flush_go         (ctl_flush_go),
      .reg_update_shift     (reg_update_shift),
      .reg_sens_scale       (reg_sens_scale),
      .s_axis_invsens_tdata ({AO_BEAT_W{1'b0}}),
      .s_axis_invsens_tvalid(1'b0),
      .s_axis_invsens_tready(unused_invsens_tready),
      .s_axis_invsens_tlast (1'b0),
      .m_axis_image_tdata   (m_axis_image_tdata),
      .m_axis_image_tvalid  (m_axis_image_tvalid),
      .m_axis_image_tready  (m_axis_image_tready),
      .m_axis_image_tlast   (m_axis_image_tlast),
      .swp_img_rd_en        (unused_swp_img_rd_en),
      .swp_img_rd_addr      (unused_swp_img_rd_addr),
      .swp_img_wr_en        (unused_swp_img_wr_en),
      .swp_img_wr_addr      (unused_swp_img_wr_addr),
      .swp_img_wr_data      (unused_swp_img_wr_data),
      .swp_img_wr_mask      (unused_swp_img_wr_mask),
      .swp_acc_rd_en        (swp_acc_rd_en),
      .swp_acc_rd_addr      (swp_acc_rd_addr),
      .swp_acc_wr_en        (swp_acc_wr_en),
      .swp_acc_wr_addr      (swp_acc_wr_addr),
      .swp_acc_wr_data      (swp_acc_wr_data),
      .swp_acc_wr_mask      (swp_acc_wr_mask),
      .img_rd_data          ({(BANKS * AO_VOXEL_W) {1'b0}}),
      .acc_rd_data          (acc_rd_data),
      .swp_done             (swp_done),
      .swp_frame_err        (swp_frame_err),
      .swp_update_sat_add   (swp_update_sat_add),
      .swp_flush_done       (swp_flush_done),
      .swp_flushing         (swp_flushing),
      .swp_busy             (swp_busy)
  );

  // ===========================================================================
  // Host memory port
  // ===========================================================================
  ao_hostmem #(
      .NX         (NX),
      .NY         (NY),
      .NZ         (NZ),
      .BANKS      (BANKS),
      .RAM_LATENCY(RAM_LATENCY),
      .SENS       (1)
  ) u_hostmem (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .ctl_state           (ctl_state),
      .ctl_cmd_pending     (ctl_cmd_pending),
      .hm_img_rd_en        (unused_hm_img_rd_en),
      .hm_img_rd_addr      (unused_hm_img_rd_addr),
      .hm_img_wr_en        (unused_hm_img_wr_en),
      .hm_img_wr_addr      (unused_hm_img_wr_addr),
      .hm_img_wr_data      (unused_hm_img_wr_data),
      .hm_img_wr_mask      (unused_hm_img_wr_mask),
      .hm_acc_rd_en        (hm_acc_rd_en),
      .hm_acc_rd_addr      (hm_acc_rd_addr),
      .hm_acc_wr_en        (hm_acc_wr_en),
      .hm_acc_wr_addr      (hm_acc_wr_addr),
      .hm_acc_wr_data      (hm_acc_wr_data),
      .hm_acc_wr_mask      (hm_acc_wr_mask),
      .img_rd_data         ({(BANKS * AO_VOXEL_W) {1'b0}}),
      .acc_rd_data         (acc_rd_data),
      .hm_burst_open       (hm_burst_open),
      .hm_acc_write_nonzero(hm_acc_write_nonzero)
  );

endmodule
