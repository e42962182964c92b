// =============================================================================
// ao_sweep_sens.v : one voxel of the inverse sensitivity
// =============================================================================
module ao_sweep_sens (
    clk,
    sen_acc,
    sen_scale_mant,
    sen_scale_exp,
    sen_scale_zero,
    sen_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [31:0] sen_acc;
  input wire [24:0] sen_scale_mant;
  input wire signed [ 9:0] sen_scale_exp;
  input wire sen_scale_zero;
  output reg [15:0] sen_out;

  localparam integer ST_NORM = 1 + AO_FNORM_LATENCY;
  localparam integer ST_RCP = ST_NORM + AO_RECIP_LATENCY;
  localparam signed [AO_EXP_W-1:0] SHIFT_LIMIT = 63;
  localparam integer SHIFT_W = 6;

  integer i;

  // ===========================================================================
  // Input register and norm
  // ===========================================================================
  reg [AO_ACC_W-1:0] acc_s1;
  wire [AO_MANT_W-1:0] acc_mant;
  wire signed [AO_EXP_W-1:0] acc_exp;
  wire acc_zero;

  always @(posedge clk) begin
    acc_s1 <= sen_acc;
  end

  ao_fnorm #(
      .IN_W(AO_ACC_W)
  ) u_norm_acc (
      .clk     (clk),
      .fn_value(acc_s1),
      .fn_mant (acc_mant),
      .fn_exp  (acc_exp),
      .fn_zero (acc_zero)
  );

  // ===========================================================================
  // Reciprocal and scale
  // ===========================================================================
  // The reciprocal of a zero sum is not defined, so its result is dropped by
  // the zero flag that travels beside it.
  wire [AO_MANT_W-1:0] rcp_mant;
  wire signed [AO_EXP_W-1:0] rcp_exp;
  reg [ST_RCP:ST_NORM+1] zero_pipe;
  wire [AO_MANT_W-1:0] ratio_mant;
  wire signed [AO_EXP_W-1:0] ratio_exp;
  wire ratio_zero;

  ao_recip u_recip (
      .clk        (clk),
      .rcp_in_mant(acc_mant),
      .rcp_in_exp (acc_exp),
      .rcp_mant   (rcp_mant),
      .rcp_exp    (rcp_exp)
  );

  always @(posedge clk) begin
    zero_pipe[ST_NORM+1] <= acc_zero;
    for (i = ST_NORM + 2; i <= ST_RCP; i = i + 1) begin
      zero_pipe[i] <= zero_pipe[i-1];
    end
  end

  ao_fmul u_mul_scale (
      .clk      (clk),
      .fm_a_mant(sen_scale_mant),
      .fm_a_exp (sen_scale_exp),
      .fm_a_zero(sen_scale_zero),
      .fm_b_mant(rcp_mant),
      .fm_b_exp (rcp_exp),
      .fm_b_zero(zero_pipe[ST_RCP]),
      .fm_mant  (ratio_mant),
      .fm_exp   (ratio_exp),
      .fm_zero  (ratio_zero)
  );

  // ===========================================================================
  // Rounding shift and saturation
  // ===========================================================================
  // The mantissa is shifted with one guard bit below it, so bit 0 of the
  // result is the rounding bit.
  wire signed [AO_EXP_W-1:0] shift_neg;
  wire [AO_MANT_W:0] shifted;
  reg [AO_VOXEL_W-1:0] quot_c1;
  reg round_c1;
  reg over_c1;
  reg force_zero_c1;
  reg force_max_c1;

  assign shift_neg = -ratio_exp;
  assign shifted   = {ratio_mant, 1'b0} >> shift_neg[SHIFT_W-1:0];

  always @(posedge clk) begin
    quot_c1       <= shifted[AO_VOXEL_W:1];
    round_c1      <= shifted[0];
    over_c1       <= |shifted[AO_MANT_W:AO_VOXEL_W+1];
    force_zero_c1 <= ratio_zero || (!ratio_exp[AO_EXP_W-1] ? 1'b0 : (shift_neg > SHIFT_LIMIT));
    force_max_c1  <= !ratio_zero && !ratio_exp[AO_EXP_W-1];
  end

  wire [AO_VOXEL_W:0] rounded;

  assign rounded = {1'b0, quot_c1} + {{AO_VOXEL_W{1'b0}}, round_c1};

  always @(posedge clk) begin
    if (force_zero_c1) begin
      sen_out <= {AO_VOXEL_W{1'b0}};
    end else if (force_max_c1 || over_c1 || rounded[AO_VOXEL_W]) begin
      sen_out <= {AO_VOXEL_W{1'b1}};
    end else begin
      sen_out <= rounded[AO_VOXEL_W-1:0];
    end
  end

endmodule
