// =============================================================================
// ao_motion_intersect.v : moved line against cylinder and field of view
// =============================================================================
module ao_motion_intersect (
    clk,
    rst_n,
    end_valid,
    end_marker,
    end_word,
    end_a_x,
    end_a_y,
    end_a_z,
    end_b_x,
    end_b_y,
    end_b_z,
    end_length_sq,
    reg_radius,
    reg_fov_radius,
    reg_tof_bin_width,
    int_valid,
    int_marker,
    int_miss,
    int_word,
    int_p1_x,
    int_p1_y,
    int_p1_z,
    int_p2_x,
    int_p2_y,
    int_p2_z,
    int_offset
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer PASS_LSB = AO_MW_SEQ_MSB + 1;
  localparam integer POS_W = AO_MC_POS_W;
  localparam integer SUM_W = AO_MC_SUM_W;
  localparam integer A_SHIFT = 2 * AO_MC_POS_FRAC - AO_MC_QUAD_FRAC;
  localparam integer H_SHIFT = A_SHIFT + 1;
  localparam integer C_SHIFT = A_SHIFT + 2;
  localparam integer A_W = AO_MC_A_W;
  localparam integer H_W = AO_MC_H_W;
  localparam integer C_W = AO_MC_C_W;
  localparam integer ROOT_W = AO_MC_ROOT_W;
  localparam integer U_W = AO_MC_U_W;
  localparam integer Y_W = AO_MC_RECIP_Y_W;
  localparam integer EXP_W = AO_MC_RECIP_EXP_W;
  localparam integer LENGTH_W = AO_MC_LENGTH_W;
  localparam integer OFFSET_W = AO_MC_OFFSET_W;
  localparam integer RADIUS_W = AO_MC_RADIUS_W;
  localparam integer QUAD_W = 2 * SUM_W + 1;
  localparam integer DISC_W = 2 * H_W + 1;
  localparam integer ROOT_IN_W = DISC_W - 2;
  localparam integer RADIUS_SQ_W = 2 * (RADIUS_W + 1);
  localparam integer RATIO_W = H_W + Y_W + 2;
  localparam integer RATIO_SHIFT = AO_MC_SEED_FRAC - AO_MC_U_FRAC;
  localparam integer RATIO_TOP = RATIO_W - RATIO_SHIFT - 20;
  localparam integer U_SUM_W = U_W + 2;
  localparam integer POINT_W = U_W + SUM_W + 1;
  localparam integer POINT_TOP = POINT_W - AO_MC_U_FRAC;
  localparam integer SHIFT_W = LENGTH_W + 1 + U_W + 1;
  localparam integer SHIFT_TOP = SHIFT_W - AO_MC_U_FRAC;
  localparam integer TOFW_W = AO_MC_TOF_W + AO_MC_BIN_WIDTH_W + 1;
  localparam integer OFFSET_SUM_W = SHIFT_TOP + 1;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  localparam integer ML = AO_MC_MUL_LATENCY;
  localparam integer FIRST = AO_MC_ENDPOINT_LATENCY;
  localparam integer LAST = FIRST + AO_MC_INTERSECT_LATENCY;
  localparam integer LINE_STAGE = FIRST + 1;
  localparam integer QUAD_STAGE = LINE_STAGE + ML;
  localparam integer DISC_STAGE = QUAD_STAGE + ML;
  localparam integer ROOT_IN_STAGE = DISC_STAGE + 1;
  localparam integer ROOT_STAGE = ROOT_IN_STAGE + AO_MC_SQRT_LATENCY;
  localparam integer RECIP_STAGE = QUAD_STAGE + AO_MC_RECIP_LATENCY;
  localparam integer V_STAGE = RECIP_STAGE + ML + 1;
  localparam integer LENGTH_STAGE = FIRST + AO_MC_SQRT_LATENCY;
  localparam integer SHIFT_STAGE = LENGTH_STAGE + ML;
  localparam integer OFFSET_STAGE = SHIFT_STAGE + 1;
  localparam integer TOFW_STAGE = FIRST + ML;
  localparam integer W_STAGE = ROOT_STAGE + ML + 1;
  localparam integer U_STAGE = W_STAGE + 1;
  localparam integer POINT_STAGE = U_STAGE + ML + 1;

  localparam [QUAD_W-1:0] HALF_A = {{(QUAD_W - A_SHIFT) {1'b0}}, 1'b1, {(A_SHIFT - 1) {1'b0}}};
  localparam [QUAD_W-1:0] HALF_H = {{(QUAD_W - H_SHIFT) {1'b0}}, 1'b1, {(H_SHIFT - 1) {1'b0}}};
  localparam [QUAD_W-1:0] HALF_C = {{(QUAD_W - C_SHIFT) {1'b0}}, 1'b1, {(C_SHIFT - 1) {1'b0}}};
  localparam [A_W-1:0] A_MIN = AO_MC_A_MIN[A_W-1:0];
  localparam [SHIFT_W-1:0] HALF_SHIFT = {
    {(SHIFT_W - AO_MC_U_FRAC) {1'b0}}, 1'b1, {(AO_MC_U_FRAC - 1) {1'b0}}
  };
  localparam [EXP_W:0] RATIO_SHIFT_BITS = RATIO_SHIFT[EXP_W:0];
  localparam [EXP_W:0] HALF_RATIO = RATIO_SHIFT_BITS - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire end_valid;
  input wire end_marker;
  input wire [AO_MC_PASS_W-1:0] end_word;
  input wire [POS_W-1:0] end_a_x;
  input wire [POS_W-1:0] end_a_y;
  input wire [POS_W-1:0] end_a_z;
  input wire [POS_W-1:0] end_b_x;
  input wire [POS_W-1:0] end_b_y;
  input wire [POS_W-1:0] end_b_z;
  input wire [AO_MC_LENGTH_SQ_W-1:0] end_length_sq;
  input wire [RADIUS_W-1:0] reg_radius;
  input wire [RADIUS_W-1:0] reg_fov_radius;
  input wire [AO_MC_BIN_WIDTH_W-1:0] reg_tof_bin_width;
  output wire int_valid;
  output wire int_marker;
  output wire int_miss;
  output wire [AO_MC_PASS_W-1:0] int_word;
  output wire [POS_W-1:0] int_p1_x;
  output wire [POS_W-1:0] int_p1_y;
  output wire [POS_W-1:0] int_p1_z;
  output wire [POS_W-1:0] int_p2_x;
  output wire [POS_W-1:0] int_p2_y;
  output wire [POS_W-1:0] int_p2_z;
  output wire [OFFSET_W-1:0] int_offset;

  // ===========================================================================
  // Slot control, stages 31 to 62
  // ===========================================================================
  reg [LAST:FIRST+1] int_valid_s;
  reg [LAST:FIRST+1] int_marker_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s  <= {AO_MC_INTERSECT_LATENCY{1'b0}};
      int_marker_s <= {AO_MC_INTERSECT_LATENCY{1'b0}};
    end else begin
      int_valid_s  <= {int_valid_s[LAST-1:FIRST+1], end_valid};
      int_marker_s <= {int_marker_s[LAST-1:FIRST+1], end_marker};
    end
  end

  ao_motion_delay #(
      .WIDTH(AO_MC_PASS_W),
      .DEPTH(AO_MC_INTERSECT_LATENCY)
  ) u_word_delay (
      .clk    (clk),
      .dly_in (end_word),
      .dly_out(int_word)
  );

  assign int_valid  = int_valid_s[LAST];
  assign int_marker = int_marker_s[LAST];

  // ===========================================================================
  // Cylinder terms 2^25 - 4 R^2 and 2^25 - 4 F^2, from the registers
  // ===========================================================================
  // RADIUS and FOV_RADIUS change only while the block is idle, so the three
  // stages settle long before the first word needs them.
  wire [RADIUS_SQ_W-1:0] int_radius_sq;
  wire [RADIUS_SQ_W-1:0] int_fov_sq;
  reg  [     QUAD_W-1:0] int_radius_term;
  reg  [     QUAD_W-1:0] int_fov_term;

  ao_motion_mul #(
      .A_W   (RADIUS_W + 1),
      .B_W   (RADIUS_W + 1),
      .P_W   (RADIUS_SQ_W),
      .SQUARE(1)
  ) u_radius_sq (
      .clk       (clk),
      .mul_a     ({1'b0, reg_radius}),
      .mul_b     ({1'b0, reg_radius}),
      .mul_addend({RADIUS_SQ_W{1'b0}}),
      .mul_sum   (int_radius_sq)
  );

  ao_motion_mul #(
      .A_W   (RADIUS_W + 1),
      .B_W   (RADIUS_W + 1),
      .P_W   (RADIUS_SQ_W),
      .SQUARE(1)
  ) u_fov_sq (
      .clk       (clk),
      .mul_a     ({1'b0, reg_fov_radius}),
      .mul_b     ({1'b0, reg_fov_radius}),
      .mul_addend({RADIUS_SQ_W{1'b0}}),
      .mul_sum   (int_fov_sq)
  );

  always @(posedge clk) begin
    int_radius_term <= HALF_C - {{(QUAD_W - RADIUS_SQ_W - 2) {1'b0}}, int_radius_sq, 2'b00};
    int_fov_term    <= HALF_C - {{(QUAD_W - RADIUS_SQ_W - 2) {1'b0}}, int_fov_sq, 2'b00};
  end

  // ===========================================================================
  // Stage 31: S = A' + B' and d = B' - A'
  // ===========================================================================
  reg  [SUM_W-1:0] int_sx_s31;
  reg  [SUM_W-1:0] int_sy_s31;
  reg  [SUM_W-1:0] int_sz_s31;
  reg  [SUM_W-1:0] int_dx_s31;
  reg  [SUM_W-1:0] int_dy_s31;
  reg  [SUM_W-1:0] int_dz_s31;

  wire [SUM_W-1:0] int_ax = {end_a_x[POS_W-1], end_a_x};
  wire [SUM_W-1:0] int_ay = {end_a_y[POS_W-1], end_a_y};
  wire [SUM_W-1:0] int_az = {end_a_z[POS_W-1], end_a_z};
  wire [SUM_W-1:0] int_bx = {end_b_x[POS_W-1], end_b_x};
  wire [SUM_W-1:0] int_by = {end_b_y[POS_W-1], end_b_y};
  wire [SUM_W-1:0] int_bz = {end_b_z[POS_W-1], end_b_z};

  always @(posedge clk) begin
    int_sx_s31 <= int_bx + int_ax;
    int_sy_s31 <= int_by + int_ay;
    int_sz_s31 <= int_bz + int_az;
    int_dx_s31 <= int_bx - int_ax;
    int_dy_s31 <= int_by - int_ay;
    int_dz_s31 <= int_bz - int_az;
  end

  // ===========================================================================
  // Stages 32 to 33: a, h, c and cF
  // ===========================================================================
  wire [QUAD_W-1:0] int_a_sum_s33;
  wire [QUAD_W-1:0] int_h_sum_s33;
  wire [QUAD_W-1:0] int_c_sum_s33;
  wire [QUAD_W-1:0] int_cf_sum_s33;

  ao_motion_mul #(
      .A_W   (SUM_W),
      .B_W   (SUM_W),
      .P_W   (QUAD_W),
      .TERMS (2),
      .SQUARE(1)
  ) u_a (
      .clk       (clk),
      .mul_a     ({int_dy_s31, int_dx_s31}),
      .mul_b     ({int_dy_s31, int_dx_s31}),
      .mul_addend(HALF_A),
      .mul_sum   (int_a_sum_s33)
  );

  ao_motion_mul #(
      .A_W  (SUM_W),
      .B_W  (SUM_W),
      .P_W  (QUAD_W),
      .TERMS(2)
  ) u_h (
      .clk       (clk),
      .mul_a     ({int_sy_s31, int_sx_s31}),
      .mul_b     ({int_dy_s31, int_dx_s31}),
      .mul_addend(HALF_H),
      .mul_sum   (int_h_sum_s33)
  );

  ao_motion_mul #(
      .A_W   (SUM_W),
      .B_W   (SUM_W),
      .P_W   (QUAD_W),
      .TERMS (2),
      .SQUARE(1)
  ) u_c (
      .clk       (clk),
      .mul_a     ({int_sy_s31, int_sx_s31}),
      .mul_b     ({int_sy_s31, int_sx_s31}),
      .mul_addend(int_radius_term),
      .mul_sum   (int_c_sum_s33)
  );

  ao_motion_mul #(
      .A_W   (SUM_W),
      .B_W   (SUM_W),
      .P_W   (QUAD_W),
      .TERMS (2),
      .SQUARE(1)
  ) u_cf (
      .clk       (clk),
      .mul_a     ({int_sy_s31, int_sx_s31}),
      .mul_b     ({int_sy_s31, int_sx_s31}),
      .mul_addend(int_fov_term),
      .mul_sum   (int_cf_sum_s33)
  );

  wire [      A_W-1:0] int_a_s33 = int_a_sum_s33[A_SHIFT+:A_W];
  wire [      H_W-1:0] int_h_s33 = int_h_sum_s33[H_SHIFT+:H_W];
  wire [      C_W-1:0] int_c_s33 = int_c_sum_s33[C_SHIFT+:C_W];
  wire [      C_W-1:0] int_cf_s33 = int_cf_sum_s33[C_SHIFT+:C_W];

  // ===========================================================================
  // Stages 34 to 36: D = h^2 - a c, G = h^2 - a cF and the MISS test
  // ===========================================================================
  wire [   DISC_W-1:0] int_disc_s35;
  wire [   DISC_W-1:0] int_guard_s35;
  wire [      A_W-1:0] int_a_s35;
  reg                  int_miss_s36;
  reg  [ROOT_IN_W-1:0] int_disc_s36;

  ao_motion_mul #(
      .A_W   (H_W),
      .B_W   (H_W),
      .P_W   (DISC_W),
      .TERMS (2),
      .NEGATE(2)
  ) u_disc (
      .clk       (clk),
      .mul_a     ({1'b0, int_a_s33, int_h_s33}),
      .mul_b     ({int_c_s33, int_h_s33}),
      .mul_addend({DISC_W{1'b0}}),
      .mul_sum   (int_disc_s35)
  );

  ao_motion_mul #(
      .A_W   (H_W),
      .B_W   (H_W),
      .P_W   (DISC_W),
      .TERMS (2),
      .NEGATE(2)
  ) u_guard (
      .clk       (clk),
      .mul_a     ({1'b0, int_a_s33, int_h_s33}),
      .mul_b     ({int_cf_s33, int_h_s33}),
      .mul_addend({DISC_W{1'b0}}),
      .mul_sum   (int_guard_s35)
  );

  ao_motion_delay #(
      .WIDTH(A_W),
      .DEPTH(ML)
  ) u_a_delay (
      .clk    (clk),
      .dly_in (int_a_s33),
      .dly_out(int_a_s35)
  );

  // A line that misses feeds a zero to the square root, so nothing
  // downstream depends on the value of a negative discriminant.
  wire int_disc_positive = !int_disc_s35[DISC_W-1] && (|int_disc_s35[DISC_W-2:0]);
  wire int_line_miss = (int_a_s35 < A_MIN) || int_guard_s35[DISC_W-1] || !int_disc_positive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_miss_s36 <= 1'b0;
    end else begin
      int_miss_s36 <= int_line_miss && int_valid_s[DISC_STAGE] && !int_marker_s[DISC_STAGE];
    end
  end

  always @(posedge clk) begin
    int_disc_s36 <= int_disc_positive ? int_disc_s35[ROOT_IN_W-1:0] : {ROOT_IN_W{1'b0}};
  end

  // ===========================================================================
  // Stages 37 to 54: sqrt(D), and L = sqrt(L^2) from stage 31
  // ===========================================================================
  wire [  ROOT_W-1:0] int_root_s54;
  wire [LENGTH_W-1:0] int_length_s48;

  ao_motion_sqrt #(
      .IN_W (ROOT_IN_W),
      .OUT_W(ROOT_W)
  ) u_root (
      .clk     (clk),
      .sqr_in  (int_disc_s36),
      .sqr_root(int_root_s54)
  );

  ao_motion_sqrt #(
      .IN_W (AO_MC_LENGTH_SQ_W),
      .OUT_W(LENGTH_W)
  ) u_length (
      .clk     (clk),
      .sqr_in  (end_length_sq),
      .sqr_root(int_length_s48)
  );

  // ===========================================================================
  // Stages 34 to 44: 1 / a = y 2^-(31 + p)
  // ===========================================================================
  wire [  Y_W-1:0] int_y_s44;
  wire [EXP_W-1:0] int_p_s44;

  ao_motion_recip #(
      .IN_W(A_W)
  ) u_recip (
      .clk   (clk),
      .rcp_in(int_a_s33),
      .rcp_y (int_y_s44),
      .rcp_p (int_p_s44)
  );

  // ===========================================================================
  // Stages 45 to 47: v = h / a, and stages 55 to 57: w = sqrt(D) / a
  // ===========================================================================
  // Both quotients round at bit 7 + p, so the rounding constant 2^(6 + p)
  // joins the product and one variable shift follows.
  wire [H_W-1:0] int_h_s44;
  wire [RATIO_W-1:0] int_v_sum_s46;
  wire [EXP_W-1:0] int_p_s46;
  wire [Y_W-1:0] int_y_s54;
  wire [EXP_W-1:0] int_p_s54;
  wire [RATIO_W-1:0] int_w_sum_s56;
  wire [EXP_W-1:0] int_p_s56;
  wire [U_W-1:0] int_v_sat;
  wire [U_W-1:0] int_w_sat;
  reg [U_W-1:0] int_v_s47;
  reg [U_W-1:0] int_w_s57;

  wire [RATIO_W-1:0] int_v_half = {{(RATIO_W - 1) {1'b0}}, 1'b1} << ({1'b0, int_p_s44} + HALF_RATIO);
  wire [RATIO_W-1:0] int_w_half = {{(RATIO_W - 1) {1'b0}}, 1'b1} << ({1'b0, int_p_s54} + HALF_RATIO);
  wire signed [RATIO_W-1:0] int_v_sum_signed = int_v_sum_s46;
  wire signed [RATIO_W-1:0] int_w_sum_signed = int_w_sum_s56;
  wire [RATIO_W-1:0] int_v_shifted = int_v_sum_signed >>> ({1'b0, int_p_s46} + RATIO_SHIFT_BITS);
  wire [RATIO_W-1:0] int_w_shifted = int_w_sum_signed >>> ({1'b0, int_p_s56} + RATIO_SHIFT_BITS);

  ao_motion_delay #(
      .WIDTH(H_W),
      .DEPTH(RECIP_STAGE - QUAD_STAGE)
  ) u_h_delay (
      .clk    (clk),
      .dly_in (int_h_s33),
      .dly_out(int_h_s44)
  );

  ao_motion_mul #(
      .A_W(H_W),
      .B_W(Y_W + 1),
      .P_W(RATIO_W)
  ) u_v (
      .clk       (clk),
      .mul_a     (int_h_s44),
      .mul_b     ({1'b0, int_y_s44}),
      .mul_addend(int_v_half),
      .mul_sum   (int_v_sum_s46)
  );

  ao_motion_delay #(
      .WIDTH(EXP_W),
      .DEPTH(ML)
  ) u_p_v_delay (
      .clk    (clk),
      .dly_in (int_p_s44),
      .dly_out(int_p_s46)
  );

  ao_motion_sat #(
      .IN_W (RATIO_TOP),
      .OUT_W(U_W)
  ) u_v_sat (
      .sat_in (int_v_shifted[RATIO_TOP-1:0]),
      .sat_out(int_v_sat)
  );

  ao_motion_delay #(
      .WIDTH(Y_W + EXP_W),
      .DEPTH(ROOT_STAGE - RECIP_STAGE)
  ) u_y_delay (
      .clk    (clk),
      .dly_in ({int_y_s44, int_p_s44}),
      .dly_out({int_y_s54, int_p_s54})
  );

  ao_motion_mul #(
      .A_W(ROOT_W + 1),
      .B_W(Y_W + 1),
      .P_W(RATIO_W)
  ) u_w (
      .clk       (clk),
      .mul_a     ({1'b0, int_root_s54}),
      .mul_b     ({1'b0, int_y_s54}),
      .mul_addend(int_w_half),
      .mul_sum   (int_w_sum_s56)
  );

  ao_motion_delay #(
      .WIDTH(EXP_W),
      .DEPTH(ML)
  ) u_p_w_delay (
      .clk    (clk),
      .dly_in (int_p_s54),
      .dly_out(int_p_s56)
  );

  ao_motion_sat #(
      .IN_W (RATIO_TOP),
      .OUT_W(U_W)
  ) u_w_sat (
      .sat_in (int_w_shifted[RATIO_TOP-1:0]),
      .sat_out(int_w_sat)
  );

  always @(posedge clk) begin
    int_v_s47 <= int_v_sat;
    int_w_s57 <= int_w_sat;
  end

  // ===========================================================================
  // Stage 58: u1 = -v - w and u2 = w - v
  // ===========================================================================
  wire [    U_W-1:0] int_v_s57;
  wire [U_SUM_W-1:0] int_v_wide = {{2{int_v_s57[U_W-1]}}, int_v_s57};
  wire [U_SUM_W-1:0] int_w_wide = {{2{int_w_s57[U_W-1]}}, int_w_s57};
  wire [U_SUM_W-1:0] int_u1_sum = {U_SUM_W{1'b0}} - int_v_wide - int_w_wide;
  wire [U_SUM_W-1:0] int_u2_sum = int_w_wide - int_v_wide;
  wire [    U_W-1:0] int_u1_sat;
  wire [    U_W-1:0] int_u2_sat;
  reg  [    U_W-1:0] int_u1_s58;
  reg  [    U_W-1:0] int_u2_s58;

  ao_motion_delay #(
      .WIDTH(U_W),
      .DEPTH(W_STAGE - V_STAGE)
  ) u_v_delay (
      .clk    (clk),
      .dly_in (int_v_s47),
      .dly_out(int_v_s57)
  );

  ao_motion_sat #(
      .IN_W (U_SUM_W),
      .OUT_W(U_W)
  ) u_u1_sat (
      .sat_in (int_u1_sum),
      .sat_out(int_u1_sat)
  );

  ao_motion_sat #(
      .IN_W (U_SUM_W),
      .OUT_W(U_W)
  ) u_u2_sat (
      .sat_in (int_u2_sum),
      .sat_out(int_u2_sat)
  );

  always @(posedge clk) begin
    int_u1_s58 <= int_u1_sat;
    int_u2_s58 <= int_u2_sat;
  end

  // ===========================================================================
  // Stages 59 to 61: P1 = C + u1 d and P2 = C + u2 d
  // ===========================================================================
  wire [6*SUM_W-1:0] int_line_s58;
  wire [6*POS_W-1:0] int_point_s61;

  ao_motion_delay #(
      .WIDTH(6 * SUM_W),
      .DEPTH(U_STAGE - LINE_STAGE)
  ) u_line_delay (
      .clk    (clk),
      .dly_in ({int_dz_s31, int_dy_s31, int_dx_s31, int_sz_s31, int_sy_s31, int_sx_s31}),
      .dly_out(int_line_s58)
  );

  genvar point;
  genvar axis;
  generate
    for (point = 0; point < 2; point = point + 1) begin : g_point
      wire [U_W-1:0] u = (point == 0) ? int_u1_s58 : int_u2_s58;

      for (axis = 0; axis < 3; axis = axis + 1) begin : g_axis
        wire [SUM_W-1:0] s = int_line_s58[axis*SUM_W+:SUM_W];
        wire [SUM_W-1:0] d = int_line_s58[(3+axis)*SUM_W+:SUM_W];
        wire [SUM_W:0] s_half = {s[SUM_W-1], s} + 1'b1;
        wire [POINT_W-1:0] centre = {
          {(POINT_W - SUM_W - AO_MC_U_FRAC) {s_half[SUM_W]}}, s_half, {(AO_MC_U_FRAC - 1) {1'b0}}
        };
        wire [POINT_W-1:0] sum_s60;
        wire signed [POINT_W-1:0] sum_signed = sum_s60;
        wire [POINT_W-1:0] shifted = sum_signed >>> AO_MC_U_FRAC;
        wire [POS_W-1:0] sat;
        reg [POS_W-1:0] point_s61;

        ao_motion_mul #(
            .A_W(U_W),
            .B_W(SUM_W),
            .P_W(POINT_W)
        ) u_point (
            .clk       (clk),
            .mul_a     (u),
            .mul_b     (d),
            .mul_addend(centre),
            .mul_sum   (sum_s60)
        );

        ao_motion_sat #(
            .IN_W (POINT_TOP),
            .OUT_W(POS_W)
        ) u_sat (
            .sat_in (shifted[POINT_TOP-1:0]),
            .sat_out(sat)
        );

        always @(posedge clk) begin
          point_s61 <= sat;
        end

        assign int_point_s61[(3*point+axis)*POS_W+:POS_W] = point_s61;
      end
    end
  endgenerate

  // ===========================================================================
  // Stages 31 to 51: TOF offset tof TOF_BIN_WIDTH + L h / a
  // ===========================================================================
  wire [AO_MC_TOF_W-1:0] int_tof = end_word[AO_MW_TOF_LSB-PASS_LSB+:AO_MC_TOF_W];
  wire [TOFW_W-1:0] int_tofw_s32;
  wire [TOFW_W-1:0] int_tofw_s50;
  wire [U_W-1:0] int_v_s48;
  wire [SHIFT_W-1:0] int_shift_sum_s50;
  wire signed [SHIFT_W-1:0] int_shift_signed = int_shift_sum_s50;
  wire [SHIFT_W-1:0] int_shift_s50 = int_shift_signed >>> AO_MC_U_FRAC;
  wire [OFFSET_SUM_W-1:0] int_offset_sum = {
    {(OFFSET_SUM_W - TOFW_W) {int_tofw_s50[TOFW_W-1]}}, int_tofw_s50
  } + {int_shift_s50[SHIFT_TOP-1], int_shift_s50[SHIFT_TOP-1:0]};
  wire [OFFSET_W-1:0] int_offset_sat;
  reg [OFFSET_W-1:0] int_offset_s51;
  wire [OFFSET_W-1:0] int_offset_s61;

  ao_motion_mul #(
      .A_W(AO_MC_TOF_W),
      .B_W(AO_MC_BIN_WIDTH_W + 1),
      .P_W(TOFW_W)
  ) u_tofw (
      .clk       (clk),
      .mul_a     (int_tof),
      .mul_b     ({1'b0, reg_tof_bin_width}),
      .mul_addend({TOFW_W{1'b0}}),
      .mul_sum   (int_tofw_s32)
  );

  ao_motion_delay #(
      .WIDTH(TOFW_W),
      .DEPTH(SHIFT_STAGE - TOFW_STAGE)
  ) u_tofw_delay (
      .clk    (clk),
      .dly_in (int_tofw_s32),
      .dly_out(int_tofw_s50)
  );

  ao_motion_delay #(
      .WIDTH(U_W),
      .DEPTH(LENGTH_STAGE - V_STAGE)
  ) u_v_length_delay (
      .clk    (clk),
      .dly_in (int_v_s47),
      .dly_out(int_v_s48)
  );

  ao_motion_mul #(
      .A_W(LENGTH_W + 1),
      .B_W(U_W),
      .P_W(SHIFT_W)
  ) u_shift (
      .clk       (clk),
      .mul_a     ({1'b0, int_length_s48}),
      .mul_b     (int_v_s48),
      .mul_addend(HALF_SHIFT),
      .mul_sum   (int_shift_sum_s50)
  );

  ao_motion_sat #(
      .IN_W (OFFSET_SUM_W),
      .OUT_W(OFFSET_W)
  ) u_offset_sat (
      .sat_in (int_offset_sum),
      .sat_out(int_offset_sat)
  );

  always @(posedge clk) begin
    int_offset_s51 <= int_offset_sat;
  end

  ao_motion_delay #(
      .WIDTH(OFFSET_W),
      .DEPTH(POINT_STAGE - OFFSET_STAGE)
  ) u_offset_delay (
      .clk    (clk),
      .dly_in (int_offset_s51),
      .dly_out(int_offset_s61)
  );

  // ===========================================================================
  // Stage 62: output
  // ===========================================================================
  // Markers and lines that miss leave with zero endpoints and offset.
  wire                               int_miss_s61;
  reg                                int_miss_s62;
  reg  [                6*POS_W-1:0] int_point_s62;
  reg  [               OFFSET_W-1:0] int_offset_s62;
  wire                               int_blank = int_miss_s61 || int_marker_s[LAST-1];

  reg  [POINT_STAGE:ROOT_IN_STAGE+1] int_miss_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_miss_s   <= {(POINT_STAGE - ROOT_IN_STAGE) {1'b0}};
      int_miss_s62 <= 1'b0;
    end else begin
      int_miss_s   <= {int_miss_s[POINT_STAGE-1:ROOT_IN_STAGE+1], int_miss_s36};
      int_miss_s62 <= int_miss_s61;
    end
  end

  assign int_miss_s61 = int_miss_s[POINT_STAGE];

  always @(posedge clk) begin
    int_point_s62  <= int_blank ? {(6 * POS_W) {1'b0}} : int_point_s61;
    int_offset_s62 <= int_blank ? {OFFSET_W{1'b0}} : int_offset_s61;
  end

  assign int_miss   = int_miss_s62;
  assign int_p1_x   = int_point_s62[0*POS_W+:POS_W];
  assign int_p1_y   = int_point_s62[1*POS_W+:POS_W];
  assign int_p1_z   = int_point_s62[2*POS_W+:POS_W];
  assign int_p2_x   = int_point_s62[3*POS_W+:POS_W];
  assign int_p2_y   = int_point_s62[4*POS_W+:POS_W];
  assign int_p2_z   = int_point_s62[5*POS_W+:POS_W];
  assign int_offset = int_offset_s62;

endmodule
