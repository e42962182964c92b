// =============================================================================
// ao_setup_record.v : start positions, TOF argument and ray record
// =============================================================================
module ao_setup_record (
    clk,
    rec_tof_on,
    reg_tof_scale,
    rec_empty_s35,
    rec_start_s35,
    rec_steps_s35,
    rec_ua_s35,
    rec_um2_s35,
    rec_neg_s35,
    rec_sv_fine_s36,
    rec_sw_fine_s36,
    rec_fine_s36,
    rec_va_s39,
    rec_wa_s39,
    rec_tof_c_s39,
    rec_axis_s44,
    rec_sv_fine_s44,
    rec_sw_fine_s44,
    rec_mult_s44,
    rec_add_s44,
    rec_len_s44,
    rec_empty_s44,
    rec_record_s44
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer CW = AO_COORD_W;
  localparam integer FW = AO_COORD_FRAC;
  localparam integer PW = AO_PLANE_W;
  localparam integer SW = AO_SLOPE_W;
  localparam integer FSW = AO_SLOPE_FINE_W;
  localparam integer LFW = AO_LEN_FINE_W;
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_C_W = 10 + AO_TOFREG_W;
  localparam integer LF_S_W = LFW + 1;
  localparam integer DSTART_W = CW + 2;
  localparam integer TDIST_W = UM2_W + 1;
  localparam integer POS_SUM_W = DSTART_W + FSW;
  localparam integer S0_SUM_W = TDIST_W + LFW + 1;
  localparam integer S0_SHIFT = FW + 1;
  localparam integer C_SHIFT = AO_LEN_FINE_FRAC - AO_TOFREG_FRAC;
  localparam integer TARG_IN_W = TOF_C_W + C_SHIFT + 4;
  localparam integer TARG_SUM_W = TARG_IN_W + AO_TOFREG_W + 1;
  localparam integer TSTEP_SUM_W = LF_S_W + AO_TOFREG_W + 1;
  localparam integer POS_SHIFT = AO_POS_FRAC - FW;
  localparam integer OFFSET_SHIFT = FW + AO_SLOPE_EST_FRAC - AO_POS_FRAC;
  localparam integer PICK = AO_LEN_FINE_FRAC + AO_TOFREG_FRAC - AO_TARG_FRAC;
  localparam integer SLOPE_SHIFT = AO_SLOPE_EST_FRAC - AO_POS_FRAC;
  localparam integer FRAC_DROP = AO_POS_FRAC - AO_FRAC_W;
  localparam [AO_POS_W-1:0] POS_HALF = {
    {(AO_POS_W - FRAC_DROP) {1'b0}}, 1'b1, {(FRAC_DROP - 1) {1'b0}}
  };
  localparam [TARG_SUM_W-1:0] TARG_HALF = {{(TARG_SUM_W - PICK) {1'b0}}, 1'b1, {(PICK - 1) {1'b0}}};
  localparam [TSTEP_SUM_W:0] TSTEP_HALF = {
    {(TSTEP_SUM_W + 1 - PICK) {1'b0}}, 1'b1, {(PICK - 1) {1'b0}}
  };
  localparam [FSW-1:0] SLOPE_HALF = {
    {(FSW - SLOPE_SHIFT) {1'b0}}, 1'b1, {(SLOPE_SHIFT - 1) {1'b0}}
  };

  input clk;
  input rec_tof_on;
  input [AO_TOFREG_W-1:0] reg_tof_scale;
  input rec_empty_s35;
  input [PW-1:0] rec_start_s35;
  input [PW-1:0] rec_steps_s35;
  input [CW-1:0] rec_ua_s35;
  input [UM2_W-1:0] rec_um2_s35;
  input rec_neg_s35;
  input [FSW-1:0] rec_sv_fine_s36;
  input [FSW-1:0] rec_sw_fine_s36;
  input [LFW-1:0] rec_fine_s36;
  input [CW-1:0] rec_va_s39;
  input [CW-1:0] rec_wa_s39;
  input [TOF_C_W-1:0] rec_tof_c_s39;
  input [1:0] rec_axis_s44;
  input [FSW-1:0] rec_sv_fine_s44;
  input [FSW-1:0] rec_sw_fine_s44;
  input [AO_MULT_W-1:0] rec_mult_s44;
  input [AO_ADD_W-1:0] rec_add_s44;
  input [AO_LEN_W-1:0] rec_len_s44;
  output rec_empty_s44;
  output [AO_REC_W-1:0] rec_record_s44;

  // ===========================================================================
  // Stage 36: offsets from the first plane
  // ===========================================================================
  wire signed [DSTART_W-1:0] start_u = $signed(
      {{(DSTART_W - PW - FW) {1'b0}}, rec_start_s35, {FW{1'b0}}}
  );
  wire signed [TDIST_W-1:0] start_um2 = $signed(
      {{(TDIST_W - PW - FW - 1) {1'b0}}, rec_start_s35, {(FW + 1) {1'b0}}}
  );
  wire signed [DSTART_W-1:0] ua_wide = $signed({{(DSTART_W - CW) {rec_ua_s35[CW-1]}}, rec_ua_s35});
  wire signed [TDIST_W-1:0] um2_wide = $signed({rec_um2_s35[UM2_W-1], rec_um2_s35});

  reg signed [DSTART_W-1:0] dstart_s36;
  reg signed [TDIST_W-1:0] tdist_s36;
  reg neg_s36;

  always @(posedge clk) begin
    dstart_s36 <= start_u - ua_wide;
    tdist_s36  <= rec_neg_s35 ? (um2_wide - start_um2) : (start_um2 - um2_wide);
    neg_s36    <= rec_neg_s35;
  end

  // ===========================================================================
  // Stages 37 to 40: start positions and TOF distance
  // ===========================================================================
  wire [POS_SUM_W-1:0] pv_sum_s39;
  wire [POS_SUM_W-1:0] pw_sum_s39;
  wire [ S0_SUM_W-1:0] s0_sum_s39;

  ao_setup_mul #(
      .A_W(DSTART_W),
      .B_W(FSW)
  ) u_mul_pv (
      .clk        (clk),
      .mul_a      (dstart_s36),
      .mul_b      (rec_sv_fine_s36),
      .mul_product(pv_sum_s39)
  );

  ao_setup_mul #(
      .A_W(DSTART_W),
      .B_W(FSW)
  ) u_mul_pw (
      .clk        (clk),
      .mul_a      (dstart_s36),
      .mul_b      (rec_sw_fine_s36),
      .mul_product(pw_sum_s39)
  );

  ao_setup_mul #(
      .A_W(TDIST_W),
      .B_W(LFW + 1)
  ) u_mul_s0 (
      .clk        (clk),
      .mul_a      (tdist_s36),
      .mul_b      ({1'b0, rec_fine_s36}),
      .mul_product(s0_sum_s39)
  );

  wire signed [LF_S_W-1:0] lf_wide = $signed({1'b0, rec_fine_s36});
  wire signed [POS_SUM_W-1:0] pv_offset = $signed(pv_sum_s39) >>> OFFSET_SHIFT;
  wire signed [POS_SUM_W-1:0] pw_offset = $signed(pw_sum_s39) >>> OFFSET_SHIFT;
  wire signed [S0_SUM_W-1:0] s0_value = $signed(s0_sum_s39) >>> S0_SHIFT;
  wire signed [AO_POS_W-1:0] va_pos = $signed({rec_va_s39, {POS_SHIFT{1'b0}}});
  wire signed [AO_POS_W-1:0] wa_pos = $signed({rec_wa_s39, {POS_SHIFT{1'b0}}});
  wire signed [TARG_IN_W-1:0] tof_c_wide = $signed(
      {{(TARG_IN_W - TOF_C_W - C_SHIFT) {rec_tof_c_s39[TOF_C_W-1]}}, rec_tof_c_s39, {C_SHIFT{1'b0}}}
  );

  reg signed [LF_S_W-1:0] lf_signed_s37;
  reg signed [LF_S_W-1:0] lf_signed_s38;
  reg signed [LF_S_W-1:0] lf_signed_s39;
  reg signed [LF_S_W-1:0] lf_signed_s40;
  reg signed [AO_POS_W-1:0] pv_s40;
  reg signed [AO_POS_W-1:0] pw_s40;
  reg signed [TARG_IN_W-1:0] s0c_s40;

  // The half places the bilinear fraction at the nearest 2^-24 voxel.
  always @(posedge clk) begin
    lf_signed_s37 <= neg_s36 ? -lf_wide : lf_wide;
    lf_signed_s38 <= lf_signed_s37;
    lf_signed_s39 <= lf_signed_s38;
    lf_signed_s40 <= lf_signed_s39;

    pv_s40        <= va_pos + $signed(pv_offset[AO_POS_W-1:0]) + $signed(POS_HALF);
    pw_s40        <= wa_pos + $signed(pw_offset[AO_POS_W-1:0]) + $signed(POS_HALF);
    s0c_s40       <= $signed(s0_value[TARG_IN_W-1:0]) - tof_c_wide;
  end

  // ===========================================================================
  // Stages 41 to 44: TOF argument and step, rounded
  // ===========================================================================
  wire [ TARG_SUM_W-1:0] targ_total;
  wire [TSTEP_SUM_W-1:0] tstep_total;

  ao_setup_mul #(
      .A_W(TARG_IN_W),
      .B_W(AO_TOFREG_W + 1)
  ) u_mul_targ (
      .clk        (clk),
      .mul_a      (s0c_s40),
      .mul_b      ({1'b0, reg_tof_scale}),
      .mul_product(targ_total)
  );

  ao_setup_mul #(
      .A_W(LF_S_W),
      .B_W(AO_TOFREG_W + 1)
  ) u_mul_tstep (
      .clk        (clk),
      .mul_a      (lf_signed_s40),
      .mul_b      ({1'b0, reg_tof_scale}),
      .mul_product(tstep_total)
  );

  wire [TARG_SUM_W-1:0] targ_round = targ_total + TARG_HALF;
  wire [TSTEP_SUM_W:0] tstep_round = {tstep_total[TSTEP_SUM_W-1], tstep_total} + TSTEP_HALF;

  reg [AO_POS_W-1:0] pv_q[41:44];
  reg [AO_POS_W-1:0] pw_q[41:44];
  reg [AO_TARG_W-1:0] targ_s44;
  reg [AO_TSTEP_W-1:0] tstep_s44;

  always @(posedge clk) begin : position_shift
    integer stage;
    pv_q[41] <= pv_s40;
    pw_q[41] <= pw_s40;
    for (stage = 42; stage <= 44; stage = stage + 1) begin
      pv_q[stage] <= pv_q[stage-1];
      pw_q[stage] <= pw_q[stage-1];
    end
  end

  // TOF off leaves the argument and its step at zero.
  always @(posedge clk) begin
    targ_s44  <= rec_tof_on ? targ_round[PICK+:AO_TARG_W] : {AO_TARG_W{1'b0}};
    tstep_s44 <= rec_tof_on ? tstep_round[PICK+:AO_TSTEP_W] : {AO_TSTEP_W{1'b0}};
  end

  // ===========================================================================
  // Range beside the arithmetic
  // ===========================================================================
  reg empty_q[36:44];
  reg [PW-1:0] start_q[36:44];
  reg [PW-1:0] steps_q[36:44];

  always @(posedge clk) begin : range_shift
    integer stage;
    empty_q[36] <= rec_empty_s35;
    start_q[36] <= rec_start_s35;
    steps_q[36] <= rec_steps_s35;
    for (stage = 37; stage <= 44; stage = stage + 1) begin
      empty_q[stage] <= empty_q[stage-1];
      start_q[stage] <= start_q[stage-1];
      steps_q[stage] <= steps_q[stage-1];
    end
  end

  // ===========================================================================
  // Stage 44: record
  // ===========================================================================
  // The record slopes are the corrected ones rounded to Q.32.
  wire [FSW-1:0] sv_round = rec_sv_fine_s44 + SLOPE_HALF;
  wire [FSW-1:0] sw_round = rec_sw_fine_s44 + SLOPE_HALF;

  assign rec_empty_s44                                 = empty_q[44];
  assign rec_record_s44[AO_REC_AXIS_LSB+:2]            = rec_axis_s44;
  assign rec_record_s44[AO_REC_START_LSB+:AO_PLANE_W]  = start_q[44];
  assign rec_record_s44[AO_REC_STEPS_LSB+:AO_PLANE_W]  = steps_q[44];
  assign rec_record_s44[AO_REC_POSV_LSB+:AO_POS_W]     = pv_q[44];
  assign rec_record_s44[AO_REC_POSW_LSB+:AO_POS_W]     = pw_q[44];
  assign rec_record_s44[AO_REC_SLOPEV_LSB+:AO_SLOPE_W] = sv_round[SLOPE_SHIFT+:SW];
  assign rec_record_s44[AO_REC_SLOPEW_LSB+:AO_SLOPE_W] = sw_round[SLOPE_SHIFT+:SW];
  assign rec_record_s44[AO_REC_TARG_LSB+:AO_TARG_W]    = targ_s44;
  assign rec_record_s44[AO_REC_TSTEP_LSB+:AO_TSTEP_W]  = tstep_s44;
  assign rec_record_s44[AO_REC_MULT_LSB+:AO_MULT_W]    = rec_mult_s44;
  assign rec_record_s44[AO_REC_ADD_LSB+:AO_ADD_W]      = rec_add_s44;
  assign rec_record_s44[AO_REC_LEN_LSB+:AO_LEN_W]      = rec_len_s44;

  // Bits below each rounding point and above each kept width
  wire unused_round_bits = &{1'b0, targ_round[PICK-1:0], targ_round[TARG_SUM_W-1:PICK+AO_TARG_W],
                             tstep_round[PICK-1:0], sv_round[SLOPE_SHIFT-1:0],
                             sw_round[SLOPE_SHIFT-1:0]};

endmodule
