// =============================================================================
// ao_setup_recip.v : reciprocals of the direction and clip factors
// =============================================================================
module ao_setup_recip (
    clk,
    inv_du_mant_s4,
    inv_du_exp_s4,
    inv_dv_mant_s4,
    inv_dv_exp_s4,
    inv_dw_mant_s4,
    inv_dw_exp_s4,
    inv_du_mant_s16,
    inv_du_exp_s16,
    inv_rdu_mant_s16,
    inv_rdu_exp_s16,
    inv_kv_mant_s18,
    inv_kv_exp_s18,
    inv_kw_mant_s18,
    inv_kw_exp_s18
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MW = AO_MANT_W;
  localparam integer EW = AO_EXP_W;

  input clk;
  input [MW-1:0] inv_du_mant_s4;
  input [EW-1:0] inv_du_exp_s4;
  input [MW-1:0] inv_dv_mant_s4;
  input [EW-1:0] inv_dv_exp_s4;
  input [MW-1:0] inv_dw_mant_s4;
  input [EW-1:0] inv_dw_exp_s4;
  input [MW-1:0] inv_du_mant_s16;
  input [EW-1:0] inv_du_exp_s16;
  output [MW-1:0] inv_rdu_mant_s16;
  output [EW-1:0] inv_rdu_exp_s16;
  output [MW-1:0] inv_kv_mant_s18;
  output [EW-1:0] inv_kv_exp_s18;
  output [MW-1:0] inv_kw_mant_s18;
  output [EW-1:0] inv_kw_exp_s18;

  // ===========================================================================
  // Stages 5 to 16: reciprocals of |du|, |dv|, |dw|
  // ===========================================================================
  wire [MW-1:0] rdv_mant_s16;
  wire [MW-1:0] rdw_mant_s16;
  wire [EW-1:0] rdv_exp_s16;
  wire [EW-1:0] rdw_exp_s16;

  ao_recip u_recip_u (
      .clk        (clk),
      .rcp_in_mant(inv_du_mant_s4),
      .rcp_in_exp (inv_du_exp_s4),
      .rcp_mant   (inv_rdu_mant_s16),
      .rcp_exp    (inv_rdu_exp_s16)
  );

  ao_recip u_recip_v (
      .clk        (clk),
      .rcp_in_mant(inv_dv_mant_s4),
      .rcp_in_exp (inv_dv_exp_s4),
      .rcp_mant   (rdv_mant_s16),
      .rcp_exp    (rdv_exp_s16)
  );

  ao_recip u_recip_w (
      .clk        (clk),
      .rcp_in_mant(inv_dw_mant_s4),
      .rcp_in_exp (inv_dw_exp_s4),
      .rcp_mant   (rdw_mant_s16),
      .rcp_exp    (rdw_exp_s16)
  );

  // ===========================================================================
  // Stages 17 to 18: K = |du / dc| for the field-of-view clip
  // ===========================================================================
  // A nonzero |du| never meets a zero factor here, and an event with du zero
  // is dropped at the end, so both zero flags stay low.
  ao_fmul u_mul_kv (
      .clk      (clk),
      .fm_a_mant(inv_du_mant_s16),
      .fm_a_exp (inv_du_exp_s16),
      .fm_a_zero(1'b0),
      .fm_b_mant(rdv_mant_s16),
      .fm_b_exp (rdv_exp_s16),
      .fm_b_zero(1'b0),
      .fm_mant  (inv_kv_mant_s18),
      .fm_exp   (inv_kv_exp_s18),
      .fm_zero  ()
  );

  ao_fmul u_mul_kw (
      .clk      (clk),
      .fm_a_mant(inv_du_mant_s16),
      .fm_a_exp (inv_du_exp_s16),
      .fm_a_zero(1'b0),
      .fm_b_mant(rdw_mant_s16),
      .fm_b_exp (rdw_exp_s16),
      .fm_b_zero(1'b0),
      .fm_mant  (inv_kw_mant_s18),
      .fm_exp   (inv_kw_exp_s18),
      .fm_zero  ()
  );

endmodule
