// =============================================================================
// ao_fnorm_free.sv : normalize with a free exponent for zero
// =============================================================================
// Stands in for ao_fnorm on both sides of the equivalence proofs, so that
// their net names match. The proof script renames the RTL module to
// ao_fnorm_core. With AO_FNORM_FREE, on the free side, a zero result gets a
// new free exponent every cycle.

module ao_fnorm #(
    parameter int IN_W = 48
) (
    clk,
    fn_value,
    fn_mant,
    fn_exp,
    fn_zero
);

  `include "ao_defs.vh"

  input logic clk;
  input logic [IN_W-1:0] fn_value;
  output logic [AO_MANT_W-1:0] fn_mant;
  output logic [AO_EXP_W-1:0] fn_exp;
  output logic fn_zero;

  // Left undriven here, the proof script makes it a free input
  logic [AO_EXP_W-1:0] free_exp;
  logic [AO_EXP_W-1:0] core_exp;

  ao_fnorm_core #(
      .IN_W(IN_W)
  ) u_core (
      .clk     (clk),
      .fn_value(fn_value),
      .fn_mant (fn_mant),
      .fn_exp  (core_exp),
      .fn_zero (fn_zero)
  );

`ifdef AO_FNORM_FREE
  assign fn_exp = fn_zero ? free_exp : core_exp;
`else
  assign fn_exp = core_exp;
`endif

endmodule
