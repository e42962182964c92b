// =============================================================================
// ao_recip.v : table-seeded Newton reciprocal
// =============================================================================
module ao_recip (
    clk,
    rcp_in_mant,
    rcp_in_exp,
    rcp_mant,
    rcp_exp
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [AO_MANT_W-1:0] rcp_in_mant;
  input signed [AO_EXP_W-1:0] rcp_in_exp;
  output [AO_MANT_W-1:0] rcp_mant;
  output signed [AO_EXP_W-1:0] rcp_exp;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // For every mantissa from 2^24 to 2^25 - 1 the estimate stays below 2^26
  // and the correction factor below 2^27. Every product is taken in four
  // pieces of at most 14 x 14 bits.
  localparam integer ITERATIONS = 2;
  localparam integer EST_W = 26;
  localparam integer CORR_W = 27;
  localparam integer SEED_SHIFT = 16;
  localparam integer MANT_LO_W = 13;
  localparam integer MANT_HI_W = AO_MANT_W - MANT_LO_W;
  localparam integer EST_LO_W = 13;
  localparam integer EST_HI_W = EST_W - EST_LO_W;
  localparam integer CORR_LO_W = 14;
  localparam integer CORR_HI_W = CORR_W - CORR_LO_W;
  localparam integer CHECK_W = AO_MANT_W + EST_W;
  localparam integer SCALE_W = EST_W + CORR_W;
  localparam integer CHECK_SHIFT = 24;
  localparam integer SCALE_SHIFT = 26;
  localparam integer COUNT_W = 5;
  localparam integer EXP_BIAS_INT = -(50 + 24);
  localparam [AO_EXP_W-1:0] EXP_BIAS = EXP_BIAS_INT[AO_EXP_W-1:0];
  localparam integer EST_TOP_INT = EST_W - 1;
  localparam [AO_EXP_W-1:0] EST_TOP = EST_TOP_INT[AO_EXP_W-1:0];

  // ===========================================================================
  // Stage 1: seed
  // ===========================================================================
  wire [AO_RECIP_SEED_W-1:0] seed;

  ao_recip_seed_rom u_seed_rom (
      .srom_index(rcp_in_mant[AO_MANT_W-2-:AO_RECIP_SEED_BITS]),
      .srom_seed (seed)
  );

  reg [AO_MANT_W-1:0] in_mant_s1;
  reg [EST_W-1:0] seed_est_s1;
  reg [AO_EXP_W-1:0] in_exp_s1;

  always @(posedge clk) begin
    in_mant_s1  <= rcp_in_mant;
    seed_est_s1 <= {seed, {SEED_SHIFT{1'b0}}};
    in_exp_s1   <= EXP_BIAS - rcp_in_exp;
  end

  // ===========================================================================
  // Newton iterations, five stages each
  // ===========================================================================
  wire [AO_MANT_W-1:0] iter_mant[0:ITERATIONS];
  wire [EST_W-1:0] iter_est[0:ITERATIONS];
  wire [AO_EXP_W-1:0] iter_exp[0:ITERATIONS];

  assign iter_mant[0] = in_mant_s1;
  assign iter_est[0]  = seed_est_s1;
  assign iter_exp[0]  = in_exp_s1;

  genvar iter;
  generate
    for (iter = 0; iter < ITERATIONS; iter = iter + 1) begin : g_newton
      reg [AO_MANT_W-1:0] mant_s1;
      reg [AO_MANT_W-1:0] mant_s2;
      reg [AO_MANT_W-1:0] mant_s3;
      reg [AO_MANT_W-1:0] mant_s4;
      reg [AO_MANT_W-1:0] mant_s5;
      reg [EST_W-1:0] est_s1;
      reg [EST_W-1:0] est_s2;
      reg [EST_W-1:0] est_s3;
      reg [AO_EXP_W-1:0] exp_s1;
      reg [AO_EXP_W-1:0] exp_s2;
      reg [AO_EXP_W-1:0] exp_s3;
      reg [AO_EXP_W-1:0] exp_s4;
      reg [AO_EXP_W-1:0] exp_s5;
      reg [MANT_LO_W+EST_LO_W-1:0] check_ll_s1;
      reg [MANT_LO_W+EST_HI_W-1:0] check_lh_s1;
      reg [MANT_HI_W+EST_LO_W-1:0] check_hl_s1;
      reg [MANT_HI_W+EST_HI_W-1:0] check_hh_s1;
      reg [CORR_W-1:0] check_s2;
      reg [CORR_W-1:0] corr_s3;
      reg [EST_LO_W+CORR_LO_W-1:0] scale_ll_s4;
      reg [EST_LO_W+CORR_HI_W-1:0] scale_lh_s4;
      reg [EST_HI_W+CORR_LO_W-1:0] scale_hl_s4;
      reg [EST_HI_W+CORR_HI_W-1:0] scale_hh_s4;
      reg [EST_W-1:0] est_s5;

      wire [MANT_LO_W-1:0] mant_lo = iter_mant[iter][MANT_LO_W-1:0];
      wire [MANT_HI_W-1:0] mant_hi = iter_mant[iter][AO_MANT_W-1:MANT_LO_W];
      wire [EST_LO_W-1:0] est_lo = iter_est[iter][EST_LO_W-1:0];
      wire [EST_HI_W-1:0] est_hi = iter_est[iter][EST_W-1:EST_LO_W];
      wire [CORR_LO_W-1:0] corr_lo = corr_s3[CORR_LO_W-1:0];
      wire [CORR_HI_W-1:0] corr_hi = corr_s3[CORR_W-1:CORR_LO_W];

      // The outer pieces do not overlap, so they are joined without an add.
      wire [CHECK_W-1:0] check_sum = {check_hh_s1, check_ll_s1}
          + {{(CHECK_W - MANT_LO_W - EST_HI_W - EST_LO_W) {1'b0}}, check_lh_s1, {EST_LO_W{1'b0}}}
          + {{(CHECK_W - MANT_HI_W - EST_LO_W - MANT_LO_W) {1'b0}}, check_hl_s1, {MANT_LO_W{1'b0}}};
      wire [SCALE_W-1:0] scale_sum = {scale_hh_s4, scale_ll_s4}
          + {{(SCALE_W - EST_LO_W - CORR_HI_W - CORR_LO_W) {1'b0}}, scale_lh_s4, {CORR_LO_W{1'b0}}}
          + {{(SCALE_W - EST_HI_W - CORR_LO_W - EST_LO_W) {1'b0}}, scale_hl_s4, {EST_LO_W{1'b0}}};

      wire [MANT_LO_W+EST_LO_W-1:0] est_lo_wide = {{MANT_LO_W{1'b0}}, est_lo};
      wire [MANT_LO_W+EST_HI_W-1:0] est_hi_wide = {{MANT_LO_W{1'b0}}, est_hi};
      wire [MANT_HI_W+EST_LO_W-1:0] est_lo_high = {{MANT_HI_W{1'b0}}, est_lo};
      wire [MANT_HI_W+EST_HI_W-1:0] est_hi_high = {{MANT_HI_W{1'b0}}, est_hi};
      wire [EST_LO_W+CORR_LO_W-1:0] corr_lo_wide = {{EST_LO_W{1'b0}}, corr_lo};
      wire [EST_LO_W+CORR_HI_W-1:0] corr_hi_wide = {{EST_LO_W{1'b0}}, corr_hi};
      wire [EST_HI_W+CORR_LO_W-1:0] corr_lo_high = {{EST_HI_W{1'b0}}, corr_lo};
      wire [EST_HI_W+CORR_HI_W-1:0] corr_hi_high = {{EST_HI_W{1'b0}}, corr_hi};

      always @(posedge clk) begin
        check_ll_s1 <= {{EST_LO_W{1'b0}}, mant_lo} * est_lo_wide;
        check_lh_s1 <= {{EST_HI_W{1'b0}}, mant_lo} * est_hi_wide;
        check_hl_s1 <= {{EST_LO_W{1'b0}}, mant_hi} * est_lo_high;
        check_hh_s1 <= {{EST_HI_W{1'b0}}, mant_hi} * est_hi_high;
        mant_s1     <= iter_mant[iter];
        est_s1      <= iter_est[iter];
        exp_s1      <= iter_exp[iter];

        check_s2    <= check_sum[CHECK_SHIFT+:CORR_W];
        mant_s2     <= mant_s1;
        est_s2      <= est_s1;
        exp_s2      <= exp_s1;

        corr_s3     <= {CORR_W{1'b0}} - check_s2;
        mant_s3     <= mant_s2;
        est_s3      <= est_s2;
        exp_s3      <= exp_s2;

        scale_ll_s4 <= {{CORR_LO_W{1'b0}}, est_s3[EST_LO_W-1:0]} * corr_lo_wide;
        scale_lh_s4 <= {{CORR_HI_W{1'b0}}, est_s3[EST_LO_W-1:0]} * corr_hi_wide;
        scale_hl_s4 <= {{CORR_LO_W{1'b0}}, est_s3[EST_W-1:EST_LO_W]} * corr_lo_high;
        scale_hh_s4 <= {{CORR_HI_W{1'b0}}, est_s3[EST_W-1:EST_LO_W]} * corr_hi_high;
        mant_s4     <= mant_s3;
        exp_s4      <= exp_s3;

        est_s5      <= scale_sum[SCALE_SHIFT+:EST_W];
        mant_s5     <= mant_s4;
        exp_s5      <= exp_s4;
      end

      assign iter_mant[iter+1] = mant_s5;
      assign iter_est[iter+1]  = est_s5;
      assign iter_exp[iter+1]  = exp_s5;
    end
  endgenerate

  // ===========================================================================
  // Final stage: normalize the estimate
  // ===========================================================================
  function automatic [COUNT_W-1:0] leading_zeros;
    input [EST_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = EST_W[COUNT_W-1:0];
      found = 1'b0;
      for (bit_index = EST_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (value[bit_index] && !found) begin
          leading_zeros = EST_W[COUNT_W-1:0] - 1'b1 - bit_index[COUNT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [EST_W-1:0] est_final = iter_est[ITERATIONS];
  wire [COUNT_W-1:0] est_zeros = leading_zeros(est_final);
  wire [AO_EXP_W-1:0] exp_final = iter_exp[ITERATIONS] + EST_TOP
                                - {{(AO_EXP_W - COUNT_W) {1'b0}}, est_zeros};

  // The lowest bit falls off the mantissa.
  wire [EST_W-1:0] est_shifted = est_final << est_zeros;

  reg [AO_MANT_W-1:0] mant_out;
  reg signed [AO_EXP_W-1:0] exp_out;

  always @(posedge clk) begin
    mant_out <= est_shifted[EST_W-1-:AO_MANT_W];
    exp_out  <= exp_final;
  end

  assign rcp_mant = mant_out;
  assign rcp_exp  = exp_out;

endmodule
