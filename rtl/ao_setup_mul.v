// =============================================================================
// ao_setup_mul.v : two-stage signed multiply in four pieces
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

  input clk;
  input [A_W-1:0] mul_a;
  input [B_W-1:0] mul_b;
  output [A_W+B_W-1:0] mul_product;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Both operands are signed. Each is cut into an unsigned low half and a
  // signed high half, so no piece product is wider than about 16 x 16.
  localparam integer A_LO_W = A_W / 2;
  localparam integer A_HI_W = A_W - A_LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer P_W = A_W + B_W;
  localparam integer LL_W = A_LO_W + B_LO_W;
  localparam integer LH_W = A_LO_W + B_HI_W + 1;
  localparam integer HL_W = A_HI_W + B_LO_W + 1;
  localparam integer HH_W = A_HI_W + B_HI_W;

  // ===========================================================================
  // Stage 1: piece products
  // ===========================================================================
  wire [LL_W-1:0] ll_a = {{B_LO_W{1'b0}}, mul_a[A_LO_W-1:0]};
  wire [LL_W-1:0] ll_b = {{A_LO_W{1'b0}}, mul_b[B_LO_W-1:0]};
  wire signed [LH_W-1:0] lh_a = $signed({{(B_HI_W + 1) {1'b0}}, mul_a[A_LO_W-1:0]});
  wire signed [LH_W-1:0] lh_b = $signed({{(A_LO_W + 1) {mul_b[B_W-1]}}, mul_b[B_W-1:B_LO_W]});
  wire signed [HL_W-1:0] hl_a = $signed({{(B_LO_W + 1) {mul_a[A_W-1]}}, mul_a[A_W-1:A_LO_W]});
  wire signed [HL_W-1:0] hl_b = $signed({{(A_HI_W + 1) {1'b0}}, mul_b[B_LO_W-1:0]});
  wire signed [HH_W-1:0] hh_a = $signed({{B_HI_W{mul_a[A_W-1]}}, mul_a[A_W-1:A_LO_W]});
  wire signed [HH_W-1:0] hh_b = $signed({{A_HI_W{mul_b[B_W-1]}}, mul_b[B_W-1:B_LO_W]});

  reg [LL_W-1:0] ll_s1;
  reg signed [LH_W-1:0] lh_s1;
  reg signed [HL_W-1:0] hl_s1;
  reg signed [HH_W-1:0] hh_s1;

  always @(posedge clk) begin
    ll_s1 <= ll_a * ll_b;
    lh_s1 <= lh_a * lh_b;
    hl_s1 <= hl_a * hl_b;
    hh_s1 <= hh_a * hh_b;
  end

  // ===========================================================================
  // Stage 2: product
  // ===========================================================================
  // The low-low piece is unsigned and below the high-high piece, so the two
  // are joined without an add.
  wire signed [P_W-1:0] outer_part = $signed({hh_s1, ll_s1});
  wire signed [P_W-1:0] lh_part = $signed(
      {{(P_W - LH_W - B_LO_W) {lh_s1[LH_W-1]}}, lh_s1, {B_LO_W{1'b0}}}
  );
  wire signed [P_W-1:0] hl_part = $signed(
      {{(P_W - HL_W - A_LO_W) {hl_s1[HL_W-1]}}, hl_s1, {A_LO_W{1'b0}}}
  );

  reg signed [P_W-1:0] product_s2;

  always @(posedge clk) begin
    product_s2 <= outer_part + lh_part + hl_part;
  end

  assign mul_product = product_s2;

endmodule
