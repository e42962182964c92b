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
    rec_sv_s36,
    rec_sw_s36,
    rec_len_s36,
    rec_va_s39,
    rec_wa_s39,
    rec_tof_c_s39,
    rec_axis_s43,
    rec_sv_s43,
    rec_sw_s43,
    rec_mult_s43,
    rec_add_s43,
    rec_len_s43,
    rec_empty_s43,
    rec_record_s43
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
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_C_W = 10 + AO_TOFREG_W;
  localparam integer LEN_S_W = AO_LEN_W + 1;
  localparam integer DSTART_W = CW + 2;
  localparam integer TDIST_W = UM2_W + 1;
  localparam integer POS_SUM_W = DSTART_W + SW;
  localparam integer S0_SUM_W = TDIST_W + AO_LEN_W + 1;
  localparam integer TARG_IN_W = TOF_C_W + 4;
  localparam integer TARG_SUM_W = TARG_IN_W + AO_TOFREG_W + 1;
  localparam integer TSTEP_SUM_W = LEN_S_W + AO_TOFREG_W + 1;
  localparam integer POS_SHIFT = AO_POS_FRAC - FW;
  localparam integer PICK = 16;

  input clk;
  input rec_tof_on;
  input [AO_TOFREG_W-1:0] reg_tof_scale;
  input rec_empty_s35;
  input [PW-1:0] rec_start_s35;
  input [PW-1:0] rec_steps_s35;
  input [CW-1:0] rec_ua_s35;
  input [UM2_W-1:0] rec_um2_s35;
  input rec_neg_s35;
  input [SW-1:0] rec_sv_s36;
  input [SW-1:0] rec_sw_s36;
  input [AO_LEN_W-1:0] rec_len_s36;
  input [CW-1:0] rec_va_s39;
  input [CW-1:0] rec_wa_s39;
  input [TOF_C_W-1:0] rec_tof_c_s39;
  input [1:0] rec_axis_s43;
  input [SW-1:0] rec_sv_s43;
  input [SW-1:0] rec_sw_s43;
  input [AO_MULT_W-1:0] rec_mult_s43;
  input [AO_ADD_W-1:0] rec_add_s43;
  input [AO_LEN_W-1:0] rec_len_s43;
  output rec_empty_s43;
  output [AO_REC_W-1:0] rec_record_s43;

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
      .B_W(SW)
  ) u_mul_pv (
      .clk        (clk),
      .mul_a      (dstart_s36),
      .mul_b      (rec_sv_s36),
      .mul_product(pv_sum_s39)
  );

  ao_setup_mul #(
      .A_W(DSTART_W),
      .B_W(SW)
  ) u_mul_pw (
      .clk        (clk),
      .mul_a      (dstart_s36),
      .mul_b      (rec_sw_s36),
      .mul_product(pw_sum_s39)
  );

  ao_setup_mul #(
      .A_W(TDIST_W),
      .B_W(AO_LEN_W + 1)
  ) u_mul_s0 (
      .clk        (clk),
      .mul_a      (tdist_s36),
      .mul_b      ({1'b0, rec_len_s36}),
      .mul_product(s0_sum_s39)
  );

  wire signed [LEN_S_W-1:0] len_wide = $signed({1'b0, rec_len_s36});
  wire signed [POS_SUM_W-1:0] pv_offset = $signed(pv_sum_s39) >>> FW;
  wire signed [POS_SUM_W-1:0] pw_offset = $signed(pw_sum_s39) >>> FW;
  wire signed [S0_SUM_W-1:0] s0_value = $signed(s0_sum_s39) >>> (FW + 1);
  wire signed [AO_POS_W-1:0] va_pos = $signed({rec_va_s39, {POS_SHIFT{1'b0}}});
  wire signed [AO_POS_W-1:0] wa_pos = $signed({rec_wa_s39, {POS_SHIFT{1'b0}}});
  wire signed [TARG_IN_W-1:0] tof_c_wide = $signed(
      {{(TARG_IN_W - TOF_C_W) {rec_tof_c_s39[TOF_C_W-1]}}, rec_tof_c_s39}
  );

  reg signed [LEN_S_W-1:0] len_signed_s37;
  reg signed [LEN_S_W-1:0] len_signed_s38;
  reg signed [LEN_S_W-1:0] len_signed_s39;
  reg signed [LEN_S_W-1:0] len_signed_s40;
  reg signed [AO_POS_W-1:0] pv_s40;
  reg signed [AO_POS_W-1:0] pw_s40;
  reg signed [TARG_IN_W-1:0] s0c_s40;

  always @(posedge clk) begin
    len_signed_s37 <= neg_s36 ? -len_wide : len_wide;
    len_signed_s38 <= len_signed_s37;
    len_signed_s39 <= len_signed_s38;
    len_signed_s40 <= len_signed_s39;

    pv_s40         <= va_pos + $signed(pv_offset[AO_POS_W-1:0]);
    pw_s40         <= wa_pos + $signed(pw_offset[AO_POS_W-1:0]);
    s0c_s40        <= $signed(s0_value[TARG_IN_W-1:0]) - tof_c_wide;
  end

  // ===========================================================================
  // Stages 41 to 43: TOF argument and step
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
      .A_W(LEN_S_W),
      .B_W(AO_TOFREG_W + 1)
  ) u_mul_tstep (
      .clk        (clk),
      .mul_a      (len_signed_s40),
      .mul_b      ({1'b0, reg_tof_scale}),
      .mul_product(tstep_total)
  );

  reg signed [AO_POS_W-1:0] pv_s41;
  reg signed [AO_POS_W-1:0] pw_s41;
  reg signed [AO_POS_W-1:0] pv_s42;
  reg signed [AO_POS_W-1:0] pw_s42;
  reg signed [AO_POS_W-1:0] pv_s43;
  reg signed [AO_POS_W-1:0] pw_s43;

  // The TOF argument is selected after its product register.
  wire [TSTEP_SUM_W:0] tstep_wide = {tstep_total[TSTEP_SUM_W-1], tstep_total};
  wire [AO_TARG_W-1:0] targ_s43 = rec_tof_on ? targ_total[PICK+:AO_TARG_W] : {AO_TARG_W{1'b0}};
  wire [AO_TSTEP_W-1:0] tstep_s43 = rec_tof_on ? tstep_wide[PICK+:AO_TSTEP_W] : {AO_TSTEP_W{1'b0}};

  always @(posedge clk) begin
    pv_s41 <= pv_s40;
    pw_s41 <= pw_s40;
    pv_s42 <= pv_s41;
    pw_s42 <= pw_s41;
    pv_s43 <= pv_s42;
    pw_s43 <= pw_s42;
  end

  // ===========================================================================
  // Range beside the arithmetic
  // ===========================================================================
  reg empty_q[36:43];
  reg [PW-1:0] start_q[36:43];
  reg [PW-1:0] steps_q[36:43];

  always @(posedge clk) begin : range_shift
    integer stage;
    empty_q[36] <= rec_empty_s35;
    start_q[36] <= rec_start_s35;
    steps_q[36] <= rec_steps_s35;
    for (stage = 37; stage <= 43; stage = stage + 1) begin
      empty_q[stage] <= empty_q[stage-1];
      start_q[stage] <= start_q[stage-1];
      steps_q[stage] <= steps_q[stage-1];
    end
  end

  // ===========================================================================
  // Stage 43: record
  // ===========================================================================
  assign rec_empty_s43                                 = empty_q[43];
  assign rec_record_s43[AO_REC_AXIS_LSB+:2]            = rec_axis_s43;
  assign rec_record_s43[AO_REC_START_LSB+:AO_PLANE_W]  = start_q[43];
  assign rec_record_s43[AO_REC_STEPS_LSB+:AO_PLANE_W]  = steps_q[43];
  assign rec_record_s43[AO_REC_POSV_LSB+:AO_POS_W]     = pv_s43;
  assign rec_record_s43[AO_REC_POSW_LSB+:AO_POS_W]     = pw_s43;
  assign rec_record_s43[AO_REC_SLOPEV_LSB+:AO_SLOPE_W] = rec_sv_s43;
  assign rec_record_s43[AO_REC_SLOPEW_LSB+:AO_SLOPE_W] = rec_sw_s43;
  assign rec_record_s43[AO_REC_TARG_LSB+:AO_TARG_W]    = targ_s43;
  assign rec_record_s43[AO_REC_TSTEP_LSB+:AO_TSTEP_W]  = tstep_s43;
  assign rec_record_s43[AO_REC_MULT_LSB+:AO_MULT_W]    = rec_mult_s43;
  assign rec_record_s43[AO_REC_ADD_LSB+:AO_ADD_W]      = rec_add_s43;
  assign rec_record_s43[AO_REC_LEN_LSB+:AO_LEN_W]      = rec_len_s43;

endmodule
