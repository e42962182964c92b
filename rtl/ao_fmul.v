// =============================================================================
// ao_fmul.v : float multiply
// =============================================================================
module ao_fmul (
    clk,
    fm_a_mant,
    fm_a_exp,
    fm_a_zero,
    fm_b_mant,
    fm_b_exp,
    fm_b_zero,
    fm_mant,
    fm_exp,
    fm_zero
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [AO_MANT_W-1:0] fm_a_mant;
  input signed [AO_EXP_W-1:0] fm_a_exp;
  input fm_a_zero;
  input [AO_MANT_W-1:0] fm_b_mant;
  input signed [AO_EXP_W-1:0] fm_b_exp;
  input fm_b_zero;
  output [AO_MANT_W-1:0] fm_mant;
  output signed [AO_EXP_W-1:0] fm_exp;
  output fm_zero;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // The b mantissa is cut into three pieces, so that no piece multiplies
  // more than 9 bits of b in one stage.
  localparam integer LOW_W = 9;
  localparam integer MID_W = 8;
  localparam integer HIGH_W = AO_MANT_W - LOW_W - MID_W;
  localparam integer PROD_W = 2 * AO_MANT_W;
  localparam integer LOW_PROD_W = AO_MANT_W + LOW_W;
  localparam integer MID_PROD_W = AO_MANT_W + MID_W;
  localparam integer HIGH_PROD_W = AO_MANT_W + HIGH_W;
  localparam integer MID_LSB = LOW_W;
  localparam integer HIGH_LSB = LOW_W + MID_W;

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================
  reg [LOW_PROD_W-1:0] low_prod_s1;
  reg [MID_PROD_W-1:0] mid_prod_s1;
  reg [HIGH_PROD_W-1:0] high_prod_s1;
  reg signed [AO_EXP_W-1:0] exp_sum_s1;
  reg signed [AO_EXP_W-1:0] exp_carry_s1;
  reg zero_s1;

  always @(posedge clk) begin
    low_prod_s1  <= fm_a_mant * fm_b_mant[LOW_W-1:0];
    mid_prod_s1  <= fm_a_mant * fm_b_mant[MID_LSB+:MID_W];
    high_prod_s1 <= fm_a_mant * fm_b_mant[HIGH_LSB+:HIGH_W];
    exp_sum_s1   <= fm_a_exp + fm_b_exp + AO_MANT_W[AO_EXP_W-1:0] - 1'sd1;
    exp_carry_s1 <= fm_a_exp + fm_b_exp + AO_MANT_W[AO_EXP_W-1:0];
    zero_s1      <= fm_a_zero | fm_b_zero;
  end

  // ===========================================================================
  // Stage 2: sum and one-bit normalization
  // ===========================================================================
  // Both exponents are formed in stage 1, so the product carry only selects.
  wire [PROD_W-1:0] product = {{(PROD_W - LOW_PROD_W) {1'b0}}, low_prod_s1}
                            + {{(PROD_W - MID_PROD_W - MID_LSB) {1'b0}}, mid_prod_s1, {MID_LSB{1'b0}}}
                            + {high_prod_s1, {HIGH_LSB{1'b0}}};
  wire product_carry = product[PROD_W-1];

  reg [AO_MANT_W-1:0] mant_s2;
  reg signed [AO_EXP_W-1:0] exp_s2;
  reg zero_s2;

  always @(posedge clk) begin
    if (zero_s1) begin
      mant_s2 <= {AO_MANT_W{1'b0}};
      exp_s2  <= {AO_EXP_W{1'b0}};
    end else begin
      mant_s2 <= product_carry ? product[PROD_W-1-:AO_MANT_W] : product[PROD_W-2-:AO_MANT_W];
      exp_s2  <= product_carry ? exp_carry_s1 : exp_sum_s1;
    end
    zero_s2 <= zero_s1;
  end

  assign fm_mant = mant_s2;
  assign fm_exp  = exp_s2;
  assign fm_zero = zero_s2;

endmodule
