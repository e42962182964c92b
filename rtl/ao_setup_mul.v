// =============================================================================
// ao_setup_mul.v : three-stage signed multiply from unsigned pieces
// =============================================================================
module ao_setup_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 16
) (
    clk,
    mul_a,
    mul_b,
    mul_product
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output wire [A_W+B_W-1:0] mul_product;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer A_LO_W = A_W / 2;
  localparam integer A_HI_W = A_W - A_LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer P_W = A_W + B_W;
  localparam integer LOW_W = A_LO_W + B_W;
  localparam integer HIGH_W = A_HI_W + B_W;

  // ===========================================================================
  // Stage 1: unsigned piece products and sign corrections
  // ===========================================================================
  // Both operands are signed. The pieces multiply their unsigned bits, so
  // that no multiplier sees a sign extension, and a sign bit instead takes
  // the other operand away from the upper half of the product.
  wire [A_LO_W-1:0] a_lo = mul_a[A_LO_W-1:0];
  wire [A_HI_W-1:0] a_hi = mul_a[A_W-1:A_LO_W];
  wire [B_LO_W-1:0] b_lo = mul_b[B_LO_W-1:0];
  wire [B_HI_W-1:0] b_hi = mul_b[B_W-1:B_LO_W];
  wire a_neg = mul_a[A_W-1];
  wire b_neg = mul_b[B_W-1];

  reg [A_LO_W+B_LO_W-1:0] ll_s1;
  reg [A_LO_W+B_HI_W-1:0] lh_s1;
  reg [A_HI_W+B_LO_W-1:0] hl_s1;
  reg [A_HI_W+B_HI_W-1:0] hh_s1;
  reg [A_LO_W-1:0] low_fix_s1;
  reg [HIGH_W-1:0] high_fix_s1;

  wire [HIGH_W-1:0] b_fix = a_neg ? {mul_b, {A_HI_W{1'b0}}} : {HIGH_W{1'b0}};
  wire [HIGH_W-1:0] a_fix = b_neg ? {a_hi, {B_W{1'b0}}} : {HIGH_W{1'b0}};

  always @(posedge clk) begin
    ll_s1       <= {{B_LO_W{1'b0}}, a_lo} * {{A_LO_W{1'b0}}, b_lo};
    lh_s1       <= {{B_HI_W{1'b0}}, a_lo} * {{A_LO_W{1'b0}}, b_hi};
    hl_s1       <= {{B_LO_W{1'b0}}, a_hi} * {{A_HI_W{1'b0}}, b_lo};
    hh_s1       <= {{B_HI_W{1'b0}}, a_hi} * {{A_HI_W{1'b0}}, b_hi};
    low_fix_s1  <= b_neg ? a_lo : {A_LO_W{1'b0}};
    high_fix_s1 <= b_fix + a_fix;
  end

  // ===========================================================================
  // Stage 2: low and high halves of a times b
  // ===========================================================================
  reg  [ LOW_W-1:0] low_s2;
  reg  [HIGH_W-1:0] high_s2;

  wire [ LOW_W-1:0] ll_part = {{(LOW_W - A_LO_W - B_LO_W) {1'b0}}, ll_s1};
  wire [ LOW_W-1:0] lh_part = {lh_s1, {B_LO_W{1'b0}}};
  wire [ LOW_W-1:0] low_fix_part = {low_fix_s1, {B_W{1'b0}}};
  wire [HIGH_W-1:0] hl_part = {{(HIGH_W - A_HI_W - B_LO_W) {1'b0}}, hl_s1};
  wire [HIGH_W-1:0] hh_part = {hh_s1, {B_LO_W{1'b0}}};

  always @(posedge clk) begin
    low_s2  <= ll_part + lh_part - low_fix_part;
    high_s2 <= hl_part + hh_part - high_fix_s1;
  end

  // ===========================================================================
  // Stage 3: product
  // ===========================================================================
  reg  [P_W-1:0] product_s3;

  wire [P_W-1:0] low_wide = {{A_HI_W{low_s2[LOW_W-1]}}, low_s2};
  wire [P_W-1:0] high_wide = {high_s2, {A_LO_W{1'b0}}};

  always @(posedge clk) begin
    product_s3 <= high_wide + low_wide;
  end

  assign mul_product = product_s3;

endmodule
