// =============================================================================
// ao_setup_slope.v : slope residuals and corrected slopes
// =============================================================================
module ao_setup_slope (
    clk,
    slp_xv_s16,
    slp_xw_s16,
    slp_span_s16,
    slp_rdu_mant_s16,
    slp_rdu_exp_s16,
    slp_sve_s20,
    slp_swe_s20,
    slp_sv_fine_s29,
    slp_sw_fine_s29,
    slp_sv_s29,
    slp_sw_s29
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer DW = AO_COORD_W + 1;
  localparam integer XC_W = DW + 1;
  localparam integer MW = AO_MANT_W;
  localparam integer EW = AO_EXP_W;
  localparam integer FW = AO_SLOPE_FINE_W;
  localparam integer EF = AO_SLOPE_EST_FRAC;
  localparam integer SW = AO_SLOPE_W;
  localparam integer BACK_PROD_W = FW + DW + 1;
  localparam integer RES_W = 47;
  localparam integer CORR_PROD_W = RES_W + MW + 1;
  localparam integer CORR_W = 20;
  localparam integer SHIFT_W = 7;
  localparam integer ROUND_SHIFT = EF - AO_POS_FRAC;
  localparam [FW-1:0] ROUND_HALF = {{(FW - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}};

  input clk;
  input [XC_W-1:0] slp_xv_s16;
  input [XC_W-1:0] slp_xw_s16;
  input [DW-1:0] slp_span_s16;
  input [MW-1:0] slp_rdu_mant_s16;
  input [EW-1:0] slp_rdu_exp_s16;
  input [FW-1:0] slp_sve_s20;
  input [FW-1:0] slp_swe_s20;
  output [FW-1:0] slp_sv_fine_s29;
  output [FW-1:0] slp_sw_fine_s29;
  output [SW-1:0] slp_sv_s29;
  output [SW-1:0] slp_sw_s29;

  // ===========================================================================
  // Operands beside the arithmetic
  // ===========================================================================
  reg [XC_W-1:0] xv_q  [17:23];
  reg [XC_W-1:0] xw_q  [17:23];
  reg [  DW-1:0] span_q[17:20];
  reg [  MW-1:0] mant_q[17:24];
  reg [  EW-1:0] exp_q [17:27];
  reg [  FW-1:0] sve_q [21:28];
  reg [  FW-1:0] swe_q [21:28];

  always @(posedge clk) begin : operand_shift
    integer stage;
    xv_q[17]   <= slp_xv_s16;
    xw_q[17]   <= slp_xw_s16;
    span_q[17] <= slp_span_s16;
    mant_q[17] <= slp_rdu_mant_s16;
    exp_q[17]  <= slp_rdu_exp_s16;
    sve_q[21]  <= slp_sve_s20;
    swe_q[21]  <= slp_swe_s20;
    for (stage = 18; stage <= 23; stage = stage + 1) begin
      xv_q[stage] <= xv_q[stage-1];
      xw_q[stage] <= xw_q[stage-1];
    end
    for (stage = 18; stage <= 20; stage = stage + 1) span_q[stage] <= span_q[stage-1];
    for (stage = 18; stage <= 24; stage = stage + 1) mant_q[stage] <= mant_q[stage-1];
    for (stage = 18; stage <= 27; stage = stage + 1) exp_q[stage] <= exp_q[stage-1];
    for (stage = 22; stage <= 28; stage = stage + 1) begin
      sve_q[stage] <= sve_q[stage-1];
      swe_q[stage] <= swe_q[stage-1];
    end
  end

  // ===========================================================================
  // Stages 21 to 24: residuals (n << 40) - est * D
  // ===========================================================================
  wire [BACK_PROD_W-1:0] sv_back_s23;
  wire [BACK_PROD_W-1:0] sw_back_s23;

  ao_setup_mul #(
      .A_W(FW),
      .B_W(DW + 1)
  ) u_mul_sv_back (
      .clk        (clk),
      .mul_a      (slp_sve_s20),
      .mul_b      ({1'b0, span_q[20]}),
      .mul_product(sv_back_s23)
  );

  ao_setup_mul #(
      .A_W(FW),
      .B_W(DW + 1)
  ) u_mul_sw_back (
      .clk        (clk),
      .mul_a      (slp_swe_s20),
      .mul_b      ({1'b0, span_q[20]}),
      .mul_product(sw_back_s23)
  );

  // The residual is below 2^44 in magnitude, so it is formed modulo 2^RES_W.
  wire [RES_W-1:0] sv_target = {xv_q[23][RES_W-EF-1:0], {EF{1'b0}}};
  wire [RES_W-1:0] sw_target = {xw_q[23][RES_W-EF-1:0], {EF{1'b0}}};

  reg  [RES_W-1:0] sv_res_s24;
  reg  [RES_W-1:0] sw_res_s24;

  always @(posedge clk) begin
    sv_res_s24 <= sv_target - sv_back_s23[RES_W-1:0];
    sw_res_s24 <= sw_target - sw_back_s23[RES_W-1:0];
  end

  // ===========================================================================
  // Stages 25 to 28: corrections mulfix(res, rD, 0)
  // ===========================================================================
  wire [CORR_PROD_W-1:0] sv_corr_prod_s27;
  wire [CORR_PROD_W-1:0] sw_corr_prod_s27;

  ao_setup_mul #(
      .A_W(RES_W),
      .B_W(MW + 1)
  ) u_mul_sv_corr (
      .clk        (clk),
      .mul_a      (sv_res_s24),
      .mul_b      ({1'b0, mant_q[24]}),
      .mul_product(sv_corr_prod_s27)
  );

  ao_setup_mul #(
      .A_W(RES_W),
      .B_W(MW + 1)
  ) u_mul_sw_corr (
      .clk        (clk),
      .mul_a      (sw_res_s24),
      .mul_b      ({1'b0, mant_q[24]}),
      .mul_product(sw_corr_prod_s27)
  );

  // The exponent of 1/D lies between -51 and -25, so the shift is always right.
  wire [EW-1:0] corr_right = {EW{1'b0}} - exp_q[27];
  wire [SHIFT_W-1:0] corr_amount = corr_right[SHIFT_W-1:0];
  wire signed [CORR_PROD_W-1:0] sv_corr_wide = $signed(sv_corr_prod_s27) >>> corr_amount;
  wire signed [CORR_PROD_W-1:0] sw_corr_wide = $signed(sw_corr_prod_s27) >>> corr_amount;

  reg signed [CORR_W-1:0] sv_corr_s28;
  reg signed [CORR_W-1:0] sw_corr_s28;

  always @(posedge clk) begin
    sv_corr_s28 <= sv_corr_wide[CORR_W-1:0];
    sw_corr_s28 <= sw_corr_wide[CORR_W-1:0];
  end

  // ===========================================================================
  // Stage 29: corrected slopes, Q.40 and rounded to Q.32
  // ===========================================================================
  wire [FW-1:0] sv_corr_ext = {{(FW - CORR_W) {sv_corr_s28[CORR_W-1]}}, sv_corr_s28};
  wire [FW-1:0] sw_corr_ext = {{(FW - CORR_W) {sw_corr_s28[CORR_W-1]}}, sw_corr_s28};
  wire [FW-1:0] sv_round = sve_q[28] + sv_corr_ext + ROUND_HALF;
  wire [FW-1:0] sw_round = swe_q[28] + sw_corr_ext + ROUND_HALF;

  reg  [FW-1:0] sv_fine_s29;
  reg  [FW-1:0] sw_fine_s29;
  reg  [SW-1:0] sv_s29;
  reg  [SW-1:0] sw_s29;

  always @(posedge clk) begin
    sv_fine_s29 <= sve_q[28] + sv_corr_ext;
    sw_fine_s29 <= swe_q[28] + sw_corr_ext;
    sv_s29      <= sv_round[ROUND_SHIFT+:SW];
    sw_s29      <= sw_round[ROUND_SHIFT+:SW];
  end

  assign slp_sv_fine_s29 = sv_fine_s29;
  assign slp_sw_fine_s29 = sw_fine_s29;
  assign slp_sv_s29      = sv_s29;
  assign slp_sw_s29      = sw_s29;

  // Upper bits of the wide products cancel in the residual, and the
  // correction keeps only the bits its bound allows.
  wire unused_high_bits = &{1'b0, sv_back_s23[BACK_PROD_W-1:RES_W], sw_back_s23[BACK_PROD_W-1:RES_W],
                            xv_q[23][XC_W-1:RES_W-EF], xw_q[23][XC_W-1:RES_W-EF],
                            corr_right[EW-1:SHIFT_W], sv_corr_wide[CORR_PROD_W-1:CORR_W],
                            sw_corr_wide[CORR_PROD_W-1:CORR_W], sv_round[ROUND_SHIFT-1:0],
                            sw_round[ROUND_SHIFT-1:0]};

endmodule
