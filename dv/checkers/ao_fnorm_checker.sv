// =============================================================================
// ao_fnorm_checker.sv : normalizer output contract
// =============================================================================
module ao_fnorm_checker #(
    parameter integer MANT_W = 25,
    parameter integer EXP_W  = 10
) (
    input wire                     clk,
    input wire        [MANT_W-1:0] fn_mant,
    input wire signed [ EXP_W-1:0] fn_exp,
    input wire                     fn_zero
);

  // The normalizer has no reset, so its output register holds a defined
  // value only from the first edge on.
  logic primed = 1'b0;

  always_ff @(posedge clk) primed <= 1'b1;

  // ===========================================================================
  // Zero and normalized results
  // ===========================================================================
  a_zero_exponent :
  assert property (@(posedge clk) disable iff (!primed) fn_zero |-> fn_exp == '0);

  a_zero_mantissa :
  assert property (@(posedge clk) disable iff (!primed) fn_zero |-> fn_mant == '0);

  a_leading_one :
  assert property (@(posedge clk) disable iff (!primed) !fn_zero |-> fn_mant[MANT_W-1]);

endmodule

bind ao_fnorm ao_fnorm_checker #(
    .MANT_W(AO_MANT_W),
    .EXP_W (AO_EXP_W)
) u_ao_fnorm_checker (
    .clk    (clk),
    .fn_mant(fn_mant),
    .fn_exp (fn_exp),
    .fn_zero(fn_zero)
);
