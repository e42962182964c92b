// =============================================================================
// ao_motion.v : motion corrector top level
// =============================================================================
module ao_motion (
    aclk,
    aresetn,
    s_axis_event_tdata,
    s_axis_event_tvalid,
    s_axis_event_tready,
    s_axis_pose_tdata,
    s_axis_pose_tvalid,
    s_axis_pose_tready,
    m_axis_event_tdata,
    m_axis_event_tvalid,
    m_axis_event_tready,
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
    irq
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire aclk;
  input wire aresetn;
  // events and markers in
  input wire [127:0] s_axis_event_tdata;
  input wire s_axis_event_tvalid;
  output wire s_axis_event_tready;
  // poses in
  input wire [255:0] s_axis_pose_tdata;
  input wire s_axis_pose_tvalid;
  output wire s_axis_pose_tready;
  // corrected events and markers out
  output wire [127:0] m_axis_event_tdata;
  output wire m_axis_event_tvalid;
  input wire m_axis_event_tready;
  // register port
  input wire [11:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // ===========================================================================
  // Signals
  // ===========================================================================
  wire                          rst_n;

  // configuration and commands
  wire                          reg_run;
  wire                          reg_resync;
  wire                          reg_pose_clear;
  wire [    AO_MC_RADIUS_W-1:0] reg_radius;
  wire [    AO_MC_RADIUS_W-1:0] reg_fov_radius;
  wire [    AO_MC_CCOUNT_W-1:0] reg_crystals;
  wire [    AO_MC_RCOUNT_W-1:0] reg_ring_count;
  wire [     AO_MC_PITCH_W-1:0] reg_ring_pitch;
  wire [     AO_MC_RECIP_W-1:0] reg_ring_recip;
  wire [     AO_MC_ANGLE_W-1:0] reg_phi0;
  wire [     AO_MC_ANGLE_W-1:0] reg_angle_step;
  wire [ AO_MC_BIN_WIDTH_W-1:0] reg_tof_bin_width;
  wire [     AO_MC_RECIP_W-1:0] reg_tof_bin_recip;
  wire [ AO_MC_TOF_LIMIT_W-1:0] reg_tof_limit;
  wire [    AO_MC_RESYNC_W-1:0] reg_resync_length;
  wire [      AO_MC_WAIT_W-1:0] reg_pose_wait;
  wire [  AO_MC_NORM_TOL_W-1:0] reg_norm_tol;

  // screen
  wire                          scr_valid;
  wire                          scr_marker;
  wire                          scr_bank;
  wire [      AO_MC_PASS_W-1:0] scr_word;
  wire                          scr_mark_valid;
  wire [      AO_MC_TIME_W-1:0] scr_mark_time;
  wire [           AO_SC_W-1:0] scr_count;
  wire                          scr_seeded;
  wire                          scr_idle;

  // pose unit
  wire                          pose_mark_done;
  wire                          pose_bank;
  wire [    AO_MC_MATRIX_W-1:0] pose_matrix_0;
  wire [    AO_MC_MATRIX_W-1:0] pose_matrix_1;
  wire [ AO_MC_TRANS_BUS_W-1:0] pose_trans_0;
  wire [ AO_MC_TRANS_BUS_W-1:0] pose_trans_1;
  wire [           AO_PC_W-1:0] pose_count;
  wire                          pose_seeded;
  wire                          pose_idle;
  wire [           AO_PF_W-1:0] pose_in_force;
  wire [AO_MC_POSE_LEVEL_W-1:0] pose_level;

  // endpoint
  wire                          end_bank_release;
  wire                          end_release_bank;
  wire                          end_valid;
  wire                          end_marker;
  wire [      AO_MC_PASS_W-1:0] end_word;
  wire [       AO_MC_POS_W-1:0] end_a_x;
  wire [       AO_MC_POS_W-1:0] end_a_y;
  wire [       AO_MC_POS_W-1:0] end_a_z;
  wire [       AO_MC_POS_W-1:0] end_b_x;
  wire [       AO_MC_POS_W-1:0] end_b_y;
  wire [       AO_MC_POS_W-1:0] end_b_z;
  wire [ AO_MC_LENGTH_SQ_W-1:0] end_length_sq;

  // intersect
  wire                          int_valid;
  wire                          int_marker;
  wire                          int_miss;
  wire [      AO_MC_PASS_W-1:0] int_word;
  wire [       AO_MC_POS_W-1:0] int_p1_x;
  wire [       AO_MC_POS_W-1:0] int_p1_y;
  wire [       AO_MC_POS_W-1:0] int_p1_z;
  wire [       AO_MC_POS_W-1:0] int_p2_x;
  wire [       AO_MC_POS_W-1:0] int_p2_y;
  wire [       AO_MC_POS_W-1:0] int_p2_z;
  wire [    AO_MC_OFFSET_W-1:0] int_offset;

  // rebin
  wire                          reb_valid;
  wire                          reb_marker;
  wire [                   1:0] reb_drop;
  wire [      AO_MC_PASS_W-1:0] reb_word;

  // format
  wire [                   1:0] fmt_credit;
  wire [           AO_FC_W-1:0] fmt_count;
  wire                          fmt_idle;

  // ===========================================================================
  // Reset
  // ===========================================================================
  ao_reset_sync u_reset_sync (
      .clk   (aclk),
      .arst_n(aresetn),
      .rst_n (rst_n)
  );

  // ===========================================================================
  // Event screen
  // ===========================================================================
  ao_motion_screen u_screen (
      .clk                (aclk),
      .rst_n              (rst_n),
      .s_axis_event_tdata (s_axis_event_tdata),
      .s_axis_event_tvalid(s_axis_event_tvalid),
      .s_axis_event_tready(s_axis_event_tready),
      .reg_run            (reg_run),
      .reg_resync         (reg_resync),
      .reg_ring_count     (reg_ring_count),
      .reg_crystals       (reg_crystals),
      .reg_resync_length  (reg_resync_length),
      .fmt_credit         (fmt_credit),
      .pose_mark_done     (pose_mark_done),
      .pose_bank          (pose_bank),
      .scr_valid          (scr_valid),
      .scr_marker         (scr_marker),
      .scr_bank           (scr_bank),
      .scr_word           (scr_word),
      .scr_mark_valid     (scr_mark_valid),
      .scr_mark_time      (scr_mark_time),
      .scr_count          (scr_count),
      .scr_seeded         (scr_seeded),
      .scr_idle           (scr_idle)
  );

  // ===========================================================================
  // Pose intake
  // ===========================================================================
  ao_motion_pose u_pose (
      .clk               (aclk),
      .rst_n             (rst_n),
      .s_axis_pose_tdata (s_axis_pose_tdata),
      .s_axis_pose_tvalid(s_axis_pose_tvalid),
      .s_axis_pose_tready(s_axis_pose_tready),
      .reg_run           (reg_run),
      .reg_resync        (reg_resync),
      .reg_pose_clear    (reg_pose_clear),
      .reg_pose_wait     (reg_pose_wait),
      .reg_norm_tol      (reg_norm_tol),
      .scr_mark_valid    (scr_mark_valid),
      .scr_mark_time     (scr_mark_time),
      .scr_valid         (scr_valid),
      .scr_bank          (scr_bank),
      .end_bank_release  (end_bank_release),
      .end_release_bank  (end_release_bank),
      .pose_mark_done    (pose_mark_done),
      .pose_bank         (pose_bank),
      .pose_matrix_0     (pose_matrix_0),
      .pose_matrix_1     (pose_matrix_1),
      .pose_trans_0      (pose_trans_0),
      .pose_trans_1      (pose_trans_1),
      .pose_count        (pose_count),
      .pose_seeded       (pose_seeded),
      .pose_idle         (pose_idle),
      .pose_in_force     (pose_in_force),
      .pose_level        (pose_level)
  );

  // ===========================================================================
  // Endpoint transform
  // ===========================================================================
  ao_motion_endpoint u_endpoint (
      .clk             (aclk),
      .rst_n           (rst_n),
      .reg_radius      (reg_radius),
      .reg_ring_count  (reg_ring_count),
      .reg_ring_pitch  (reg_ring_pitch),
      .reg_phi0        (reg_phi0),
      .reg_angle_step  (reg_angle_step),
      .scr_valid       (scr_valid),
      .scr_marker      (scr_marker),
      .scr_bank        (scr_bank),
      .scr_word        (scr_word),
      .pose_matrix_0   (pose_matrix_0),
      .pose_matrix_1   (pose_matrix_1),
      .pose_trans_0    (pose_trans_0),
      .pose_trans_1    (pose_trans_1),
      .end_bank_release(end_bank_release),
      .end_release_bank(end_release_bank),
      .end_valid       (end_valid),
      .end_marker      (end_marker),
      .end_word        (end_word),
      .end_a_x         (end_a_x),
      .end_a_y         (end_a_y),
      .end_a_z         (end_a_z),
      .end_b_x         (end_b_x),
      .end_b_y         (end_b_y),
      .end_b_z         (end_b_z),
      .end_length_sq   (end_length_sq)
  );

  // ===========================================================================
  // Intersection
  // ===========================================================================
  ao_motion_intersect u_intersect (
      .clk              (aclk),
      .rst_n            (rst_n),
      .reg_radius       (reg_radius),
      .reg_fov_radius   (reg_fov_radius),
      .reg_tof_bin_width(reg_tof_bin_width),
      .end_valid        (end_valid),
      .end_marker       (end_marker),
      .end_word         (end_word),
      .end_a_x          (end_a_x),
      .end_a_y          (end_a_y),
      .end_a_z          (end_a_z),
      .end_b_x          (end_b_x),
      .end_b_y          (end_b_y),
      .end_b_z          (end_b_z),
      .end_length_sq    (end_length_sq),
      .int_valid        (int_valid),
      .int_marker       (int_marker),
      .int_miss         (int_miss),
      .int_word         (int_word),
      .int_p1_x         (int_p1_x),
      .int_p1_y         (int_p1_y),
      .int_p1_z         (int_p1_z),
      .int_p2_x         (int_p2_x),
      .int_p2_y         (int_p2_y),
      .int_p2_z         (int_p2_z),
      .int_offset       (int_offset)
  );

  // ===========================================================================
  // Re-binning
  // ===========================================================================
  ao_motion_rebin u_rebin (
      .clk              (aclk),
      .rst_n            (rst_n),
      .reg_phi0         (reg_phi0),
      .reg_crystals     (reg_crystals),
      .reg_ring_count   (reg_ring_count),
      .reg_ring_recip   (reg_ring_recip),
      .reg_tof_bin_recip(reg_tof_bin_recip),
      .reg_tof_limit    (reg_tof_limit),
      .int_valid        (int_valid),
      .int_marker       (int_marker),
      .int_miss         (int_miss),
      .int_word         (int_word),
      .int_p1_x         (int_p1_x),
      .int_p1_y         (int_p1_y),
      .int_p1_z         (int_p1_z),
      .int_p2_x         (int_p2_x),
      .int_p2_y         (int_p2_y),
      .int_p2_z         (int_p2_z),
      .int_offset       (int_offset),
      .reb_valid        (reb_valid),
      .reb_marker       (reb_marker),
      .reb_drop         (reb_drop),
      .reb_word         (reb_word)
  );

  // ===========================================================================
  // Output
  // ===========================================================================
  ao_motion_format u_format (
      .clk                (aclk),
      .rst_n              (rst_n),
      .scr_valid          (scr_valid),
      .reb_valid          (reb_valid),
      .reb_marker         (reb_marker),
      .reb_drop           (reb_drop),
      .reb_word           (reb_word),
      .m_axis_event_tdata (m_axis_event_tdata),
      .m_axis_event_tvalid(m_axis_event_tvalid),
      .m_axis_event_tready(m_axis_event_tready),
      .fmt_credit         (fmt_credit),
      .fmt_count          (fmt_count),
      .fmt_idle           (fmt_idle)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  ao_motion_regs u_regs (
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
      .reg_run          (reg_run),
      .reg_resync       (reg_resync),
      .reg_pose_clear   (reg_pose_clear),
      .reg_radius       (reg_radius),
      .reg_fov_radius   (reg_fov_radius),
      .reg_crystals     (reg_crystals),
      .reg_ring_count   (reg_ring_count),
      .reg_ring_pitch   (reg_ring_pitch),
      .reg_ring_recip   (reg_ring_recip),
      .reg_phi0         (reg_phi0),
      .reg_angle_step   (reg_angle_step),
      .reg_tof_bin_width(reg_tof_bin_width),
      .reg_tof_bin_recip(reg_tof_bin_recip),
      .reg_tof_limit    (reg_tof_limit),
      .reg_resync_length(reg_resync_length),
      .reg_pose_wait    (reg_pose_wait),
      .reg_norm_tol     (reg_norm_tol),
      .scr_count        (scr_count),
      .pose_count       (pose_count),
      .fmt_count        (fmt_count),
      .scr_idle         (scr_idle),
      .pose_idle        (pose_idle),
      .fmt_idle         (fmt_idle),
      .scr_mark_valid   (scr_mark_valid),
      .scr_mark_time    (scr_mark_time),
      .scr_seeded       (scr_seeded),
      .pose_seeded      (pose_seeded),
      .pose_bank        (pose_bank),
      .pose_level       (pose_level),
      .pose_in_force    (pose_in_force),
      .irq              (irq)
  );

endmodule
