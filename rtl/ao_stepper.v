// =============================================================================
// ao_stepper.v : Joseph ray stepper with TOF and corner weights
// =============================================================================
module ao_stepper #(
    parameter integer NX      = 32,
    parameter integer NY      = 32,
    parameter integer NZ      = 16,
    parameter integer BANKS   = 16,
    parameter integer BANK_W  = $clog2(BANKS),
    parameter integer BANK_AW = $clog2(NX * NY * NZ / BANKS)
) (
    clk,
    rst_n,
    stp_start,
    stp_rec,
    stp_tag,
    stp_go,
    stp_tof_en,
    stp_ready,
    stp_issue,
    stp_busy,
    stp_tof_index,
    stp_tof_value,
    stp_tof_next,
    stp_out_valid,
    stp_out_tag,
    stp_out_last,
    stp_out_mask,
    stp_out_bank,
    stp_out_addr,
    stp_out_weight
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire stp_start;
  input wire [AO_REC_W-1:0] stp_rec;
  input wire [AO_TAG_W-1:0] stp_tag;
  input wire stp_go;
  input wire stp_tof_en;
  output wire stp_ready;
  output wire stp_issue;
  output wire stp_busy;
  output wire [6:0] stp_tof_index;
  input wire [AO_TOF_VALUE_W-1:0] stp_tof_value;
  input wire [AO_TOF_VALUE_W-1:0] stp_tof_next;
  output wire stp_out_valid;
  output wire [AO_TAG_W-1:0] stp_out_tag;
  output wire stp_out_last;
  output wire [AO_PORTS-1:0] stp_out_mask;
  output wire [AO_PORTS*BANK_W-1:0] stp_out_bank;
  output wire [AO_PORTS*BANK_AW-1:0] stp_out_addr;
  output wire [AO_PORTS*AO_WEIGHT_W-1:0] stp_out_weight;

  // -----------------------------------------------------------------------------
  // Widths and constants
  // -----------------------------------------------------------------------------
  localparam integer CORNERS = AO_PORTS;
  localparam integer ARG_W = AO_TSTEP_W + AO_PLANE_W + 1;
  localparam integer ARG_LO_W = (ARG_W + 1) / 2;
  localparam integer ARG_HI_W = ARG_W - ARG_LO_W;
  localparam integer POS_LO_W = AO_POS_W / 2;
  localparam integer POS_HI_W = AO_POS_W - POS_LO_W;
  localparam integer INT_W = AO_POS_W - AO_POS_FRAC;
  localparam integer CRD_W = INT_W + 1;
  localparam integer FRAC_LSB = AO_POS_FRAC - AO_FRAC_W;
  localparam integer ONE_W = AO_FRAC_W + 1;
  localparam integer TOF_IDX_W = 7;
  localparam integer TOF_FAR_BIT = TOF_IDX_W + AO_TARG_FRAC;
  localparam integer TOF_G_LSB = AO_TARG_FRAC - AO_TOF_INTERP_W;
  localparam integer G_LO_W = AO_TOF_INTERP_W / 2;
  localparam integer G_HI_W = AO_TOF_INTERP_W - G_LO_W;
  localparam integer CPROD_W = AO_TOF_CHORD_W + G_HI_W + 1;
  localparam integer TSUM_W = AO_TOF_VALUE_W + AO_TOF_INTERP_W + 3;
  localparam integer TOF_FRAC = AO_WEIGHT_FRAC;
  localparam integer T_LO_W = 13;
  localparam integer T_HI_W = AO_TOFW_W - T_LO_W;
  localparam integer HPLO_W = ONE_W + T_LO_W;
  localparam integer HPHI_W = ONE_W + T_HI_W;
  localparam integer HSUM_W = ONE_W + AO_TOFW_W;
  localparam integer HALF_SHIFT = AO_FRAC_W + TOF_FRAC - AO_HALF_FRAC;
  localparam integer H_LO_W = 17;
  localparam integer H_HI_W = AO_HALF_W - H_LO_W;
  localparam integer WPLO_W = ONE_W + H_LO_W;
  localparam integer WPHI_W = ONE_W + H_HI_W;
  localparam integer WSUM_W = ONE_W + AO_HALF_W;
  localparam integer WEIGHT_SHIFT = AO_FRAC_W + AO_HALF_FRAC - AO_WEIGHT_FRAC;
  localparam integer XW = $clog2(NX);
  localparam integer YW = $clog2(NY);
  localparam integer WORD_W = 32;
  localparam [ONE_W-1:0] FRAC_ONE = {1'b1, {AO_FRAC_W{1'b0}}};
  localparam [AO_TOFW_W-1:0] TOF_ONE = {1'b1, {TOF_FRAC{1'b0}}};
  localparam signed [TSUM_W-1:0] TSUM_HALF = {
    {(TSUM_W - AO_TOF_INTERP_W) {1'b0}}, 1'b1, {(AO_TOF_INTERP_W - 1) {1'b0}}
  };
  localparam signed [TSUM_W-AO_TOF_INTERP_W-1:0] TSUM_ONE = {
    {(TSUM_W - AO_TOF_INTERP_W - TOF_FRAC - 1) {1'b0}}, 1'b1, {TOF_FRAC{1'b0}}
  };
  localparam [HSUM_W-1:0] HSUM_HALF = {
    {(HSUM_W - HALF_SHIFT) {1'b0}}, 1'b1, {(HALF_SHIFT - 1) {1'b0}}
  };
  localparam [WSUM_W-1:0] WSUM_HALF = {
    {(WSUM_W - WEIGHT_SHIFT) {1'b0}}, 1'b1, {(WEIGHT_SHIFT - 1) {1'b0}}
  };
  localparam [CRD_W-1:0] SIZE_X = NX[CRD_W-1:0];
  localparam [CRD_W-1:0] SIZE_Y = NY[CRD_W-1:0];
  localparam [CRD_W-1:0] SIZE_Z = NZ[CRD_W-1:0];

  // -----------------------------------------------------------------------------
  // Front: event registers and position adders
  // -----------------------------------------------------------------------------
  reg                           stp_active;
  reg        [  AO_PLANE_W-1:0] stp_left;
  reg        [  AO_PLANE_W-1:0] stp_plane;
  reg        [    AO_TAG_W-1:0] stp_tag_q;
  reg        [             1:0] stp_axis;
  reg        [    POS_LO_W-1:0] stp_pos_v_lo;
  reg        [    POS_HI_W-1:0] stp_pos_v_hi;
  reg                           stp_pos_v_carry;
  reg        [    POS_LO_W-1:0] stp_pos_w_lo;
  reg        [    POS_HI_W-1:0] stp_pos_w_hi;
  reg                           stp_pos_w_carry;
  reg signed [  AO_SLOPE_W-1:0] stp_slope_v;
  reg signed [  AO_SLOPE_W-1:0] stp_slope_w;
  reg        [    ARG_LO_W-1:0] stp_arg_lo;
  reg        [    ARG_HI_W-1:0] stp_arg_hi;
  reg                           stp_arg_carry;
  reg        [  AO_TSTEP_W-1:0] stp_tstep;

  wire                          stp_last_step = (stp_left == {{(AO_PLANE_W - 1) {1'b0}}, 1'b1});
  wire                          stp_step = stp_active && stp_go;
  wire       [    ARG_HI_W-1:0] stp_tstep_hi = {
    {(ARG_W - AO_TSTEP_W) {stp_tstep[AO_TSTEP_W-1]}}, stp_tstep[AO_TSTEP_W-1:ARG_LO_W]
  };
  wire       [      ARG_LO_W:0] stp_arg_lo_sum = {1'b0, stp_arg_lo} + {1'b0, stp_tstep[ARG_LO_W-1:0]};
  wire       [    POS_HI_W-1:0] stp_slope_v_hi = {
    {(AO_POS_W - AO_SLOPE_W) {stp_slope_v[AO_SLOPE_W-1]}}, stp_slope_v[AO_SLOPE_W-1:POS_LO_W]
  };
  wire       [    POS_HI_W-1:0] stp_slope_w_hi = {
    {(AO_POS_W - AO_SLOPE_W) {stp_slope_w[AO_SLOPE_W-1]}}, stp_slope_w[AO_SLOPE_W-1:POS_LO_W]
  };
  wire       [      POS_LO_W:0] stp_pos_v_lo_sum = {1'b0, stp_pos_v_lo} + {1'b0, stp_slope_v[POS_LO_W-1:0]};
  wire       [      POS_LO_W:0] stp_pos_w_lo_sum = {1'b0, stp_pos_w_lo} + {1'b0, stp_slope_w[POS_LO_W-1:0]};
  wire       [    AO_POS_W-1:0] stp_pos_v = {
    stp_pos_v_hi + {{(POS_HI_W - 1) {1'b0}}, stp_pos_v_carry}, stp_pos_v_lo
  };
  wire       [    AO_POS_W-1:0] stp_pos_w = {
    stp_pos_w_hi + {{(POS_HI_W - 1) {1'b0}}, stp_pos_w_carry}, stp_pos_w_lo
  };

  assign stp_issue = stp_step;
  assign stp_ready = !stp_active || (stp_go && stp_last_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stp_active <= 1'b0;
      stp_left   <= {AO_PLANE_W{1'b0}};
    end else if (stp_start) begin
      stp_active <= 1'b1;
      stp_left   <= stp_rec[AO_REC_STEPS_LSB+:AO_PLANE_W];
    end else if (stp_step) begin
      stp_active <= !stp_last_step;
      stp_left   <= stp_left - 1'b1;
    end
  end

  // The positions and the TOF argument are kept as two halves with the carry
  // between them registered, so no add of their full width sits in the step
  // loop. A value is (hi + carry) * 2^LO_W + lo, joined in stage 1.
  always @(posedge clk) begin
    if (stp_start) begin
      stp_tag_q <= stp_tag;
      stp_axis <= stp_rec[AO_REC_AXIS_LSB+:2];
      stp_plane <= stp_rec[AO_REC_START_LSB+:AO_PLANE_W];
      stp_pos_v_lo <= stp_rec[AO_REC_POSV_LSB+:POS_LO_W];
      stp_pos_v_hi <= stp_rec[AO_REC_POSV_LSB+POS_LO_W+:POS_HI_W];
      stp_pos_v_carry <= 1'b0;
      stp_pos_w_lo <= stp_rec[AO_REC_POSW_LSB+:POS_LO_W];
      stp_pos_w_hi <= stp_rec[AO_REC_POSW_LSB+POS_LO_W+:POS_HI_W];
      stp_pos_w_carry <= 1'b0;
      stp_slope_v <= stp_rec[AO_REC_SLOPEV_LSB+:AO_SLOPE_W];
      stp_slope_w <= stp_rec[AO_REC_SLOPEW_LSB+:AO_SLOPE_W];
      stp_tstep <= stp_rec[AO_REC_TSTEP_LSB+:AO_TSTEP_W];
      stp_arg_lo <= stp_rec[AO_REC_TARG_LSB+:ARG_LO_W];
      stp_arg_hi <= {
        {(ARG_W - AO_TARG_W) {stp_rec[AO_REC_TARG_LSB+AO_TARG_W-1]}},
        stp_rec[AO_REC_TARG_LSB+ARG_LO_W+:AO_TARG_W-ARG_LO_W]
      };
      stp_arg_carry <= 1'b0;
    end else if (stp_step) begin
      stp_plane <= stp_plane + 1'b1;
      stp_pos_v_lo <= stp_pos_v_lo_sum[POS_LO_W-1:0];
      stp_pos_v_carry <= stp_pos_v_lo_sum[POS_LO_W];
      stp_pos_v_hi <= stp_pos_v_hi + stp_slope_v_hi + {{(POS_HI_W - 1) {1'b0}}, stp_pos_v_carry};
      stp_pos_w_lo <= stp_pos_w_lo_sum[POS_LO_W-1:0];
      stp_pos_w_carry <= stp_pos_w_lo_sum[POS_LO_W];
      stp_pos_w_hi <= stp_pos_w_hi + stp_slope_w_hi + {{(POS_HI_W - 1) {1'b0}}, stp_pos_w_carry};
      stp_arg_lo <= stp_arg_lo_sum[ARG_LO_W-1:0];
      stp_arg_carry <= stp_arg_lo_sum[ARG_LO_W];
      stp_arg_hi <= stp_arg_hi + stp_tstep_hi + {{(ARG_HI_W - 1) {1'b0}}, stp_arg_carry};
    end
  end

  // -----------------------------------------------------------------------------
  // Stage 1: joined positions and TOF argument
  // -----------------------------------------------------------------------------
  reg                   valid_s1;
  reg  [  AO_TAG_W-1:0] tag_s1;
  reg                   last_s1;
  reg  [           1:0] axis_s1;
  reg  [AO_PLANE_W-1:0] plane_s1;
  reg  [     INT_W-1:0] iv_s1;
  reg  [     INT_W-1:0] iw_s1;
  reg  [ AO_FRAC_W-1:0] fv_s1;
  reg  [ AO_FRAC_W-1:0] fw_s1;
  reg  [     ARG_W-1:0] arg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= stp_step;
    end
  end

  always @(posedge clk) begin
    tag_s1   <= stp_tag_q;
    last_s1  <= stp_last_step;
    axis_s1  <= stp_axis;
    plane_s1 <= stp_plane;
    iv_s1    <= stp_pos_v[AO_POS_W-1:AO_POS_FRAC];
    iw_s1    <= stp_pos_w[AO_POS_W-1:AO_POS_FRAC];
    fv_s1    <= stp_pos_v[FRAC_LSB+:AO_FRAC_W];
    fw_s1    <= stp_pos_w[FRAC_LSB+:AO_FRAC_W];
    arg_s1   <= {stp_arg_hi + {{(ARG_HI_W - 1) {1'b0}}, stp_arg_carry}, stp_arg_lo};
  end

  // -----------------------------------------------------------------------------
  // Stage 2: TOF distance
  // -----------------------------------------------------------------------------
  reg                        valid_s2;
  reg  [       AO_TAG_W-1:0] tag_s2;
  reg                        last_s2;
  reg  [                1:0] axis_s2;
  reg  [     AO_PLANE_W-1:0] plane_s2;
  reg  [          INT_W-1:0] iv_s2;
  reg  [          INT_W-1:0] iw_s2;
  reg  [      AO_FRAC_W-1:0] fv_s2;
  reg  [      AO_FRAC_W-1:0] fw_s2;
  reg                        far_s2;
  reg  [      TOF_IDX_W-1:0] index_s2;
  reg  [AO_TOF_INTERP_W-1:0] interp_s2;

  wire [          ARG_W-1:0] arg_abs = arg_s1[ARG_W-1] ? (~arg_s1 + 1'b1) : arg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    tag_s2    <= tag_s1;
    last_s2   <= last_s1;
    axis_s2   <= axis_s1;
    plane_s2  <= plane_s1;
    iv_s2     <= iv_s1;
    iw_s2     <= iw_s1;
    fv_s2     <= fv_s1;
    fw_s2     <= fw_s1;
    far_s2    <= |arg_abs[ARG_W-1:TOF_FAR_BIT];
    index_s2  <= arg_abs[AO_TARG_FRAC+:TOF_IDX_W];
    interp_s2 <= arg_abs[TOF_G_LSB+:AO_TOF_INTERP_W];
  end

  assign stp_tof_index = index_s2;

  // -----------------------------------------------------------------------------
  // Stage 3: table read of the entry and the next one
  // -----------------------------------------------------------------------------
  reg                       valid_s3;
  reg [       AO_TAG_W-1:0] tag_s3;
  reg                       last_s3;
  reg [                1:0] axis_s3;
  reg [     AO_PLANE_W-1:0] plane_s3;
  reg [          INT_W-1:0] iv_s3;
  reg [          INT_W-1:0] iw_s3;
  reg [      AO_FRAC_W-1:0] fv_s3;
  reg [      AO_FRAC_W-1:0] fw_s3;
  reg                       far_s3;
  reg [AO_TOF_INTERP_W-1:0] interp_s3;
  reg [ AO_TOF_VALUE_W-1:0] value_s3;
  reg [ AO_TOF_VALUE_W-1:0] next_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    tag_s3    <= tag_s2;
    last_s3   <= last_s2;
    axis_s3   <= axis_s2;
    plane_s3  <= plane_s2;
    iv_s3     <= iv_s2;
    iw_s3     <= iw_s2;
    fv_s3     <= fv_s2;
    fw_s3     <= fw_s2;
    far_s3    <= far_s2;
    interp_s3 <= interp_s2;
    value_s3  <= stp_tof_value;
    next_s3   <= stp_tof_next;
  end

  // -----------------------------------------------------------------------------
  // Stage 4: chord, complements
  // -----------------------------------------------------------------------------
  reg                              valid_s4;
  reg        [       AO_TAG_W-1:0] tag_s4;
  reg                              last_s4;
  reg        [                1:0] axis_s4;
  reg        [     AO_PLANE_W-1:0] plane_s4;
  reg        [          INT_W-1:0] iv_s4;
  reg        [          INT_W-1:0] iw_s4;
  reg        [          ONE_W-1:0] fv_s4;
  reg        [          ONE_W-1:0] fw_s4;
  reg        [          ONE_W-1:0] cv_s4;
  reg        [          ONE_W-1:0] cw_s4;
  reg                              far_s4;
  reg        [AO_TOF_INTERP_W-1:0] interp_s4;
  reg        [ AO_TOF_VALUE_W-1:0] value_s4;
  reg signed [ AO_TOF_CHORD_W-1:0] chord_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    tag_s4    <= tag_s3;
    last_s4   <= last_s3;
    axis_s4   <= axis_s3;
    plane_s4  <= plane_s3;
    iv_s4     <= iv_s3;
    iw_s4     <= iw_s3;
    fv_s4     <= {1'b0, fv_s3};
    fw_s4     <= {1'b0, fw_s3};
    cv_s4     <= FRAC_ONE - {1'b0, fv_s3};
    cw_s4     <= FRAC_ONE - {1'b0, fw_s3};
    far_s4    <= far_s3;
    interp_s4 <= interp_s3;
    value_s4  <= value_s3;
    chord_s4  <= $signed({1'b0, next_s3}) - $signed({1'b0, value_s3});
  end

  // -----------------------------------------------------------------------------
  // Stage 5: chord products, bilinear factors
  // -----------------------------------------------------------------------------
  reg valid_s5;
  reg [AO_TAG_W-1:0] tag_s5;
  reg last_s5;
  reg [1:0] axis_s5;
  reg [AO_PLANE_W-1:0] plane_s5;
  reg [INT_W-1:0] iv_s5;
  reg [INT_W-1:0] iw_s5;
  reg far_s5;
  reg [AO_TOF_VALUE_W-1:0] value_s5;
  reg signed [CPROD_W-1:0] chord_lo_s5;
  reg signed [CPROD_W-1:0] chord_hi_s5;
  reg [ONE_W-1:0] fv_s5;
  reg [ONE_W-1:0] fw_s5;
  reg [ONE_W-1:0] cv_s5;
  reg [ONE_W-1:0] cw_s5;

  wire signed [CPROD_W-1:0] chord_lo = chord_s4 * $signed(
      {{(G_HI_W - G_LO_W + 1) {1'b0}}, interp_s4[G_LO_W-1:0]}
  );
  wire signed [CPROD_W-1:0] chord_hi = chord_s4 * $signed({1'b0, interp_s4[G_LO_W+:G_HI_W]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    tag_s5      <= tag_s4;
    last_s5     <= last_s4;
    axis_s5     <= axis_s4;
    plane_s5    <= plane_s4;
    iv_s5       <= iv_s4;
    iw_s5       <= iw_s4;
    far_s5      <= far_s4;
    value_s5    <= value_s4;
    chord_lo_s5 <= chord_lo;
    chord_hi_s5 <= chord_hi;
    fv_s5       <= fv_s4;
    fw_s5       <= fw_s4;
    cv_s5       <= cv_s4;
    cw_s5       <= cw_s4;
  end

  // -----------------------------------------------------------------------------
  // Stage 6: TOF weight, bounds and bank addresses
  // -----------------------------------------------------------------------------
  reg valid_s6;
  reg [AO_TAG_W-1:0] tag_s6;
  reg last_s6;
  reg [CORNERS-1:0] in_image_s6;
  reg [CORNERS*BANK_W-1:0] bank_s6;
  reg [CORNERS*BANK_AW-1:0] addr_s6;
  reg [AO_TOFW_W-1:0] tofw_s6;
  reg [ONE_W-1:0] fv_s6;
  reg [ONE_W-1:0] fw_s6;
  reg [ONE_W-1:0] cv_s6;
  reg [ONE_W-1:0] cw_s6;

  // Value, both chord pieces and the rounding half in one sum
  wire signed [TSUM_W-1:0] tof_total = $signed(
      {3'b000, value_s5, {AO_TOF_INTERP_W{1'b0}}}
  ) + {{(TSUM_W - CPROD_W - G_LO_W) {chord_hi_s5[CPROD_W-1]}}, chord_hi_s5, {G_LO_W{1'b0}}} +
      {{(TSUM_W - CPROD_W) {chord_lo_s5[CPROD_W-1]}}, chord_lo_s5} + TSUM_HALF;
  wire signed [TSUM_W-AO_TOF_INTERP_W-1:0] tof_sum = tof_total[TSUM_W-1:AO_TOF_INTERP_W];
  reg [AO_TOFW_W-1:0] tof_weight;

  always @(*) begin
    if (!stp_tof_en) begin
      tof_weight = TOF_ONE;
    end else if (far_s5 || tof_sum[TSUM_W-AO_TOF_INTERP_W-1]) begin
      tof_weight = {AO_TOFW_W{1'b0}};
    end else if (tof_sum > TSUM_ONE) begin
      tof_weight = TOF_ONE;
    end else begin
      tof_weight = tof_sum[AO_TOFW_W-1:0];
    end
  end

  reg     [        CORNERS-1:0] in_image;
  reg     [ CORNERS*BANK_W-1:0] bank;
  reg     [CORNERS*BANK_AW-1:0] addr;
  reg     [          CRD_W-1:0] corner_v;
  reg     [          CRD_W-1:0] corner_w;
  reg     [          CRD_W-1:0] size_v;
  reg     [          CRD_W-1:0] size_w;
  reg     [         WORD_W-1:0] coord_x;
  reg     [         WORD_W-1:0] coord_y;
  reg     [         WORD_W-1:0] coord_z;
  reg     [         WORD_W-1:0] bank_sum;
  reg     [         WORD_W-1:0] word;
  integer                       corner;

  always @(*) begin
    case (axis_s5)
      AO_AXIS_X: begin
        size_v = SIZE_Y;
        size_w = SIZE_Z;
      end
      AO_AXIS_Y: begin
        size_v = SIZE_X;
        size_w = SIZE_Z;
      end
      default: begin
        size_v = SIZE_X;
        size_w = SIZE_Y;
      end
    endcase
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      corner_v = {iv_s5[INT_W-1], iv_s5} + ((corner % 2 == 1) ? 1 : 0);
      corner_w = {iw_s5[INT_W-1], iw_s5} + ((corner / 2 == 1) ? 1 : 0);
      in_image[corner] = !corner_v[CRD_W-1] && !corner_w[CRD_W-1] &&
          (corner_v < size_v) && (corner_w < size_w);

      case (axis_s5)
        AO_AXIS_X: begin
          coord_x = {{(WORD_W - AO_PLANE_W) {1'b0}}, plane_s5};
          coord_y = {{(WORD_W - CRD_W) {1'b0}}, corner_v};
          coord_z = {{(WORD_W - CRD_W) {1'b0}}, corner_w};
        end
        AO_AXIS_Y: begin
          coord_x = {{(WORD_W - CRD_W) {1'b0}}, corner_v};
          coord_y = {{(WORD_W - AO_PLANE_W) {1'b0}}, plane_s5};
          coord_z = {{(WORD_W - CRD_W) {1'b0}}, corner_w};
        end
        default: begin
          coord_x = {{(WORD_W - CRD_W) {1'b0}}, corner_v};
          coord_y = {{(WORD_W - CRD_W) {1'b0}}, corner_w};
          coord_z = {{(WORD_W - AO_PLANE_W) {1'b0}}, plane_s5};
        end
      endcase

      bank_sum = coord_x + (coord_y << 1) + (coord_z << 2);
      word = (coord_z << (YW + XW - BANK_W)) + (coord_y << (XW - BANK_W)) + (coord_x >> BANK_W);
      bank[corner*BANK_W+:BANK_W] = bank_sum[BANK_W-1:0];
      addr[corner*BANK_AW+:BANK_AW] = word[BANK_AW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    tag_s6      <= tag_s5;
    last_s6     <= last_s5;
    in_image_s6 <= in_image;
    bank_s6     <= bank;
    addr_s6     <= addr;
    tofw_s6     <= tof_weight;
    fv_s6       <= fv_s5;
    fw_s6       <= fw_s5;
    cv_s6       <= cv_s5;
    cw_s6       <= cw_s5;
  end

  // -----------------------------------------------------------------------------
  // Stage 7: pieces of the TOF weight times cw and fw
  // -----------------------------------------------------------------------------
  reg                       valid_s7;
  reg [       AO_TAG_W-1:0] tag_s7;
  reg                       last_s7;
  reg [        CORNERS-1:0] in_image_s7;
  reg [ CORNERS*BANK_W-1:0] bank_s7;
  reg [CORNERS*BANK_AW-1:0] addr_s7;
  reg [          ONE_W-1:0] fv_s7;
  reg [          ONE_W-1:0] cv_s7;
  reg [         HPLO_W-1:0] near_lo_s7;
  reg [         HPHI_W-1:0] near_hi_s7;
  reg [         HPLO_W-1:0] far_lo_s7;
  reg [         HPHI_W-1:0] far_hi_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always @(posedge clk) begin
    tag_s7      <= tag_s6;
    last_s7     <= last_s6;
    in_image_s7 <= in_image_s6;
    bank_s7     <= bank_s6;
    addr_s7     <= addr_s6;
    fv_s7       <= fv_s6;
    cv_s7       <= cv_s6;
    near_lo_s7  <= cw_s6 * tofw_s6[0+:T_LO_W];
    near_hi_s7  <= cw_s6 * tofw_s6[T_LO_W+:T_HI_W];
    far_lo_s7   <= fw_s6 * tofw_s6[0+:T_LO_W];
    far_hi_s7   <= fw_s6 * tofw_s6[T_LO_W+:T_HI_W];
  end

  // -----------------------------------------------------------------------------
  // Stage 8: rounded halves T0 and T1
  // -----------------------------------------------------------------------------
  reg valid_s8;
  reg [AO_TAG_W-1:0] tag_s8;
  reg last_s8;
  reg [CORNERS-1:0] in_image_s8;
  reg [CORNERS*BANK_W-1:0] bank_s8;
  reg [CORNERS*BANK_AW-1:0] addr_s8;
  reg [ONE_W-1:0] fv_s8;
  reg [ONE_W-1:0] cv_s8;
  reg [AO_HALF_W-1:0] near_s8;
  reg [AO_HALF_W-1:0] far_s8;

  wire [HSUM_W-1:0] near_sum = {{(HSUM_W - HPLO_W) {1'b0}}, near_lo_s7}
      + {near_hi_s7, {T_LO_W{1'b0}}} + HSUM_HALF;
  wire [HSUM_W-1:0] far_sum = {{(HSUM_W - HPLO_W) {1'b0}}, far_lo_s7}
      + {far_hi_s7, {T_LO_W{1'b0}}} + HSUM_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always @(posedge clk) begin
    tag_s8      <= tag_s7;
    last_s8     <= last_s7;
    in_image_s8 <= in_image_s7;
    bank_s8     <= bank_s7;
    addr_s8     <= addr_s7;
    fv_s8       <= fv_s7;
    cv_s8       <= cv_s7;
    near_s8     <= near_sum[HALF_SHIFT+:AO_HALF_W];
    far_s8      <= far_sum[HALF_SHIFT+:AO_HALF_W];
  end

  // -----------------------------------------------------------------------------
  // Stage 9: pieces of the corner weights
  // -----------------------------------------------------------------------------
  reg                          valid_s9;
  reg  [         AO_TAG_W-1:0] tag_s9;
  reg                          last_s9;
  reg  [          CORNERS-1:0] in_image_s9;
  reg  [   CORNERS*BANK_W-1:0] bank_s9;
  reg  [  CORNERS*BANK_AW-1:0] addr_s9;
  reg  [   CORNERS*WPLO_W-1:0] prod_lo_s9;
  reg  [   CORNERS*WPHI_W-1:0] prod_hi_s9;

  // Corner k takes cv or fv by bit 0 and T0 or T1 by bit 1.
  wire [    CORNERS*ONE_W-1:0] corner_frac = {fv_s8, cv_s8, fv_s8, cv_s8};
  wire [CORNERS*AO_HALF_W-1:0] corner_half = {far_s8, far_s8, near_s8, near_s8};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8;
    end
  end

  always @(posedge clk) begin
    tag_s9      <= tag_s8;
    last_s9     <= last_s8;
    in_image_s9 <= in_image_s8;
    bank_s9     <= bank_s8;
    addr_s9     <= addr_s8;
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      prod_lo_s9[corner*WPLO_W+:WPLO_W] <= corner_frac[corner*ONE_W+:ONE_W]
          * corner_half[corner*AO_HALF_W+:H_LO_W];
      prod_hi_s9[corner*WPHI_W+:WPHI_W] <= corner_frac[corner*ONE_W+:ONE_W]
          * corner_half[corner*AO_HALF_W+H_LO_W+:H_HI_W];
    end
  end

  // -----------------------------------------------------------------------------
  // Stage 10: rounded corner weights
  // -----------------------------------------------------------------------------
  reg                           valid_s10;
  reg [           AO_TAG_W-1:0] tag_s10;
  reg                           last_s10;
  reg [            CORNERS-1:0] in_image_s10;
  reg [     CORNERS*BANK_W-1:0] bank_s10;
  reg [    CORNERS*BANK_AW-1:0] addr_s10;
  reg [CORNERS*AO_WEIGHT_W-1:0] weight_s10;

  reg [             WSUM_W-1:0] weight_sum;
  reg [CORNERS*AO_WEIGHT_W-1:0] weight;

  always @(*) begin
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      weight_sum = {{(WSUM_W - WPLO_W) {1'b0}}, prod_lo_s9[corner*WPLO_W+:WPLO_W]}
          + {prod_hi_s9[corner*WPHI_W+:WPHI_W], {H_LO_W{1'b0}}} + WSUM_HALF;
      weight[corner*AO_WEIGHT_W+:AO_WEIGHT_W] = weight_sum[WEIGHT_SHIFT+:AO_WEIGHT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always @(posedge clk) begin
    tag_s10      <= tag_s9;
    last_s10     <= last_s9;
    in_image_s10 <= in_image_s9;
    bank_s10     <= bank_s9;
    addr_s10     <= addr_s9;
    weight_s10   <= weight;
  end

  // -----------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------
  genvar mask_corner;
  generate
    for (mask_corner = 0; mask_corner < CORNERS; mask_corner = mask_corner + 1) begin : g_mask
      assign stp_out_mask[mask_corner] = in_image_s10[mask_corner] &&
          (|weight_s10[mask_corner*AO_WEIGHT_W+:AO_WEIGHT_W]);
    end
  endgenerate

  assign stp_out_valid = valid_s10;
  assign stp_out_tag = tag_s10;
  assign stp_out_last = last_s10;
  assign stp_out_bank = bank_s10;
  assign stp_out_addr = addr_s10;
  assign stp_out_weight = weight_s10;
  assign stp_busy = stp_active || valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5 ||
      valid_s6 || valid_s7 || valid_s8 || valid_s9 || valid_s10;

  // Fraction bits below each rounding point are dropped on purpose.
  wire unused_low_bits = &{1'b0, stp_pos_v[FRAC_LSB-1:0], stp_pos_w[FRAC_LSB-1:0],
                           arg_abs[TOF_G_LSB-1:0], tof_total[AO_TOF_INTERP_W-1:0], near_sum,
                           far_sum, weight_sum, bank_sum, word};

endmodule
