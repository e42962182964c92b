// =============================================================================
// ao_motion_pose_matrix.v : quaternion norm and rotation matrix pipeline
// =============================================================================

module ao_motion_pose_matrix (
    clk,
    pm_quat_s1,
    pm_load_s5,
    pm_norm_s6,
    pm_matrix_s6
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer QUAT_W = AO_MC_QUAT_W;
  localparam integer QUAT_BUS_W = AO_MC_QUAT_BUS_W;
  localparam integer MAT_W = AO_MC_MAT_W;
  localparam integer MATRIX_W = AO_MC_MATRIX_W;

  // Operands split into a signed high and an unsigned low half
  localparam integer LOW_W = QUAT_W / 2;
  localparam integer HIGH_W = QUAT_W - LOW_W;
  localparam integer PART_LOW_W = QUAT_W + LOW_W + 1;
  localparam integer PART_HIGH_W = QUAT_W + HIGH_W;
  localparam integer PRODUCT_W = 2 * QUAT_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer WIDE_W = PRODUCT_W + 2;

  // Elements are exact in Q.44 and rounded to Q.24
  localparam integer ROUND_SHIFT = 2 * AO_MC_QUAT_FRAC - AO_MC_MAT_FRAC;
  localparam [WIDE_W-1:0] ONE_Q44 = {
    {(WIDE_W - 2 * AO_MC_QUAT_FRAC - 1) {1'b0}}, 1'b1, {(2 * AO_MC_QUAT_FRAC) {1'b0}}
  };
  localparam [WIDE_W-1:0] HALF_ULP = {
    {(WIDE_W - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Quaternion components by their slot on the bus, w in the top slot
  localparam integer Q_W = 3;
  localparam integer Q_X = 2;
  localparam integer Q_Y = 1;
  localparam integer Q_Z = 0;

  localparam integer P_WW = 0;
  localparam integer P_XX = 1;
  localparam integer P_YY = 2;
  localparam integer P_ZZ = 3;
  localparam integer P_XY = 4;
  localparam integer P_WZ = 5;
  localparam integer P_XZ = 6;
  localparam integer P_WY = 7;
  localparam integer P_YZ = 8;
  localparam integer P_WX = 9;
  localparam integer PRODUCTS = 10;

  // Operand slots, product k in word k
  localparam [32*PRODUCTS-1:0] OPERAND_A = {Q_W, Q_Y, Q_W, Q_X, Q_W, Q_X, Q_Z, Q_Y, Q_X, Q_W};
  localparam [32*PRODUCTS-1:0] OPERAND_B = {Q_X, Q_Z, Q_Y, Q_Z, Q_Z, Q_Y, Q_Z, Q_Y, Q_X, Q_W};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [QUAT_BUS_W-1:0] pm_quat_s1;
  input wire pm_load_s5;
  output reg [AO_MC_NORM_W:0] pm_norm_s6;
  output reg [MATRIX_W-1:0] pm_matrix_s6;

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: split multiplies
  // ---------------------------------------------------------------------------
  // Each product takes its own copy of its operands in stage 2, because a
  // component of the word feeds up to seven multipliers.
  reg [QUAT_W-1:0] pm_op_a_s2[0:PRODUCTS-1];
  reg [QUAT_W-1:0] pm_op_b_s2[0:PRODUCTS-1];
  reg signed [PART_LOW_W-1:0] pm_low_s3[0:PRODUCTS-1];
  reg signed [PART_HIGH_W-1:0] pm_high_s3[0:PRODUCTS-1];
  reg signed [PRODUCT_W-1:0] pm_product_s4[0:PRODUCTS-1];

  genvar product;
  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_product
      localparam integer A = OPERAND_A[32*product+:32];
      localparam integer B = OPERAND_B[32*product+:32];

      wire signed [QUAT_W-1:0] op_a_s2 = pm_op_a_s2[product];
      wire signed [LOW_W:0] op_b_low_s2 = {1'b0, pm_op_b_s2[product][LOW_W-1:0]};
      wire signed [HIGH_W-1:0] op_b_high_s2 = pm_op_b_s2[product][QUAT_W-1:LOW_W];
      wire signed [PRODUCT_W-1:0] sum_s3;

      always @(posedge clk) begin
        pm_op_a_s2[product] <= pm_quat_s1[A*QUAT_W+:QUAT_W];
        pm_op_b_s2[product] <= pm_quat_s1[B*QUAT_W+:QUAT_W];
      end

      always @(posedge clk) begin
        pm_low_s3[product]  <= op_a_s2 * op_b_low_s2;
        pm_high_s3[product] <= op_a_s2 * op_b_high_s2;
      end

      assign sum_s3 = {pm_high_s3[product], {LOW_W{1'b0}}} +
          {{(PRODUCT_W - PART_LOW_W) {pm_low_s3[product][PART_LOW_W-1]}}, pm_low_s3[product]};

      always @(posedge clk) begin
        pm_product_s4[product] <= sum_s3;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 4: pair sums
  // ---------------------------------------------------------------------------
  function [SUM_W-1:0] widen;
    input [PRODUCT_W-1:0] value;
    begin
      widen = {value[PRODUCT_W-1], value};
    end
  endfunction

  // The norm takes w^2 + x^2 and the first diagonal sum y^2 + z^2
  reg [SUM_W-1:0] pm_norm_wx_s5;
  reg [SUM_W-1:0] pm_diag_s5[0:2];
  reg [SUM_W-1:0] pm_off_s5[0:5];

  // Off-diagonal order: M01, M02, M10, M12, M20, M21
  always @(posedge clk) begin
    pm_norm_wx_s5 <= widen(pm_product_s4[P_WW]) + widen(pm_product_s4[P_XX]);
    pm_diag_s5[0] <= widen(pm_product_s4[P_YY]) + widen(pm_product_s4[P_ZZ]);
    pm_diag_s5[1] <= widen(pm_product_s4[P_XX]) + widen(pm_product_s4[P_ZZ]);
    pm_diag_s5[2] <= widen(pm_product_s4[P_XX]) + widen(pm_product_s4[P_YY]);
    pm_off_s5[0]  <= widen(pm_product_s4[P_XY]) - widen(pm_product_s4[P_WZ]);
    pm_off_s5[1]  <= widen(pm_product_s4[P_XZ]) + widen(pm_product_s4[P_WY]);
    pm_off_s5[2]  <= widen(pm_product_s4[P_XY]) + widen(pm_product_s4[P_WZ]);
    pm_off_s5[3]  <= widen(pm_product_s4[P_YZ]) - widen(pm_product_s4[P_WX]);
    pm_off_s5[4]  <= widen(pm_product_s4[P_XZ]) - widen(pm_product_s4[P_WY]);
    pm_off_s5[5]  <= widen(pm_product_s4[P_YZ]) + widen(pm_product_s4[P_WX]);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: norm and rounded elements
  // ---------------------------------------------------------------------------
  // Squares are never negative, so the norm sums are read unsigned.
  wire [AO_MC_NORM_W:0] pm_norm_s5;

  assign pm_norm_s5 = {1'b0, pm_norm_wx_s5[SUM_W-2:0]} + {1'b0, pm_diag_s5[0][SUM_W-2:0]};

  // rnd(1 - 2 s, 20) on the diagonal and rnd(2 s, 20) off it
  function [MAT_W-1:0] diagonal;
    input [SUM_W-1:0] sum;
    reg [WIDE_W-1:0] exact;
    begin
      exact = ONE_Q44 + HALF_ULP - {sum, 1'b0};
      diagonal = exact[ROUND_SHIFT+:MAT_W];
    end
  endfunction

  function [MAT_W-1:0] off_diagonal;
    input [SUM_W-1:0] sum;
    reg [WIDE_W-1:0] exact;
    begin
      exact = {sum, 1'b0} + HALF_ULP;
      off_diagonal = exact[ROUND_SHIFT+:MAT_W];
    end
  endfunction

  wire [MATRIX_W-1:0] pm_matrix_s5;

  assign pm_matrix_s5 = {
    diagonal(pm_diag_s5[2]),
    off_diagonal(pm_off_s5[5]),
    off_diagonal(pm_off_s5[4]),
    off_diagonal(pm_off_s5[3]),
    diagonal(pm_diag_s5[1]),
    off_diagonal(pm_off_s5[2]),
    off_diagonal(pm_off_s5[1]),
    off_diagonal(pm_off_s5[0]),
    diagonal(pm_diag_s5[0])
  };

  // The result waits here until the pose is written to the queue
  always @(posedge clk) begin
    if (pm_load_s5) begin
      pm_norm_s6   <= pm_norm_s5;
      pm_matrix_s6 <= pm_matrix_s5;
    end
  end

  // Sign bit of the norm sum is always zero
  wire unused_norm_sign;
  assign unused_norm_sign = pm_norm_wx_s5[SUM_W-1];

endmodule
