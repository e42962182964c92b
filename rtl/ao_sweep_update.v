// =============================================================================
// ao_sweep_update.v : one voxel of the update product
// =============================================================================
module ao_sweep_update (
    clk,
    upd_x,
    upd_acc,
    upd_inv,
    upd_keep,
    reg_update_shift,
    upd_x_new,
    upd_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [15:0] upd_x;
  input wire [31:0] upd_acc;
  input wire [15:0] upd_inv;
  input wire upd_keep;
  input wire [5:0] reg_update_shift;
  output reg [15:0] upd_x_new;
  output reg upd_sat;

  localparam integer HALF_W = 16;
  localparam integer XA_W = AO_VOXEL_W + AO_ACC_W;
  localparam integer PROD_W = XA_W + AO_VOXEL_W;
  localparam integer PP_W = 2 * HALF_W;

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg [AO_VOXEL_W-1:0] x_s1;
  reg [  AO_ACC_W-1:0] acc_s1;
  reg [AO_VOXEL_W-1:0] inv_s1;
  reg [           8:1] keep_pipe;

  always @(posedge clk) begin
    x_s1   <= upd_x;
    acc_s1 <= upd_acc;
    inv_s1 <= upd_inv;
  end

  // ===========================================================================
  // x times acc, two 16 x 16 products
  // ===========================================================================
  // The high product is formed one stage after the low one, so that x drives
  // one multiplier at a time.
  reg [      PP_W-1:0] xa_low_s2;
  reg [AO_VOXEL_W-1:0] x_s2;
  reg [    HALF_W-1:0] acc_high_s2;
  reg [AO_VOXEL_W-1:0] inv_s2;
  reg [      PP_W-1:0] xa_low_s3;
  reg [      PP_W-1:0] xa_high_s3;
  reg [AO_VOXEL_W-1:0] inv_s3;
  reg [      XA_W-1:0] xa_s4;
  reg [AO_VOXEL_W-1:0] inv_s4;
  reg [AO_VOXEL_W-1:0] inv_mid_s4;

  always @(posedge clk) begin
    xa_low_s2   <= x_s1 * acc_s1[HALF_W-1:0];
    x_s2        <= x_s1;
    acc_high_s2 <= acc_s1[AO_ACC_W-1:HALF_W];
    inv_s2      <= inv_s1;
    xa_low_s3   <= xa_low_s2;
    xa_high_s3  <= x_s2 * acc_high_s2;
    inv_s3      <= inv_s2;
    xa_s4       <= {xa_high_s3, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, xa_low_s3};
    inv_s4      <= inv_s3;
    inv_mid_s4  <= keep_pipe[3] ? {AO_VOXEL_W{1'b0}} : inv_s3;
  end

  // ===========================================================================
  // times invsens, three 16 x 16 products
  // ===========================================================================
  // The top product is formed one stage later, beside the first sum, so that
  // inv_s4 drives one multiplier instead of three. The middle product takes
  // its own copy, zero for a kept voxel, whose product is not used. Being
  // different, the copy is not merged with inv_s4.
  reg [      PP_W-1:0] part0_s5;
  reg [      PP_W-1:0] part1_s5;
  reg [    HALF_W-1:0] xa_top_s5;
  reg [AO_VOXEL_W-1:0] inv_s5;
  reg [      XA_W-1:0] part01_s6;
  reg [      PP_W-1:0] part2_s6;
  reg [    PROD_W-1:0] prod_s7;

  always @(posedge clk) begin
    part0_s5  <= xa_s4[HALF_W-1:0] * inv_s4;
    part1_s5  <= xa_s4[2*HALF_W-1:HALF_W] * inv_mid_s4;
    xa_top_s5 <= xa_s4[XA_W-1:2*HALF_W];
    inv_s5    <= inv_s4;
    part01_s6 <= {part1_s5, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, part0_s5};
    part2_s6  <= xa_top_s5 * inv_s5;
    prod_s7   <= {part2_s6, {PP_W{1'b0}}} + {{HALF_W{1'b0}}, part01_s6};
  end

  // ===========================================================================
  // Rounding shift and saturation
  // ===========================================================================
  // The product is shifted with one guard bit below it, so bit 0 of the
  // result is the rounding bit and is zero for a shift of zero.
  wire [PROD_W:0] shifted;
  reg [AO_VOXEL_W-1:0] quot_s8;
  reg round_s8;
  reg over_s8;

  assign shifted = {prod_s7, 1'b0} >> reg_update_shift;

  always @(posedge clk) begin
    quot_s8  <= shifted[AO_VOXEL_W:1];
    round_s8 <= shifted[0];
    over_s8  <= |shifted[PROD_W:AO_VOXEL_W+1];
  end

  // keep flag and x wait for the result
  reg [AO_VOXEL_W-1:0] x_pipe[3:8];
  integer i;

  always @(posedge clk) begin
    keep_pipe <= {keep_pipe[7:1], upd_keep};
    x_pipe[3] <= x_s2;
    for (i = 4; i <= 8; i = i + 1) begin
      x_pipe[i] <= x_pipe[i-1];
    end
  end

  wire [AO_VOXEL_W:0] rounded;
  wire saturate;

  assign rounded  = {1'b0, quot_s8} + {{AO_VOXEL_W{1'b0}}, round_s8};
  assign saturate = over_s8 || rounded[AO_VOXEL_W];

  always @(posedge clk) begin
    if (keep_pipe[8]) begin
      upd_x_new <= x_pipe[8];
      upd_sat   <= 1'b0;
    end else begin
      upd_x_new <= saturate ? {AO_VOXEL_W{1'b1}} : rounded[AO_VOXEL_W-1:0];
      upd_sat   <= saturate;
    end
  end

endmodule
