// =============================================================================
// ao_sweep_sens_free.sv : sens datapath with a free exponent for zero scale
// =============================================================================
// With FREE set, a zero SENS_SCALE reaches the datapath with a new free
// exponent every cycle, as a normalize with any exponent for zero would give.

module ao_sweep_sens_free #(
    parameter int FREE = 0
) (
    input  logic               clk,
    input  logic        [31:0] sen_acc,
    input  logic        [24:0] sen_scale_mant,
    input  logic signed [ 9:0] sen_scale_exp,
    input  logic               sen_scale_zero,
    output logic        [15:0] sen_out
);

  // Left undriven here, the proof script makes it a free input
  logic signed [9:0] free_exp;
  logic signed [9:0] scale_exp;

  assign scale_exp = ((FREE != 0) && sen_scale_zero) ? free_exp : sen_scale_exp;

  ao_sweep_sens u_sens (
      .clk           (clk),
      .sen_acc       (sen_acc),
      .sen_scale_mant(sen_scale_mant),
      .sen_scale_exp (scale_exp),
      .sen_scale_zero(sen_scale_zero),
      .sen_out       (sen_out)
  );

endmodule
