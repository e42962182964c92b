// =============================================================================
// ao_lane_scale.v : sens build scale from mult and length
// =============================================================================
module ao_lane_scale (
    clk,
    rst_n,
    scale_in_valid,
    scale_in_tag,
    scale_in_mult,
    scale_in_len,
    reg_acc_frac,
    scale_out_valid,
    scale_out_tag,
    scale_out_mant,
    scale_out_shift
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ML_W = AO_MULT_W + AO_LEN_W;
  localparam integer MUL_A_W = AO_MULT_W + 1;
  localparam integer MUL_B_W = AO_LEN_W + 1;
  localparam integer SEXP_W = 12;
  localparam signed [SEXP_W-1:0] EXP_BIAS = 60;
  localparam signed [SEXP_W-1:0] SHIFT_LIMIT = 63;

  input wire clk;
  input wire rst_n;
  input wire scale_in_valid;
  input wire [AO_TAG_W-1:0] scale_in_tag;
  input wire [AO_MULT_W-1:0] scale_in_mult;
  input wire [AO_LEN_W-1:0] scale_in_len;
  input wire [AO_SHIFT_W-1:0] reg_acc_frac;
  output wire scale_out_valid;
  output wire [AO_TAG_W-1:0] scale_out_tag;
  output reg [AO_MANT_W-1:0] scale_out_mant;
  output reg [AO_SHIFT_W-1:0] scale_out_shift;

  integer                       stage;

  // -----------------------------------------------------------------------------
  // Stages 1 to 3: mult x length
  // -----------------------------------------------------------------------------
  // The signed multiplier gets both operands with a zero sign bit, so its
  // sign corrections are constant zero and only the unsigned pieces remain.
  reg                           scale_valid_s1;
  reg                           scale_valid_s2;
  reg                           scale_valid_s3;
  reg     [       AO_TAG_W-1:0] scale_tag_s1;
  reg     [       AO_TAG_W-1:0] scale_tag_s2;
  reg     [       AO_TAG_W-1:0] scale_tag_s3;
  wire    [MUL_A_W+MUL_B_W-1:0] scale_product_s3;
  wire    [           ML_W-1:0] scale_ml_s3 = scale_product_s3[ML_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s1 <= 1'b0;
      scale_valid_s2 <= 1'b0;
      scale_valid_s3 <= 1'b0;
    end else begin
      scale_valid_s1 <= scale_in_valid;
      scale_valid_s2 <= scale_valid_s1;
      scale_valid_s3 <= scale_valid_s2;
    end
  end

  always @(posedge clk) begin
    scale_tag_s1 <= scale_in_tag;
    scale_tag_s2 <= scale_tag_s1;
    scale_tag_s3 <= scale_tag_s2;
  end

  ao_setup_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul_ml (
      .clk        (clk),
      .mul_a      ({1'b0, scale_in_mult}),
      .mul_b      ({1'b0, scale_in_len}),
      .mul_product(scale_product_s3)
  );

  // -----------------------------------------------------------------------------
  // Normalization
  // -----------------------------------------------------------------------------
  reg                  scale_valid_pipe[0:AO_FNORM_LATENCY-1];
  reg  [ AO_TAG_W-1:0] scale_tag_pipe  [0:AO_FNORM_LATENCY-1];
  wire [AO_MANT_W-1:0] fn_mant;
  wire [ AO_EXP_W-1:0] fn_exp;
  wire                 fn_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < AO_FNORM_LATENCY; stage = stage + 1) begin
        scale_valid_pipe[stage] <= 1'b0;
      end
    end else begin
      scale_valid_pipe[0] <= scale_valid_s3;
      for (stage = 1; stage < AO_FNORM_LATENCY; stage = stage + 1) begin
        scale_valid_pipe[stage] <= scale_valid_pipe[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    scale_tag_pipe[0] <= scale_tag_s3;
    for (stage = 1; stage < AO_FNORM_LATENCY; stage = stage + 1) begin
      scale_tag_pipe[stage] <= scale_tag_pipe[stage-1];
    end
  end

  ao_fnorm #(
      .IN_W(ML_W)
  ) u_fnorm (
      .clk     (clk),
      .fn_value(scale_ml_s3),
      .fn_mant (fn_mant),
      .fn_exp  (fn_exp),
      .fn_zero (fn_zero)
  );

  // -----------------------------------------------------------------------------
  // Output stage: clamps, mantissa and shift
  // -----------------------------------------------------------------------------
  // The exponent is raised by ACC_FRAC - 60 before it becomes a shift.
  wire signed [SEXP_W-1:0] scale_exp = {{(SEXP_W - AO_EXP_W) {fn_exp[AO_EXP_W-1]}}, fn_exp} +
      $signed(
      {{(SEXP_W - AO_SHIFT_W) {1'b0}}, reg_acc_frac}
  ) - EXP_BIAS;
  wire [SEXP_W-1:0] scale_exp_neg = -scale_exp;
  reg scale_valid_out;
  reg [AO_TAG_W-1:0] scale_tag_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_out <= 1'b0;
    end else begin
      scale_valid_out <= scale_valid_pipe[AO_FNORM_LATENCY-1];
    end
  end

  always @(posedge clk) begin
    scale_tag_out <= scale_tag_pipe[AO_FNORM_LATENCY-1];
    if (fn_zero || (scale_exp < -SHIFT_LIMIT)) begin
      scale_out_mant  <= {AO_MANT_W{1'b0}};
      scale_out_shift <= {AO_SHIFT_W{1'b0}};
    end else if (scale_exp > $signed({SEXP_W{1'b0}})) begin
      scale_out_mant  <= {AO_MANT_W{1'b1}};
      scale_out_shift <= {AO_SHIFT_W{1'b0}};
    end else begin
      scale_out_mant  <= fn_mant;
      scale_out_shift <= scale_exp_neg[AO_SHIFT_W-1:0];
    end
  end

  assign scale_out_valid = scale_valid_out;
  assign scale_out_tag   = scale_tag_out;

  // Shifts past 63 were cut to zero above, and the product of two values
  // with a zero sign bit leaves its top two bits zero.
  wire unused_bits = &{1'b0, scale_exp_neg[SEXP_W-1:AO_SHIFT_W],
                           scale_product_s3[MUL_A_W+MUL_B_W-1:ML_W]};

endmodule
