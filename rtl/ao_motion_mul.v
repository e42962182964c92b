// =============================================================================
// ao_motion_mul.v : two-stage signed sum of products
// =============================================================================
module ao_motion_mul #(
    parameter integer A_W    = 16,
    parameter integer B_W    = 16,
    parameter integer P_W    = 32,
    parameter integer TERMS  = 1,
    parameter integer SQUARE = 0,
    parameter integer NEGATE = 0
) (
    clk,
    mul_a,
    mul_b,
    mul_addend,
    mul_sum
);

  input wire clk;
  input wire [TERMS*A_W-1:0] mul_a;
  input wire [TERMS*B_W-1:0] mul_b;
  input wire [P_W-1:0] mul_addend;
  output wire [P_W-1:0] mul_sum;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Each operand splits into an unsigned low piece and a signed high piece,
  // so every piece product is at most 17 x 17 bits signed.
  localparam integer A_LO_W = A_W / 2;
  localparam integer A_HI_W = A_W - A_LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer LL_W = A_LO_W + B_LO_W + 2;
  localparam integer LH_W = A_LO_W + 1 + B_HI_W;
  localparam integer HL_W = A_HI_W + B_LO_W + 1;
  localparam integer HH_W = A_HI_W + B_HI_W;

  // ===========================================================================
  // Stage 1: piece products
  // ===========================================================================
  reg  [      P_W-1:0] addend_s1;
  wire [P_W*TERMS-1:0] term_value;

  always @(posedge clk) begin
    addend_s1 <= mul_addend;
  end

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [A_W-1:0] a = mul_a[term*A_W+:A_W];
      wire signed [A_LO_W:0] a_lo = {1'b0, a[A_LO_W-1:0]};
      wire signed [A_HI_W-1:0] a_hi = a[A_W-1:A_LO_W];

      reg signed [LL_W-1:0] ll_s1;
      reg signed [LH_W-1:0] lh_s1;
      reg signed [HH_W-1:0] hh_s1;

      wire [P_W-1:0] ll_wide = {{(P_W - LL_W) {ll_s1[LL_W-1]}}, ll_s1};
      wire [P_W-1:0] lh_wide = {{(P_W - LH_W) {lh_s1[LH_W-1]}}, lh_s1};
      wire [P_W-1:0] hh_wide = {{(P_W - HH_W) {hh_s1[HH_W-1]}}, hh_s1};
      wire [P_W-1:0] product;

      if (SQUARE != 0) begin : g_square
        // The cross piece counts twice, so it moves up one more bit.
        always @(posedge clk) begin
          ll_s1 <= a_lo * a_lo;
          lh_s1 <= a_lo * a_hi;
          hh_s1 <= a_hi * a_hi;
        end

        assign product = (hh_wide << (2 * A_LO_W)) + (lh_wide << (A_LO_W + 1)) + ll_wide;
      end else begin : g_product
        wire [B_W-1:0] b = mul_b[term*B_W+:B_W];
        wire signed [B_LO_W:0] b_lo = {1'b0, b[B_LO_W-1:0]};
        wire signed [B_HI_W-1:0] b_hi = b[B_W-1:B_LO_W];

        reg signed [HL_W-1:0] hl_s1;
        wire [P_W-1:0] hl_wide = {{(P_W - HL_W) {hl_s1[HL_W-1]}}, hl_s1};

        always @(posedge clk) begin
          ll_s1 <= a_lo * b_lo;
          lh_s1 <= a_lo * b_hi;
          hl_s1 <= a_hi * b_lo;
          hh_s1 <= a_hi * b_hi;
        end

        assign product = (hh_wide << (A_LO_W + B_LO_W))
                       + (hl_wide << A_LO_W)
                       + (lh_wide << B_LO_W)
                       + ll_wide;
      end

      if (((NEGATE >> term) % 2) == 1) begin : g_negate
        assign term_value[term*P_W+:P_W] = {P_W{1'b0}} - product;
      end else begin : g_keep
        assign term_value[term*P_W+:P_W] = product;
      end
    end
  endgenerate

  // ===========================================================================
  // Stage 2: sum
  // ===========================================================================
  wire [P_W*(TERMS+1)-1:0] partial;
  reg  [          P_W-1:0] sum_s2;

  assign partial[P_W-1:0] = addend_s1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_sum
      assign partial[(term+1)*P_W+:P_W] = partial[term*P_W+:P_W] + term_value[term*P_W+:P_W];
    end
  endgenerate

  always @(posedge clk) begin
    sum_s2 <= partial[TERMS*P_W+:P_W];
  end

  assign mul_sum = sum_s2;

endmodule
