// =============================================================================
// ao_setup_clip.v : slopes and field-of-view clip
// =============================================================================
module ao_setup_clip (
    clk,
    clp_xv_s16,
    clp_xw_s16,
    clp_va_s16,
    clp_wa_s16,
    clp_nv_s16,
    clp_nw_s16,
    clp_rdu_mant_s16,
    clp_rdu_exp_s16,
    clp_kv_mant_s18,
    clp_kv_exp_s18,
    clp_kw_mant_s18,
    clp_kw_exp_s18,
    clp_ua_s22,
    clp_flip_v_s22,
    clp_flip_w_s22,
    clp_zero_v_s24,
    clp_zero_w_s24,
    clp_nu_last_s26,
    clp_sve_s20,
    clp_swe_s20,
    clp_sv_s20,
    clp_sw_s20,
    clp_fov_lo_s27,
    clp_fov_hi_s27
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer CW = AO_COORD_W;
  localparam integer DW = AO_COORD_W + 1;
  localparam integer MW = AO_MANT_W;
  localparam integer EW = AO_EXP_W;
  localparam integer FW = AO_COORD_FRAC;
  localparam integer PW = AO_PLANE_W;
  localparam integer BW = 24;
  localparam integer SHIFT_W = 64;
  localparam integer XC_W = DW + 1;
  localparam integer SLOPE_PROD_W = XC_W + MW + 1;
  localparam integer CLIP_X_W = CW + 1;
  localparam integer CLIP_PROD_W = CLIP_X_W + MW + 1;
  localparam integer CROSS_W = AO_COORD_W + 2;
  localparam integer CLIP_LIMIT_W = AO_COORD_W;
  localparam integer PLANE_BITS_W = CROSS_W - FW;

  localparam integer SLOPE_BIAS_INT = AO_SLOPE_EST_FRAC;
  localparam integer COARSE_SHIFT = AO_SLOPE_EST_FRAC - 24;
  localparam [EW-1:0] SLOPE_BIAS = SLOPE_BIAS_INT[EW-1:0];
  localparam integer NEAR_EDGE_INT = -(1 << FW);
  localparam [CLIP_X_W-1:0] NEAR_EDGE = NEAR_EDGE_INT[CLIP_X_W-1:0];
  localparam integer BOUND_LOW_INT = -(1 << (BW - 2));
  localparam integer BOUND_HIGH_INT = 1 << (BW - 2);
  localparam [BW-1:0] BOUND_LOW = BOUND_LOW_INT[BW-1:0];
  localparam [BW-1:0] BOUND_HIGH = BOUND_HIGH_INT[BW-1:0];
  localparam [BW-1:0] BW_ONE = {{(BW - 1) {1'b0}}, 1'b1};
  // r saturates at 2^12 voxels, past the far side of the image from any
  // coordinate the tables hold (2^11 voxels plus the largest dimension)
  localparam signed [SHIFT_W-1:0] CLIP_MIN = -(64'sd1 <<< CLIP_LIMIT_W);
  localparam signed [SHIFT_W-1:0] CLIP_MAX = (64'sd1 <<< CLIP_LIMIT_W) - 64'sd1;

  input clk;
  input [XC_W-1:0] clp_xv_s16;
  input [XC_W-1:0] clp_xw_s16;
  input [CW-1:0] clp_va_s16;
  input [CW-1:0] clp_wa_s16;
  input [PW-1:0] clp_nv_s16;
  input [PW-1:0] clp_nw_s16;
  input [MW-1:0] clp_rdu_mant_s16;
  input [EW-1:0] clp_rdu_exp_s16;
  input [MW-1:0] clp_kv_mant_s18;
  input [EW-1:0] clp_kv_exp_s18;
  input [MW-1:0] clp_kw_mant_s18;
  input [EW-1:0] clp_kw_exp_s18;
  input [CW-1:0] clp_ua_s22;
  input clp_flip_v_s22;
  input clp_flip_w_s22;
  input clp_zero_v_s24;
  input clp_zero_w_s24;
  input [PW-1:0] clp_nu_last_s26;
  output [AO_SLOPE_FINE_W-1:0] clp_sve_s20;
  output [AO_SLOPE_FINE_W-1:0] clp_swe_s20;
  output [AO_SLOPE_COARSE_W-1:0] clp_sv_s20;
  output [AO_SLOPE_COARSE_W-1:0] clp_sw_s20;
  output [BW-1:0] clp_fov_lo_s27;
  output [BW-1:0] clp_fov_hi_s27;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Left for amount >= 0, floor right otherwise. The callers' amounts never
  // exceed 17 on the left (a K of at most 2^26, an estimate of at most 2^41),
  // so five amount bits keep the shift exact.
  function automatic signed [SHIFT_W-1:0] scale_shift;
    input signed [SHIFT_W-1:0] value;
    input signed [EW-1:0] amount;
    reg [EW-1:0] right;
    begin
      right = -amount;
      if (!amount[EW-1]) begin
        scale_shift = value <<< amount[4:0];
      end else if (right > 10'd63) begin
        scale_shift = value >>> 63;
      end else begin
        scale_shift = value >>> right[5:0];
      end
    end
  endfunction

  function automatic signed [BW-1:0] bound_max;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_max = (first > second) ? first : second;
    end
  endfunction

  function automatic signed [BW-1:0] bound_min;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_min = (first < second) ? first : second;
    end
  endfunction

  // Saturate r, apply the direction and add ua
  function automatic signed [CROSS_W-1:0] plane_cross;
    input signed [SHIFT_W-1:0] value;
    input flip;
    input signed [CW-1:0] origin;
    reg signed [CROSS_W-1:0] offset;
    reg signed [CROSS_W-1:0] origin_wide;
    begin
      if (value < CLIP_MIN) offset = CLIP_MIN[CROSS_W-1:0];
      else if (value > CLIP_MAX) offset = CLIP_MAX[CROSS_W-1:0];
      else offset = value[CROSS_W-1:0];
      origin_wide = {{(CROSS_W - CW) {origin[CW-1]}}, origin};
      plane_cross = flip ? (origin_wide - offset) : (origin_wide + offset);
    end
  endfunction

  // Planes below a crossing, widened to the bound width
  function automatic signed [BW-1:0] plane_floor;
    input signed [CROSS_W-1:0] crossing;
    begin
      plane_floor = {{(BW - PLANE_BITS_W) {crossing[CROSS_W-1]}}, crossing[CROSS_W-1:FW]};
    end
  endfunction

  // ===========================================================================
  // Stages 17 to 20: slope estimates, Q.40 and Q.24
  // ===========================================================================
  wire [SLOPE_PROD_W-1:0] sv_prod_s19;
  wire [SLOPE_PROD_W-1:0] sw_prod_s19;

  ao_setup_mul #(
      .A_W(XC_W),
      .B_W(MW + 1)
  ) u_mul_sv (
      .clk        (clk),
      .mul_a      (clp_xv_s16),
      .mul_b      ({1'b0, clp_rdu_mant_s16}),
      .mul_product(sv_prod_s19)
  );

  ao_setup_mul #(
      .A_W(XC_W),
      .B_W(MW + 1)
  ) u_mul_sw (
      .clk        (clk),
      .mul_a      (clp_xw_s16),
      .mul_b      ({1'b0, clp_rdu_mant_s16}),
      .mul_product(sw_prod_s19)
  );

  reg signed [EW-1:0] slope_shift_s17;
  reg signed [EW-1:0] slope_shift_s18;
  reg signed [EW-1:0] slope_shift_s19;
  reg signed [AO_SLOPE_FINE_W-1:0] sv_s20;
  reg signed [AO_SLOPE_FINE_W-1:0] sw_s20;

  wire signed [SHIFT_W-1:0] sv_prod_wide = $signed(
      {{(SHIFT_W - SLOPE_PROD_W) {sv_prod_s19[SLOPE_PROD_W-1]}}, sv_prod_s19}
  );
  wire signed [SHIFT_W-1:0] sw_prod_wide = $signed(
      {{(SHIFT_W - SLOPE_PROD_W) {sw_prod_s19[SLOPE_PROD_W-1]}}, sw_prod_s19}
  );

  wire signed [SHIFT_W-1:0] sv_scaled = scale_shift(sv_prod_wide, slope_shift_s19);
  wire signed [SHIFT_W-1:0] sw_scaled = scale_shift(sw_prod_wide, slope_shift_s19);

  always @(posedge clk) begin
    slope_shift_s17 <= clp_rdu_exp_s16 + SLOPE_BIAS;
    slope_shift_s18 <= slope_shift_s17;
    slope_shift_s19 <= slope_shift_s18;

    sv_s20          <= sv_scaled[AO_SLOPE_FINE_W-1:0];
    sw_s20          <= sw_scaled[AO_SLOPE_FINE_W-1:0];
  end

  // The Q.24 slope is the Q.40 estimate floored, so no second shifter is needed.
  assign clp_sve_s20 = sv_s20;
  assign clp_swe_s20 = sw_s20;
  assign clp_sv_s20  = sv_s20[COARSE_SHIFT+:AO_SLOPE_COARSE_W];
  assign clp_sw_s20  = sw_s20[COARSE_SHIFT+:AO_SLOPE_COARSE_W];

  // ===========================================================================
  // Stages 17 to 22: plane offsets times K
  // ===========================================================================
  wire signed [CLIP_X_W-1:0] va_wide = $signed({clp_va_s16[CW-1], clp_va_s16});
  wire signed [CLIP_X_W-1:0] wa_wide = $signed({clp_wa_s16[CW-1], clp_wa_s16});
  wire signed [CLIP_X_W-1:0] v_far = $signed(
      {{(CLIP_X_W - PW - FW) {1'b0}}, clp_nv_s16, {FW{1'b0}}}
  );
  wire signed [CLIP_X_W-1:0] w_far = $signed(
      {{(CLIP_X_W - PW - FW) {1'b0}}, clp_nw_s16, {FW{1'b0}}}
  );

  reg signed [CLIP_X_W-1:0] v_first_s17;
  reg signed [CLIP_X_W-1:0] v_last_s17;
  reg signed [CLIP_X_W-1:0] w_first_s17;
  reg signed [CLIP_X_W-1:0] w_last_s17;
  reg signed [CLIP_X_W-1:0] v_first_s18;
  reg signed [CLIP_X_W-1:0] v_last_s18;
  reg signed [CLIP_X_W-1:0] w_first_s18;
  reg signed [CLIP_X_W-1:0] w_last_s18;

  always @(posedge clk) begin
    v_first_s17 <= $signed(NEAR_EDGE) - va_wide;
    v_last_s17  <= v_far - va_wide;
    w_first_s17 <= $signed(NEAR_EDGE) - wa_wide;
    w_last_s17  <= w_far - wa_wide;

    v_first_s18 <= v_first_s17;
    v_last_s18  <= v_last_s17;
    w_first_s18 <= w_first_s17;
    w_last_s18  <= w_last_s17;
  end

  wire [CLIP_PROD_W-1:0] v_first_prod_s21;
  wire [CLIP_PROD_W-1:0] v_last_prod_s21;
  wire [CLIP_PROD_W-1:0] w_first_prod_s21;
  wire [CLIP_PROD_W-1:0] w_last_prod_s21;

  ao_setup_mul #(
      .A_W(CLIP_X_W),
      .B_W(MW + 1)
  ) u_mul_v_first (
      .clk        (clk),
      .mul_a      (v_first_s18),
      .mul_b      ({1'b0, clp_kv_mant_s18}),
      .mul_product(v_first_prod_s21)
  );

  ao_setup_mul #(
      .A_W(CLIP_X_W),
      .B_W(MW + 1)
  ) u_mul_v_last (
      .clk        (clk),
      .mul_a      (v_last_s18),
      .mul_b      ({1'b0, clp_kv_mant_s18}),
      .mul_product(v_last_prod_s21)
  );

  ao_setup_mul #(
      .A_W(CLIP_X_W),
      .B_W(MW + 1)
  ) u_mul_w_first (
      .clk        (clk),
      .mul_a      (w_first_s18),
      .mul_b      ({1'b0, clp_kw_mant_s18}),
      .mul_product(w_first_prod_s21)
  );

  ao_setup_mul #(
      .A_W(CLIP_X_W),
      .B_W(MW + 1)
  ) u_mul_w_last (
      .clk        (clk),
      .mul_a      (w_last_s18),
      .mul_b      ({1'b0, clp_kw_mant_s18}),
      .mul_product(w_last_prod_s21)
  );

  // Products widened to the shifter
  function automatic signed [SHIFT_W-1:0] clip_wide;
    input [CLIP_PROD_W-1:0] product;
    begin
      clip_wide = {{(SHIFT_W - CLIP_PROD_W) {product[CLIP_PROD_W-1]}}, product};
    end
  endfunction

  reg signed [EW-1:0] kv_exp_s19;
  reg signed [EW-1:0] kw_exp_s19;
  reg signed [EW-1:0] kv_exp_s20;
  reg signed [EW-1:0] kw_exp_s20;
  reg signed [EW-1:0] kv_exp_s21;
  reg signed [EW-1:0] kw_exp_s21;
  reg signed [SHIFT_W-1:0] v_first_s22;
  reg signed [SHIFT_W-1:0] v_last_s22;
  reg signed [SHIFT_W-1:0] w_first_s22;
  reg signed [SHIFT_W-1:0] w_last_s22;

  always @(posedge clk) begin
    kv_exp_s19  <= clp_kv_exp_s18;
    kw_exp_s19  <= clp_kw_exp_s18;
    kv_exp_s20  <= kv_exp_s19;
    kw_exp_s20  <= kw_exp_s19;
    kv_exp_s21  <= kv_exp_s20;
    kw_exp_s21  <= kw_exp_s20;

    v_first_s22 <= scale_shift(clip_wide(v_first_prod_s21), kv_exp_s21);
    v_last_s22  <= scale_shift(clip_wide(v_last_prod_s21), kv_exp_s21);
    w_first_s22 <= scale_shift(clip_wide(w_first_prod_s21), kw_exp_s21);
    w_last_s22  <= scale_shift(clip_wide(w_last_prod_s21), kw_exp_s21);
  end

  // ===========================================================================
  // Stages 23 to 27: plane range
  // ===========================================================================
  reg signed [CROSS_W-1:0] v_first_s23;
  reg signed [CROSS_W-1:0] v_last_s23;
  reg signed [CROSS_W-1:0] w_first_s23;
  reg signed [CROSS_W-1:0] w_last_s23;
  reg signed [CROSS_W-1:0] v_min_s24;
  reg signed [CROSS_W-1:0] v_max_s24;
  reg signed [CROSS_W-1:0] w_min_s24;
  reg signed [CROSS_W-1:0] w_max_s24;
  reg signed [BW-1:0] v_lo_s25;
  reg signed [BW-1:0] v_hi_s25;
  reg signed [BW-1:0] w_lo_s25;
  reg signed [BW-1:0] w_hi_s25;
  reg signed [BW-1:0] vw_lo_s26;
  reg signed [BW-1:0] vw_hi_s26;
  reg signed [BW-1:0] fov_lo_s27;
  reg signed [BW-1:0] fov_hi_s27;

  wire signed [BW-1:0] nu_last_wide = $signed({{(BW - PW) {1'b0}}, clp_nu_last_s26});

  always @(posedge clk) begin
    v_first_s23 <= plane_cross(v_first_s22, clp_flip_v_s22, clp_ua_s22);
    v_last_s23  <= plane_cross(v_last_s22, clp_flip_v_s22, clp_ua_s22);
    w_first_s23 <= plane_cross(w_first_s22, clp_flip_w_s22, clp_ua_s22);
    w_last_s23  <= plane_cross(w_last_s22, clp_flip_w_s22, clp_ua_s22);

    v_min_s24   <= (v_first_s23 < v_last_s23) ? v_first_s23 : v_last_s23;
    v_max_s24   <= (v_first_s23 < v_last_s23) ? v_last_s23 : v_first_s23;
    w_min_s24   <= (w_first_s23 < w_last_s23) ? w_first_s23 : w_last_s23;
    w_max_s24   <= (w_first_s23 < w_last_s23) ? w_last_s23 : w_first_s23;

    // An axis with dc == 0 puts no bound on the range.
    v_lo_s25    <= clp_zero_v_s24 ? $signed(BOUND_LOW) : plane_floor(v_min_s24) - $signed(BW_ONE);
    v_hi_s25    <= clp_zero_v_s24 ? $signed(BOUND_HIGH) : plane_floor(v_max_s24) + $signed(BW_ONE);
    w_lo_s25    <= clp_zero_w_s24 ? $signed(BOUND_LOW) : plane_floor(w_min_s24) - $signed(BW_ONE);
    w_hi_s25    <= clp_zero_w_s24 ? $signed(BOUND_HIGH) : plane_floor(w_max_s24) + $signed(BW_ONE);

    vw_lo_s26   <= bound_max(v_lo_s25, w_lo_s25);
    vw_hi_s26   <= bound_min(v_hi_s25, w_hi_s25);

    fov_lo_s27  <= vw_lo_s26[BW-1] ? {BW{1'b0}} : vw_lo_s26;
    fov_hi_s27  <= bound_min(vw_hi_s26, nu_last_wide);
  end

  assign clp_fov_lo_s27 = fov_lo_s27;
  assign clp_fov_hi_s27 = fov_hi_s27;

endmodule
