// =============================================================================
// ao_motion_regs.v : motion corrector registers, counters and run control
// =============================================================================
module ao_motion_regs (
    clk,
    rst_n,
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
    reg_run,
    reg_resync,
    reg_pose_clear,
    reg_radius,
    reg_fov_radius,
    reg_crystals,
    reg_ring_count,
    reg_ring_pitch,
    reg_ring_recip,
    reg_phi0,
    reg_angle_step,
    reg_tof_bin_width,
    reg_tof_bin_recip,
    reg_tof_limit,
    reg_resync_length,
    reg_pose_wait,
    reg_norm_tol,
    scr_count,
    pose_count,
    fmt_count,
    scr_idle,
    pose_idle,
    fmt_idle,
    scr_mark_valid,
    scr_mark_time,
    scr_seeded,
    pose_seeded,
    pose_bank,
    pose_level,
    pose_in_force,
    irq
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam integer ADDR_W = AO_MC_AXIL_ADDR_W;
  localparam integer DATA_W = AO_MC_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer WORD_W = ADDR_W - 2;
  localparam integer COUNTER_W = AO_MC_COUNTER_W;
  localparam integer HIGH_W = COUNTER_W - DATA_W;
  localparam integer COUNTERS = AO_CM_COUNT;
  localparam integer SLOT_W = 5;
  localparam integer AMOUNT_W = AO_MC_SEQ_W;
  localparam integer TIME_W = AO_MC_TIME_W;
  localparam integer TIME_HIGH_W = TIME_W - DATA_W;

  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};

  localparam [DATA_W-1:0] HW_CONFIG_VALUE = (AO_MC_POSE_DEPTH << AO_MH_POSE_DEPTH_LSB) |
      (AO_MC_FIFO_DEPTH << AO_MH_FIFO_DEPTH_LSB) | (AO_MC_LATENCY << AO_MH_LATENCY_LSB);

  localparam [AO_MC_CCOUNT_W-1:0] CRYSTALS_MAX = AO_MC_CRYSTALS_MAX[AO_MC_CCOUNT_W-1:0];
  localparam [AO_MC_RCOUNT_W-1:0] RINGS_MAX = AO_MC_RINGS_MAX[AO_MC_RCOUNT_W-1:0];

  // Word addresses
  localparam [WORD_W-1:0] W_ID = AO_MR_ID[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_VERSION = AO_MR_VERSION[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_HW_CONFIG = AO_MR_HW_CONFIG[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CTRL = AO_MR_CTRL[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_STATUS = AO_MR_STATUS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_STICKY = AO_MR_STICKY[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_IRQ_ENABLE = AO_MR_IRQ_ENABLE[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RADIUS = AO_MR_RADIUS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_FOV_RADIUS = AO_MR_FOV_RADIUS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CRYSTALS = AO_MR_CRYSTALS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RING_COUNT = AO_MR_RING_COUNT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RING_PITCH = AO_MR_RING_PITCH[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RING_RECIP = AO_MR_RING_RECIP[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_PHI0 = AO_MR_PHI0[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_ANGLE_STEP = AO_MR_ANGLE_STEP[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_TOF_BIN_WIDTH = AO_MR_TOF_BIN_WIDTH[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_TOF_BIN_RECIP = AO_MR_TOF_BIN_RECIP[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_TOF_LIMIT = AO_MR_TOF_LIMIT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RESYNC_LENGTH = AO_MR_RESYNC_LENGTH[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_WAIT = AO_MR_POSE_WAIT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_NORM_TOL = AO_MR_NORM_TOL[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CONFIG_FIRST = AO_MR_CONFIG_FIRST[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CONFIG_LAST = AO_MR_CONFIG_LAST[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_MARK_TIME_LO = AO_MR_MARK_TIME_LO[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_MARK_TIME_HI = AO_MR_MARK_TIME_HI[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_TIME_LO = AO_MR_POSE_TIME_LO[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_TIME_HI = AO_MR_POSE_TIME_HI[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_W = AO_MR_POSE_W[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_X = AO_MR_POSE_X[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_Y = AO_MR_POSE_Y[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_Z = AO_MR_POSE_Z[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_TX = AO_MR_POSE_TX[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_TY = AO_MR_POSE_TY[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POSE_TZ = AO_MR_POSE_TZ[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_COUNTER_BASE = AO_MR_COUNTER_BASE[ADDR_W-1:2];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  output reg reg_run;
  output wire reg_resync;
  output wire reg_pose_clear;
  output reg [AO_MC_RADIUS_W-1:0] reg_radius;
  output reg [AO_MC_RADIUS_W-1:0] reg_fov_radius;
  output reg [AO_MC_CCOUNT_W-1:0] reg_crystals;
  output reg [AO_MC_RCOUNT_W-1:0] reg_ring_count;
  output reg [AO_MC_PITCH_W-1:0] reg_ring_pitch;
  output reg [AO_MC_RECIP_W-1:0] reg_ring_recip;
  output reg [AO_MC_ANGLE_W-1:0] reg_phi0;
  output reg [AO_MC_ANGLE_W-1:0] reg_angle_step;
  output reg [AO_MC_BIN_WIDTH_W-1:0] reg_tof_bin_width;
  output reg [AO_MC_RECIP_W-1:0] reg_tof_bin_recip;
  output reg [AO_MC_TOF_LIMIT_W-1:0] reg_tof_limit;
  output reg [AO_MC_RESYNC_W-1:0] reg_resync_length;
  output reg [AO_MC_WAIT_W-1:0] reg_pose_wait;
  output reg [AO_MC_NORM_TOL_W-1:0] reg_norm_tol;

  input wire [AO_SC_W-1:0] scr_count;
  input wire [AO_PC_W-1:0] pose_count;
  input wire [AO_FC_W-1:0] fmt_count;
  input wire scr_idle;
  input wire pose_idle;
  input wire fmt_idle;
  input wire scr_mark_valid;
  input wire [TIME_W-1:0] scr_mark_time;
  input wire scr_seeded;
  input wire pose_seeded;
  input wire pose_bank;
  input wire [AO_MC_POSE_LEVEL_W-1:0] pose_level;
  input wire [AO_PF_W-1:0] pose_in_force;

  output reg irq;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam [WORD_W-2:0] PAIR_BASE = W_COUNTER_BASE[WORD_W-1:1];
  localparam [WORD_W-2:0] PAIR_COUNT = COUNTERS[WORD_W-2:0];

  // Counter of a word pair, all ones when past the last counter
  function [SLOT_W:0] counter_slot;
    input [WORD_W-2:0] pair;
    reg [WORD_W-2:0] offset;
    begin
      offset = pair - PAIR_BASE;
      if ((pair >= PAIR_BASE) && (offset < PAIR_COUNT)) begin
        counter_slot = {1'b0, offset[SLOT_W-1:0]};
      end else begin
        counter_slot = {(SLOT_W + 1) {1'b1}};
      end
    end
  endfunction

  function counter_pair;
    input [WORD_W-2:0] pair;
    reg [SLOT_W:0] slot;
    begin
      slot = counter_slot(pair);
      counter_pair = ~slot[SLOT_W];
    end
  endfunction

  function config_word;
    input [WORD_W-1:0] word;
    begin
      config_word = (word >= W_CONFIG_FIRST) && (word <= W_CONFIG_LAST);
    end
  endfunction

  function listed_word;
    input [WORD_W-1:0] word;
    begin
      listed_word = (word <= W_IRQ_ENABLE) || config_word(word) ||
          ((word >= W_MARK_TIME_LO) && (word <= W_POSE_TZ)) || counter_pair(word[WORD_W-1:1]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------
  // The decode answers a read one cycle after its strobe, from the counter
  // and register selected in stage 1.
  localparam integer READ_LATENCY = 1;

  wire rg_write_fire;
  wire [WORD_W-1:0] rg_aw_word;
  wire [DATA_W-1:0] rg_w_data;
  wire [STRB_W-1:0] rg_w_strb;
  wire rg_refused;
  wire rg_rd_s1;
  wire [WORD_W-1:0] rg_rd_word_s1;
  reg [DATA_W-1:0] rg_rd_data_s2;
  reg rg_rd_error_s2;

  ao_axil_slave #(
      .ADDR_W      (ADDR_W),
      .DATA_W      (DATA_W),
      .READ_LATENCY(READ_LATENCY)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .write_strobe  (rg_write_fire),
      .write_word    (rg_aw_word),
      .write_data    (rg_w_data),
      .write_strb    (rg_w_strb),
      .write_error   (rg_refused),
      .read_strobe   (rg_rd_s1),
      .read_word     (rg_rd_word_s1),
      .read_data     (rg_rd_data_s2),
      .read_error    (rg_rd_error_s2)
  );

  // Byte strobes: a byte with its strobe low keeps its value
  wire [DATA_W-1:0] rg_wr_mask;
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin : g_mask
      assign rg_wr_mask[byte_index*8+:8] = {8{rg_w_strb[byte_index]}};
    end
  endgenerate

  function [DATA_W-1:0] merged;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] data;
    input [DATA_W-1:0] mask;
    begin
      merged = (old_value & ~mask) | (data & mask);
    end
  endfunction

  function write_hits;
    input apply;
    input [WORD_W-1:0] word;
    input [WORD_W-1:0] register_word;
    begin
      write_hits = apply & (word == register_word);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write decode and refusals
  // ---------------------------------------------------------------------------
  reg [AO_MK_W-1:0] rg_sticky;
  reg [AO_MK_W-1:0] rg_irq_enable;
  reg [DATA_W-1:0] rg_old_value;

  wire rg_idle;
  wire [DATA_W-1:0] rg_new_value;
  wire rg_wr_ctrl;
  wire rg_wr_config;
  wire rg_new_run;
  wire rg_new_clear;
  wire rg_new_resync;
  wire rg_new_pose_clear;
  wire rg_refuse_ctrl;
  wire rg_apply;
  wire rg_ctrl_apply;
  wire rg_counter_clear;

  assign rg_idle = scr_idle & pose_idle & fmt_idle;

  assign rg_wr_ctrl = rg_aw_word == W_CTRL;
  assign rg_wr_config = config_word(rg_aw_word);

  // Command bits are written only by a byte 0 strobe
  assign rg_new_run = rg_w_strb[0] ? rg_w_data[AO_MX_RUN] : reg_run;
  assign rg_new_clear = rg_w_strb[0] & rg_w_data[AO_MX_COUNTER_CLEAR];
  assign rg_new_resync = rg_w_strb[0] & rg_w_data[AO_MX_RESYNC];
  assign rg_new_pose_clear = rg_w_strb[0] & rg_w_data[AO_MX_POSE_CLEAR];

  assign rg_refuse_ctrl = (rg_new_clear | rg_new_pose_clear) & (rg_new_run | reg_run | ~rg_idle);
  assign rg_refused = ~listed_word(
      rg_aw_word
  ) | (rg_wr_ctrl & rg_refuse_ctrl) | (rg_wr_config & (reg_run | ~rg_idle));
  assign rg_apply = rg_write_fire & ~rg_refused;
  assign rg_ctrl_apply = write_hits(rg_apply, rg_aw_word, W_CTRL);

  // Commands act on the edge of the write
  assign rg_counter_clear = rg_ctrl_apply & rg_new_clear;
  assign reg_resync = rg_ctrl_apply & rg_new_resync;
  assign reg_pose_clear = rg_ctrl_apply & rg_new_pose_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_run <= 1'b0;
    end else if (rg_ctrl_apply) begin
      reg_run <= rg_new_run;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  // Value of the addressed register before the write
  always @(*) begin
    case (rg_aw_word)
      W_RADIUS: rg_old_value = {{(DATA_W - AO_MC_RADIUS_W) {1'b0}}, reg_radius};
      W_FOV_RADIUS: rg_old_value = {{(DATA_W - AO_MC_RADIUS_W) {1'b0}}, reg_fov_radius};
      W_CRYSTALS: rg_old_value = {{(DATA_W - AO_MC_CCOUNT_W) {1'b0}}, reg_crystals};
      W_RING_COUNT: rg_old_value = {{(DATA_W - AO_MC_RCOUNT_W) {1'b0}}, reg_ring_count};
      W_RING_PITCH: rg_old_value = {{(DATA_W - AO_MC_PITCH_W) {1'b0}}, reg_ring_pitch};
      W_RING_RECIP: rg_old_value = {{(DATA_W - AO_MC_RECIP_W) {1'b0}}, reg_ring_recip};
      W_PHI0: rg_old_value = reg_phi0;
      W_ANGLE_STEP: rg_old_value = reg_angle_step;
      W_TOF_BIN_WIDTH: rg_old_value = {{(DATA_W - AO_MC_BIN_WIDTH_W) {1'b0}}, reg_tof_bin_width};
      W_TOF_BIN_RECIP: rg_old_value = {{(DATA_W - AO_MC_RECIP_W) {1'b0}}, reg_tof_bin_recip};
      W_TOF_LIMIT: rg_old_value = {{(DATA_W - AO_MC_TOF_LIMIT_W) {1'b0}}, reg_tof_limit};
      W_RESYNC_LENGTH: rg_old_value = {{(DATA_W - AO_MC_RESYNC_W) {1'b0}}, reg_resync_length};
      W_POSE_WAIT: rg_old_value = {{(DATA_W - AO_MC_WAIT_W) {1'b0}}, reg_pose_wait};
      W_NORM_TOL: rg_old_value = {{(DATA_W - AO_MC_NORM_TOL_W) {1'b0}}, reg_norm_tol};
      W_IRQ_ENABLE: rg_old_value = {{(DATA_W - AO_MK_W) {1'b0}}, rg_irq_enable};
      default: rg_old_value = {DATA_W{1'b0}};
    endcase
  end

  assign rg_new_value = merged(rg_old_value, rg_w_data, rg_wr_mask);

  // Counts of zero store one, and counts past the largest size store it
  wire [AO_MC_CCOUNT_W-1:0] rg_new_crystals;
  wire [AO_MC_RCOUNT_W-1:0] rg_new_ring_count;
  wire [AO_MC_RESYNC_W-1:0] rg_new_resync_length;

  assign rg_new_crystals =
      (rg_new_value[AO_MC_CCOUNT_W-1:0] == {AO_MC_CCOUNT_W{1'b0}}) ? {{(AO_MC_CCOUNT_W - 1) {1'b0}}, 1'b1} :
      (rg_new_value[AO_MC_CCOUNT_W-1:0] > CRYSTALS_MAX) ? CRYSTALS_MAX :
      rg_new_value[AO_MC_CCOUNT_W-1:0];
  assign rg_new_ring_count =
      (rg_new_value[AO_MC_RCOUNT_W-1:0] == {AO_MC_RCOUNT_W{1'b0}}) ? {{(AO_MC_RCOUNT_W - 1) {1'b0}}, 1'b1} :
      (rg_new_value[AO_MC_RCOUNT_W-1:0] > RINGS_MAX) ? RINGS_MAX :
      rg_new_value[AO_MC_RCOUNT_W-1:0];
  assign rg_new_resync_length =
      (rg_new_value[AO_MC_RESYNC_W-1:0] == {AO_MC_RESYNC_W{1'b0}}) ? {{(AO_MC_RESYNC_W - 1) {1'b0}}, 1'b1} :
      rg_new_value[AO_MC_RESYNC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_radius <= AO_MC_RADIUS_RESET;
      reg_fov_radius <= AO_MC_FOV_RESET;
      reg_crystals <= AO_MC_CCOUNT_RESET;
      reg_ring_count <= AO_MC_RCOUNT_RESET;
      reg_ring_pitch <= AO_MC_PITCH_RESET;
      reg_ring_recip <= AO_MC_RING_RECIP_RESET;
      reg_phi0 <= AO_MC_PHI0_RESET;
      reg_angle_step <= AO_MC_STEP_RESET;
      reg_tof_bin_width <= AO_MC_BIN_RESET;
      reg_tof_bin_recip <= AO_MC_BIN_RECIP_RESET;
      reg_tof_limit <= AO_MC_TOF_LIMIT_RESET;
      reg_resync_length <= AO_MC_RESYNC_RESET;
      reg_pose_wait <= AO_MC_WAIT_RESET;
      reg_norm_tol <= AO_MC_NORM_TOL_RESET;
    end else begin
      if (write_hits(rg_apply, rg_aw_word, W_RADIUS)) begin
        reg_radius <= rg_new_value[AO_MC_RADIUS_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_FOV_RADIUS)) begin
        reg_fov_radius <= rg_new_value[AO_MC_RADIUS_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_CRYSTALS)) begin
        reg_crystals <= rg_new_crystals;
      end
      if (write_hits(rg_apply, rg_aw_word, W_RING_COUNT)) begin
        reg_ring_count <= rg_new_ring_count;
      end
      if (write_hits(rg_apply, rg_aw_word, W_RING_PITCH)) begin
        reg_ring_pitch <= rg_new_value[AO_MC_PITCH_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_RING_RECIP)) begin
        reg_ring_recip <= rg_new_value[AO_MC_RECIP_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_PHI0)) begin
        reg_phi0 <= rg_new_value;
      end
      if (write_hits(rg_apply, rg_aw_word, W_ANGLE_STEP)) begin
        reg_angle_step <= rg_new_value;
      end
      if (write_hits(rg_apply, rg_aw_word, W_TOF_BIN_WIDTH)) begin
        reg_tof_bin_width <= rg_new_value[AO_MC_BIN_WIDTH_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_TOF_BIN_RECIP)) begin
        reg_tof_bin_recip <= rg_new_value[AO_MC_RECIP_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_TOF_LIMIT)) begin
        reg_tof_limit <= rg_new_value[AO_MC_TOF_LIMIT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_RESYNC_LENGTH)) begin
        reg_resync_length <= rg_new_resync_length;
      end
      if (write_hits(rg_apply, rg_aw_word, W_POSE_WAIT)) begin
        reg_pose_wait <= rg_new_value[AO_MC_WAIT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_NORM_TOL)) begin
        reg_norm_tol <= rg_new_value[AO_MC_NORM_TOL_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------
  reg [COUNTERS*AMOUNT_W-1:0] rg_amount;

  function [AMOUNT_W-1:0] one;
    input pulse;
    begin
      one = {{(AMOUNT_W - 1) {1'b0}}, pulse};
    end
  endfunction

  always @(*) begin
    rg_amount = {COUNTERS * AMOUNT_W{1'b0}};
    rg_amount[AO_CM_WORDS_RECEIVED*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_WORDS]);
    rg_amount[AO_CM_EVENTS_WRITTEN*AMOUNT_W+:AMOUNT_W] = one(fmt_count[AO_FC_EVENTS]);
    rg_amount[AO_CM_MARKERS_WRITTEN*AMOUNT_W+:AMOUNT_W] = one(fmt_count[AO_FC_MARKERS]);
    rg_amount[AO_CM_CRC*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_CRC]);
    rg_amount[AO_CM_STALE*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_STALE]);
    rg_amount[AO_CM_FORMAT*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_FORMAT]);
    rg_amount[AO_CM_CRYSTAL*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_CRYSTAL]);
    rg_amount[AO_CM_MISS*AMOUNT_W+:AMOUNT_W] = one(fmt_count[AO_FC_MISS]);
    rg_amount[AO_CM_AXIAL*AMOUNT_W+:AMOUNT_W] = one(fmt_count[AO_FC_AXIAL]);
    rg_amount[AO_CM_TOF*AMOUNT_W+:AMOUNT_W] = one(fmt_count[AO_FC_TOF]);
    rg_amount[AO_CM_WORDS_LOST*AMOUNT_W+:AMOUNT_W] = scr_count[AO_SC_LOST_LSB+:AMOUNT_W];
    rg_amount[AO_CM_RESYNCS*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_RESYNCS]);
    rg_amount[AO_CM_TIME_MARKS*AMOUNT_W+:AMOUNT_W] = one(scr_count[AO_SC_TIME_MARKS]);
    rg_amount[AO_CM_POSES_RECEIVED*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_RECEIVED]);
    rg_amount[AO_CM_POSES_ACCEPTED*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_ACCEPTED]);
    rg_amount[AO_CM_POSE_CRC*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_CRC]);
    rg_amount[AO_CM_POSE_FORMAT*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_FORMAT]);
    rg_amount[AO_CM_POSE_ORDER*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_ORDER]);
    rg_amount[AO_CM_POSE_NORM*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_NORM]);
    rg_amount[AO_CM_POSES_LOST*AMOUNT_W+:AMOUNT_W] = pose_count[AO_PC_LOST_LSB+:AMOUNT_W];
    rg_amount[AO_CM_POSES_APPLIED*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_APPLIED]);
    rg_amount[AO_CM_POSE_LATE*AMOUNT_W+:AMOUNT_W] = one(pose_count[AO_PC_LATE]);
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // The flat vector spans every slot number, so the read select stays inside
  wire [(1<<SLOT_W)*COUNTER_W-1:0] rg_counter_flat;
  wire [COUNTERS-1:0] rg_counter_saturating;
  wire rg_saturating;

  assign rg_counter_flat[(1<<SLOT_W)*COUNTER_W-1:COUNTERS*COUNTER_W] =
      {((1 << SLOT_W) - COUNTERS) * COUNTER_W{1'b0}};

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg [COUNTER_W-1:0] count_q;

      wire [AMOUNT_W-1:0] amount = rg_amount[counter*AMOUNT_W+:AMOUNT_W];
      wire [COUNTER_W:0] sum = {1'b0, count_q} + {{(COUNTER_W + 1 - AMOUNT_W) {1'b0}}, amount};
      wire reaches_max = sum[COUNTER_W] | (sum[COUNTER_W-1:0] == COUNTER_MAX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNTER_W{1'b0}};
        end else if (rg_counter_clear) begin
          count_q <= {COUNTER_W{1'b0}};
        end else if (amount != {AMOUNT_W{1'b0}}) begin
          count_q <= reaches_max ? COUNTER_MAX : sum[COUNTER_W-1:0];
        end
      end

      assign rg_counter_flat[counter*COUNTER_W+:COUNTER_W] = count_q;
      assign rg_counter_saturating[counter] = ~rg_counter_clear &
          (amount != {AMOUNT_W{1'b0}}) & (count_q != COUNTER_MAX) & reaches_max;
    end
  endgenerate

  assign rg_saturating = |rg_counter_saturating;

  // ---------------------------------------------------------------------------
  // STICKY, IRQ_ENABLE and irq
  // ---------------------------------------------------------------------------
  wire [AO_MK_W-1:0] rg_sticky_set;
  wire [AO_MK_W-1:0] rg_sticky_clear;
  wire [AO_MK_W-1:0] rg_sticky_next;
  wire [AO_MK_W-1:0] rg_irq_enable_next;

  assign rg_sticky_set[AO_MK_EVENT_ERROR] = scr_count[AO_SC_CRC] | scr_count[AO_SC_STALE] |
      scr_count[AO_SC_FORMAT] | scr_count[AO_SC_CRYSTAL] | (|scr_count[AO_SC_LOST_LSB+:AMOUNT_W]);
  assign rg_sticky_set[AO_MK_POSE_ERROR] = pose_count[AO_PC_CRC] | pose_count[AO_PC_FORMAT] |
      pose_count[AO_PC_ORDER] | pose_count[AO_PC_NORM] | (|pose_count[AO_PC_LOST_LSB+:AMOUNT_W]);
  assign rg_sticky_set[AO_MK_POSE_LATE] = pose_count[AO_PC_LATE];
  assign rg_sticky_set[AO_MK_SATURATED] = rg_saturating;
  assign rg_sticky_set[AO_MK_CONFIG_ERROR] = rg_write_fire & rg_refused;

  assign rg_sticky_clear = write_hits(
      rg_apply, rg_aw_word, W_STICKY
  ) ? (rg_w_data[AO_MK_W-1:0] & rg_wr_mask[AO_MK_W-1:0]) : {AO_MK_W{1'b0}};
  assign rg_sticky_next = (rg_sticky & ~rg_sticky_clear) | rg_sticky_set;
  assign rg_irq_enable_next = write_hits(
      rg_apply, rg_aw_word, W_IRQ_ENABLE
  ) ? rg_new_value[AO_MK_W-1:0] : rg_irq_enable;

  // irq is a flop that follows STICKY and IRQ_ENABLE in the same edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_sticky <= {AO_MK_W{1'b0}};
      rg_irq_enable <= {AO_MK_W{1'b0}};
      irq <= 1'b0;
    end else begin
      rg_sticky <= rg_sticky_next;
      rg_irq_enable <= rg_irq_enable_next;
      irq <= |(rg_sticky_next & rg_irq_enable_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  reg rg_rd_s2;
  reg [SLOT_W-1:0] rg_rd_slot_s2;
  reg rg_rd_counter_s2;
  reg rg_rd_high_s2;
  reg [COUNTER_W-1:0] rg_rd_count_s2;
  reg [DATA_W-1:0] rg_rd_value_s2;
  reg rg_latch_valid;
  reg [SLOT_W-1:0] rg_latch_slot;
  reg [HIGH_W-1:0] rg_latch_high;
  reg [DATA_W-1:0] rg_rd_value_s1;

  wire [SLOT_W:0] rg_rd_slot_s1;
  wire [DATA_W-1:0] rg_status;

  assign rg_status = {
    {(DATA_W - AO_MS_LEVEL_LSB - AO_MC_POSE_LEVEL_W) {1'b0}},
    pose_level,
    {(AO_MS_LEVEL_LSB - AO_MS_POSE_SEEDED - 1) {1'b0}},
    pose_seeded,
    scr_seeded,
    pose_bank,
    scr_mark_valid,
    rg_idle
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_rd_s2 <= 1'b0;
    end else begin
      rg_rd_s2 <= rg_rd_s1;
    end
  end

  // Stage 1: counter and register select
  assign rg_rd_slot_s1 = counter_slot(rg_rd_word_s1[WORD_W-1:1]);

  always @(*) begin
    case (rg_rd_word_s1)
      W_ID: rg_rd_value_s1 = AO_MC_ID_VALUE;
      W_VERSION: rg_rd_value_s1 = AO_MC_VERSION_VALUE;
      W_HW_CONFIG: rg_rd_value_s1 = HW_CONFIG_VALUE;
      W_CTRL: rg_rd_value_s1 = {{(DATA_W - 1) {1'b0}}, reg_run};
      W_STATUS: rg_rd_value_s1 = rg_status;
      W_STICKY: rg_rd_value_s1 = {{(DATA_W - AO_MK_W) {1'b0}}, rg_sticky};
      W_IRQ_ENABLE: rg_rd_value_s1 = {{(DATA_W - AO_MK_W) {1'b0}}, rg_irq_enable};
      W_RADIUS: rg_rd_value_s1 = {{(DATA_W - AO_MC_RADIUS_W) {1'b0}}, reg_radius};
      W_FOV_RADIUS: rg_rd_value_s1 = {{(DATA_W - AO_MC_RADIUS_W) {1'b0}}, reg_fov_radius};
      W_CRYSTALS: rg_rd_value_s1 = {{(DATA_W - AO_MC_CCOUNT_W) {1'b0}}, reg_crystals};
      W_RING_COUNT: rg_rd_value_s1 = {{(DATA_W - AO_MC_RCOUNT_W) {1'b0}}, reg_ring_count};
      W_RING_PITCH: rg_rd_value_s1 = {{(DATA_W - AO_MC_PITCH_W) {1'b0}}, reg_ring_pitch};
      W_RING_RECIP: rg_rd_value_s1 = {{(DATA_W - AO_MC_RECIP_W) {1'b0}}, reg_ring_recip};
      W_PHI0: rg_rd_value_s1 = reg_phi0;
      W_ANGLE_STEP: rg_rd_value_s1 = reg_angle_step;
      W_TOF_BIN_WIDTH: rg_rd_value_s1 = {{(DATA_W - AO_MC_BIN_WIDTH_W) {1'b0}}, reg_tof_bin_width};
      W_TOF_BIN_RECIP: rg_rd_value_s1 = {{(DATA_W - AO_MC_RECIP_W) {1'b0}}, reg_tof_bin_recip};
      W_TOF_LIMIT: rg_rd_value_s1 = {{(DATA_W - AO_MC_TOF_LIMIT_W) {1'b0}}, reg_tof_limit};
      W_RESYNC_LENGTH: rg_rd_value_s1 = {{(DATA_W - AO_MC_RESYNC_W) {1'b0}}, reg_resync_length};
      W_POSE_WAIT: rg_rd_value_s1 = {{(DATA_W - AO_MC_WAIT_W) {1'b0}}, reg_pose_wait};
      W_NORM_TOL: rg_rd_value_s1 = {{(DATA_W - AO_MC_NORM_TOL_W) {1'b0}}, reg_norm_tol};
      W_MARK_TIME_LO: rg_rd_value_s1 = scr_mark_time[DATA_W-1:0];
      W_MARK_TIME_HI:
      rg_rd_value_s1 = {{(DATA_W - TIME_HIGH_W) {1'b0}}, scr_mark_time[TIME_W-1:DATA_W]};
      W_POSE_TIME_LO: rg_rd_value_s1 = pose_in_force[AO_PF_TIME_LSB+:DATA_W];
      W_POSE_TIME_HI:
      rg_rd_value_s1 = {
        {(DATA_W - TIME_HIGH_W) {1'b0}}, pose_in_force[AO_PF_TIME_LSB+DATA_W+:TIME_HIGH_W]
      };
      W_POSE_W:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_QUAT_W) {pose_in_force[AO_PF_QW_LSB+AO_MC_QUAT_W-1]}},
        pose_in_force[AO_PF_QW_LSB+:AO_MC_QUAT_W]
      };
      W_POSE_X:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_QUAT_W) {pose_in_force[AO_PF_QX_LSB+AO_MC_QUAT_W-1]}},
        pose_in_force[AO_PF_QX_LSB+:AO_MC_QUAT_W]
      };
      W_POSE_Y:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_QUAT_W) {pose_in_force[AO_PF_QY_LSB+AO_MC_QUAT_W-1]}},
        pose_in_force[AO_PF_QY_LSB+:AO_MC_QUAT_W]
      };
      W_POSE_Z:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_QUAT_W) {pose_in_force[AO_PF_QZ_LSB+AO_MC_QUAT_W-1]}},
        pose_in_force[AO_PF_QZ_LSB+:AO_MC_QUAT_W]
      };
      W_POSE_TX:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_TRANS_W) {pose_in_force[AO_PF_TX_LSB+AO_MC_TRANS_W-1]}},
        pose_in_force[AO_PF_TX_LSB+:AO_MC_TRANS_W]
      };
      W_POSE_TY:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_TRANS_W) {pose_in_force[AO_PF_TY_LSB+AO_MC_TRANS_W-1]}},
        pose_in_force[AO_PF_TY_LSB+:AO_MC_TRANS_W]
      };
      W_POSE_TZ:
      rg_rd_value_s1 = {
        {(DATA_W - AO_MC_TRANS_W) {pose_in_force[AO_PF_TZ_LSB+AO_MC_TRANS_W-1]}},
        pose_in_force[AO_PF_TZ_LSB+:AO_MC_TRANS_W]
      };
      default: rg_rd_value_s1 = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (rg_rd_s1) begin
      rg_rd_slot_s2 <= rg_rd_slot_s1[SLOT_W-1:0];
      rg_rd_counter_s2 <= ~rg_rd_slot_s1[SLOT_W];
      rg_rd_high_s2 <= rg_rd_word_s1[0];
      rg_rd_error_s2 <= ~listed_word(rg_rd_word_s1);
      rg_rd_count_s2 <= rg_counter_flat[rg_rd_slot_s1[SLOT_W-1:0]*COUNTER_W+:COUNTER_W];
      rg_rd_value_s2 <= rg_rd_value_s1;
    end
  end

  // Stage 2: word of the counter, high word latch and response
  wire rg_rd_latched;

  assign rg_rd_latched = rg_latch_valid & (rg_latch_slot == rg_rd_slot_s2);

  always @(*) begin
    if (!rg_rd_counter_s2) begin
      rg_rd_data_s2 = rg_rd_value_s2;
    end else if (!rg_rd_high_s2) begin
      rg_rd_data_s2 = rg_rd_count_s2[DATA_W-1:0];
    end else begin
      rg_rd_data_s2 = {
        {(DATA_W - HIGH_W) {1'b0}},
        rg_rd_latched ? rg_latch_high : rg_rd_count_s2[COUNTER_W-1:DATA_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_latch_valid <= 1'b0;
      rg_latch_slot  <= {SLOT_W{1'b0}};
      rg_latch_high  <= {HIGH_W{1'b0}};
    end else if (rg_counter_clear) begin
      rg_latch_valid <= 1'b0;
      rg_latch_high  <= {HIGH_W{1'b0}};
    end else if (rg_rd_s2 && rg_rd_counter_s2 && !rg_rd_high_s2) begin
      rg_latch_valid <= 1'b1;
      rg_latch_slot  <= rg_rd_slot_s2;
      rg_latch_high  <= rg_rd_count_s2[COUNTER_W-1:DATA_W];
    end
  end

endmodule
