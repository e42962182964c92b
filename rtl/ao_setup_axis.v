// =============================================================================
// ao_setup_axis.v : direction, dominant axis and normalization
// =============================================================================
module ao_setup_axis #(
    parameter integer NX = 128,
    parameter integer NY = 128,
    parameter integer NZ = 96
) (
    clk,
    dir_xa_s1,
    dir_ya_s1,
    dir_za_s1,
    dir_xb_s1,
    dir_yb_s1,
    dir_zb_s1,
    dir_tof_s1,
    reg_tof_bin,
    dir_du_mant_s4,
    dir_du_exp_s4,
    dir_span_s4,
    dir_dv_mant_s4,
    dir_dv_exp_s4,
    dir_dw_mant_s4,
    dir_dw_exp_s4,
    dir_dv_zero_s4,
    dir_dw_zero_s4,
    dir_degenerate_s4,
    dir_axis_s4,
    dir_neg_s4,
    dir_flip_v_s4,
    dir_flip_w_s4,
    dir_ua_s4,
    dir_va_s4,
    dir_wa_s4,
    dir_um2_s4,
    dir_xv_s4,
    dir_xw_s4,
    dir_nu_last_s4,
    dir_nv_s4,
    dir_nw_s4,
    dir_tof_c_s4,
    dir_tof_cn_s4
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
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_BIN_W = 10;
  localparam integer TOF_C_W = TOF_BIN_W + AO_TOFREG_W;
  localparam integer EDGE_W = CW + 1;

  localparam [PW-1:0] NX_P = NX[PW-1:0];
  localparam [PW-1:0] NY_P = NY[PW-1:0];
  localparam [PW-1:0] NZ_P = NZ[PW-1:0];
  localparam integer NEAR_EDGE_INT = -(1 << FW);
  localparam [EDGE_W-1:0] NEAR_EDGE = NEAR_EDGE_INT[EDGE_W-1:0];

  input clk;
  input [CW-1:0] dir_xa_s1;
  input [CW-1:0] dir_ya_s1;
  input [CW-1:0] dir_za_s1;
  input [CW-1:0] dir_xb_s1;
  input [CW-1:0] dir_yb_s1;
  input [CW-1:0] dir_zb_s1;
  input [TOF_BIN_W-1:0] dir_tof_s1;
  input [AO_TOFREG_W-1:0] reg_tof_bin;
  output [MW-1:0] dir_du_mant_s4;
  output [EW-1:0] dir_du_exp_s4;
  output [DW-1:0] dir_span_s4;
  output [MW-1:0] dir_dv_mant_s4;
  output [EW-1:0] dir_dv_exp_s4;
  output [MW-1:0] dir_dw_mant_s4;
  output [EW-1:0] dir_dw_exp_s4;
  output dir_dv_zero_s4;
  output dir_dw_zero_s4;
  output dir_degenerate_s4;
  output [1:0] dir_axis_s4;
  output dir_neg_s4;
  output dir_flip_v_s4;
  output dir_flip_w_s4;
  output [CW-1:0] dir_ua_s4;
  output [CW-1:0] dir_va_s4;
  output [CW-1:0] dir_wa_s4;
  output [UM2_W-1:0] dir_um2_s4;
  output [DW:0] dir_xv_s4;
  output [DW:0] dir_xw_s4;
  output [PW-1:0] dir_nu_last_s4;
  output [PW-1:0] dir_nv_s4;
  output [PW-1:0] dir_nw_s4;
  output [TOF_C_W-1:0] dir_tof_c_s4;
  output [TOF_C_W:0] dir_tof_cn_s4;

  // ===========================================================================
  // Stage 2: differences
  // ===========================================================================
  wire signed [DW-1:0] xa_wide = $signed({dir_xa_s1[CW-1], dir_xa_s1});
  wire signed [DW-1:0] ya_wide = $signed({dir_ya_s1[CW-1], dir_ya_s1});
  wire signed [DW-1:0] za_wide = $signed({dir_za_s1[CW-1], dir_za_s1});
  wire signed [DW-1:0] xb_wide = $signed({dir_xb_s1[CW-1], dir_xb_s1});
  wire signed [DW-1:0] yb_wide = $signed({dir_yb_s1[CW-1], dir_yb_s1});
  wire signed [DW-1:0] zb_wide = $signed({dir_zb_s1[CW-1], dir_zb_s1});

  wire signed [DW-1:0] dx_fwd = xb_wide - xa_wide;
  wire signed [DW-1:0] dy_fwd = yb_wide - ya_wide;
  wire signed [DW-1:0] dz_fwd = zb_wide - za_wide;
  wire signed [DW-1:0] dx_rev = xa_wide - xb_wide;
  wire signed [DW-1:0] dy_rev = ya_wide - yb_wide;
  wire signed [DW-1:0] dz_rev = za_wide - zb_wide;

  reg signed [DW-1:0] dx_s2;
  reg signed [DW-1:0] dy_s2;
  reg signed [DW-1:0] dz_s2;
  reg [DW-1:0] adx_s2;
  reg [DW-1:0] ady_s2;
  reg [DW-1:0] adz_s2;
  reg [CW-1:0] xa_s2;
  reg [CW-1:0] ya_s2;
  reg [CW-1:0] za_s2;

  always @(posedge clk) begin
    dx_s2  <= dx_fwd;
    dy_s2  <= dy_fwd;
    dz_s2  <= dz_fwd;
    adx_s2 <= dx_fwd[DW-1] ? dx_rev : dx_fwd;
    ady_s2 <= dy_fwd[DW-1] ? dy_rev : dy_fwd;
    adz_s2 <= dz_fwd[DW-1] ? dz_rev : dz_fwd;
    xa_s2  <= dir_xa_s1;
    ya_s2  <= dir_ya_s1;
    za_s2  <= dir_za_s1;
  end

  // ===========================================================================
  // Stage 3: dominant axis and renaming
  // ===========================================================================
  wire x_dominant = (adx_s2 >= ady_s2) && (adx_s2 >= adz_s2);
  wire y_dominant = !x_dominant && (ady_s2 >= adz_s2);

  reg [1:0] axis_s3;
  reg signed [DW-1:0] du_s3;
  reg signed [DW-1:0] dv_s3;
  reg signed [DW-1:0] dw_s3;
  reg [DW-1:0] adu_s3;
  reg [DW-1:0] adv_s3;
  reg [DW-1:0] adw_s3;
  reg signed [CW-1:0] ua_s3;
  reg signed [CW-1:0] va_s3;
  reg signed [CW-1:0] wa_s3;
  reg [PW-1:0] nu_s3;
  reg [PW-1:0] nv_s3;
  reg [PW-1:0] nw_s3;

  always @(posedge clk) begin
    if (x_dominant) begin
      axis_s3 <= AO_AXIS_X;
      du_s3   <= dx_s2;
      dv_s3   <= dy_s2;
      dw_s3   <= dz_s2;
      adu_s3  <= adx_s2;
      adv_s3  <= ady_s2;
      adw_s3  <= adz_s2;
      ua_s3   <= xa_s2;
      va_s3   <= ya_s2;
      wa_s3   <= za_s2;
      nu_s3   <= NX_P;
      nv_s3   <= NY_P;
      nw_s3   <= NZ_P;
    end else if (y_dominant) begin
      axis_s3 <= AO_AXIS_Y;
      du_s3   <= dy_s2;
      dv_s3   <= dx_s2;
      dw_s3   <= dz_s2;
      adu_s3  <= ady_s2;
      adv_s3  <= adx_s2;
      adw_s3  <= adz_s2;
      ua_s3   <= ya_s2;
      va_s3   <= xa_s2;
      wa_s3   <= za_s2;
      nu_s3   <= NY_P;
      nv_s3   <= NX_P;
      nw_s3   <= NZ_P;
    end else begin
      axis_s3 <= AO_AXIS_Z;
      du_s3   <= dz_s2;
      dv_s3   <= dx_s2;
      dw_s3   <= dy_s2;
      adu_s3  <= adz_s2;
      adv_s3  <= adx_s2;
      adw_s3  <= ady_s2;
      ua_s3   <= za_s2;
      va_s3   <= xa_s2;
      wa_s3   <= ya_s2;
      nu_s3   <= NZ_P;
      nv_s3   <= NX_P;
      nw_s3   <= NY_P;
    end
  end

  // ===========================================================================
  // Stage 4: normalization, midpoint
  // ===========================================================================
  wire du_zero_s4;
  wire dv_zero_s4;
  wire dw_zero_s4;

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_u (
      .clk     (clk),
      .fn_value(adu_s3),
      .fn_mant (dir_du_mant_s4),
      .fn_exp  (dir_du_exp_s4),
      .fn_zero (du_zero_s4)
  );

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_v (
      .clk     (clk),
      .fn_value(adv_s3),
      .fn_mant (dir_dv_mant_s4),
      .fn_exp  (dir_dv_exp_s4),
      .fn_zero (dv_zero_s4)
  );

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_w (
      .clk     (clk),
      .fn_value(adw_s3),
      .fn_mant (dir_dw_mant_s4),
      .fn_exp  (dir_dw_exp_s4),
      .fn_zero (dw_zero_s4)
  );

  wire neg_s3 = du_s3[DW-1];
  wire signed [EDGE_W-1:0] va_edge = $signed({va_s3[CW-1], va_s3});
  wire signed [EDGE_W-1:0] wa_edge = $signed({wa_s3[CW-1], wa_s3});
  wire signed [EDGE_W-1:0] v_far = $signed({{(EDGE_W - PW - FW) {1'b0}}, nv_s3, {FW{1'b0}}});
  wire signed [EDGE_W-1:0] w_far = $signed({{(EDGE_W - PW - FW) {1'b0}}, nw_s3, {FW{1'b0}}});
  wire signed [DW:0] dv_wide = $signed({dv_s3[DW-1], dv_s3});
  wire signed [DW:0] dw_wide = $signed({dw_s3[DW-1], dw_s3});
  wire signed [UM2_W-1:0] ua_twice = $signed({ua_s3[CW-1], ua_s3, 1'b0});
  wire signed [UM2_W-1:0] du_wide = $signed({du_s3[DW-1], du_s3});

  reg [1:0] axis_s4;
  reg neg_s4;
  reg flip_v_s4;
  reg flip_w_s4;
  reg v_out_s4;
  reg w_out_s4;
  reg [CW-1:0] ua_s4;
  reg [CW-1:0] va_s4;
  reg [CW-1:0] wa_s4;
  reg [UM2_W-1:0] um2_s4;
  reg [DW-1:0] span_s4;
  reg signed [DW:0] xv_s4;
  reg signed [DW:0] xw_s4;
  reg [PW-1:0] nu_last_s4;
  reg [PW-1:0] nv_s4;
  reg [PW-1:0] nw_s4;

  always @(posedge clk) begin
    axis_s4    <= axis_s3;
    neg_s4     <= neg_s3;
    flip_v_s4  <= neg_s3 ^ dv_s3[DW-1];
    flip_w_s4  <= neg_s3 ^ dw_s3[DW-1];
    v_out_s4   <= (va_edge <= $signed(NEAR_EDGE)) || (va_edge >= v_far);
    w_out_s4   <= (wa_edge <= $signed(NEAR_EDGE)) || (wa_edge >= w_far);
    ua_s4      <= ua_s3;
    va_s4      <= va_s3;
    wa_s4      <= wa_s3;
    um2_s4     <= ua_twice + du_wide;
    span_s4    <= adu_s3;
    xv_s4      <= neg_s3 ? -dv_wide : dv_wide;
    xw_s4      <= neg_s3 ? -dw_wide : dw_wide;
    nu_last_s4 <= nu_s3 - 1'b1;
    nv_s4      <= nv_s3;
    nw_s4      <= nw_s3;
  end

  // TOF center, stages 2 to 4
  wire [TOF_C_W:0] tof_product_s4;

  ao_setup_mul #(
      .A_W(TOF_BIN_W),
      .B_W(AO_TOFREG_W + 1)
  ) u_mul_tof_c (
      .clk        (clk),
      .mul_a      (dir_tof_s1),
      .mul_b      ({1'b0, reg_tof_bin}),
      .mul_product(tof_product_s4)
  );

  wire signed [TOF_C_W-1:0] tof_c_s4 = tof_product_s4[TOF_C_W-1:0];
  wire signed [  TOF_C_W:0] tof_c_wide = $signed({tof_c_s4[TOF_C_W-1], tof_c_s4});

  assign dir_dv_zero_s4    = dv_zero_s4;
  assign dir_dw_zero_s4    = dw_zero_s4;
  assign dir_degenerate_s4 = du_zero_s4 || (dv_zero_s4 && v_out_s4) || (dw_zero_s4 && w_out_s4);
  assign dir_axis_s4       = axis_s4;
  assign dir_neg_s4        = neg_s4;
  assign dir_flip_v_s4     = flip_v_s4;
  assign dir_flip_w_s4     = flip_w_s4;
  assign dir_ua_s4         = ua_s4;
  assign dir_va_s4         = va_s4;
  assign dir_wa_s4         = wa_s4;
  assign dir_um2_s4        = um2_s4;
  assign dir_span_s4       = span_s4;
  assign dir_xv_s4         = xv_s4;
  assign dir_xw_s4         = xw_s4;
  assign dir_nu_last_s4    = nu_last_s4;
  assign dir_nv_s4         = nv_s4;
  assign dir_nw_s4         = nw_s4;
  assign dir_tof_c_s4      = tof_c_s4;
  assign dir_tof_cn_s4     = neg_s4 ? -tof_c_wide : tof_c_wide;

endmodule
