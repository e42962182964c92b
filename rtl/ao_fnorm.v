// =============================================================================
// ao_fnorm.v : float normalization of an unsigned integer
// =============================================================================
module ao_fnorm #(
    parameter integer IN_W = 48
) (
    clk,
    fn_value,
    fn_mant,
    fn_exp,
    fn_zero
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [IN_W-1:0] fn_value;
  output [AO_MANT_W-1:0] fn_mant;
  output signed [AO_EXP_W-1:0] fn_exp;
  output fn_zero;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer WORK_W = (IN_W > AO_MANT_W) ? IN_W : AO_MANT_W;
  localparam integer COUNT_W = $clog2(WORK_W + 1);

  // ===========================================================================
  // Leading zero count
  // ===========================================================================
  function automatic [COUNT_W-1:0] leading_zeros;
    input [WORK_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = WORK_W[COUNT_W-1:0];
      found = 1'b0;
      for (bit_index = WORK_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (value[bit_index] && !found) begin
          leading_zeros = WORK_W[COUNT_W-1:0] - 1'b1 - bit_index[COUNT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  localparam integer EXP_TOP_INT = WORK_W - AO_MANT_W;
  localparam [AO_EXP_W-1:0] EXP_TOP = EXP_TOP_INT[AO_EXP_W-1:0];

  wire [WORK_W-1:0] value_wide = {{(WORK_W - IN_W) {1'b0}}, fn_value};
  wire [COUNT_W-1:0] zero_count = leading_zeros(value_wide);
  wire value_zero = ~|fn_value;
  wire [AO_EXP_W-1:0] exp_value = EXP_TOP - {{(AO_EXP_W - COUNT_W) {1'b0}}, zero_count};

  // Only the top bits form the mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORK_W-1:0] value_shifted = value_wide << zero_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Output register
  // ===========================================================================
  reg [AO_MANT_W-1:0] mant_s1;
  reg signed [AO_EXP_W-1:0] exp_s1;
  reg zero_s1;

  always @(posedge clk) begin
    mant_s1 <= value_shifted[WORK_W-1-:AO_MANT_W];
    exp_s1  <= value_zero ? {AO_EXP_W{1'b0}} : exp_value;
    zero_s1 <= value_zero;
  end

  assign fn_mant = mant_s1;
  assign fn_exp  = exp_s1;
  assign fn_zero = zero_s1;

endmodule
