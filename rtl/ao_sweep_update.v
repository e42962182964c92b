// =============================================================================
// ao_sweep_update.v : one voxel of the update product
// =============================================================================
module ao_sweep_update (
    input  wire        clk,
    input  wire [15:0] upd_x,
    input  wire [31:0] upd_acc,
    input  wire [15:0] upd_inv,
    input  wire        upd_keep,
    input  wire [ 5:0] reg_update_shift,
    output reg  [15:0] upd_x_new,
    output reg         upd_sat
);

  `undef AO_DEFS_VH
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  always @(posedge clk) begin
    x_s1   <= upd_x;
    acc_s1 <= upd_acc;
    inv_s1 <= upd_inv;
  end

  // ===========================================================================
  // x times acc, two 16 x 16 products
  // ===========================================================================
  reg [PP_W-1:0] xa_low_s2;
  reg [PP_W-1:0] xa_high_s2;
  reg [AO_VOXEL_W-1:0] inv_s2;
  reg [XA_W-1:0] xa_s3;
  reg [AO_VOXEL_W-1:0] inv_s3;

  always @(posedge clk) begin
    xa_low_s2  <= x_s1 * acc_s1[HALF_W-1:0];
    xa_high_s2 <= x_s1 * acc_s1[AO_ACC_W-1:HALF_W];
    inv_s2     <= inv_s1;
    xa_s3      <= {xa_high_s2, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, xa_low_s2};
    inv_s3     <= inv_s2;
  end

  // ===========================================================================
  // times invsens, three 16 x 16 products
  // ===========================================================================
  reg [  PP_W-1:0] part0_s4;
  reg [  PP_W-1:0] part1_s4;
  reg [  PP_W-1:0] part2_s4;
  reg [  XA_W-1:0] part01_s5;
  reg [  PP_W-1:0] part2_s5;
  reg [PROD_W-1:0] prod_s6;

  always @(posedge clk) begin
    part0_s4  <= xa_s3[HALF_W-1:0] * inv_s3;
    part1_s4  <= xa_s3[2*HALF_W-1:HALF_W] * inv_s3;
    part2_s4  <= xa_s3[XA_W-1:2*HALF_W] * inv_s3;
    part01_s5 <= {part1_s4, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, part0_s4};
    part2_s5  <= part2_s4;
    prod_s6   <= {part2_s5, {PP_W{1'b0}}} + {{HALF_W{1'b0}}, part01_s5};
  end

  // ===========================================================================
  // Rounding shift and saturation
  // ===========================================================================
  // The product is shifted with one guard bit below it, so bit 0 of the
  // result is the rounding bit and is zero for a shift of zero.
  wire [PROD_W:0] shifted;
  reg [AO_VOXEL_W-1:0] quot_s7;
  reg round_s7;
  reg over_s7;

  assign shifted = {prod_s6, 1'b0} >> reg_update_shift;

  always @(posedge clk) begin
    quot_s7  <= shifted[AO_VOXEL_W:1];
    round_s7 <= shifted[0];
    over_s7  <= |shifted[PROD_W:AO_VOXEL_W+1];
  end

  // keep flag and x wait for the result
  reg [7:1] keep_pipe;
  reg [AO_VOXEL_W-1:0] x_pipe[2:7];
  integer i;

  always @(posedge clk) begin
    keep_pipe <= {keep_pipe[6:1], upd_keep};
    x_pipe[2] <= x_s1;
    for (i = 3; i <= 7; i = i + 1) begin
      x_pipe[i] <= x_pipe[i-1];
    end
  end

  wire [AO_VOXEL_W:0] rounded;
  wire saturate;

  assign rounded  = {1'b0, quot_s7} + {{AO_VOXEL_W{1'b0}}, round_s7};
  assign saturate = over_s7 || rounded[AO_VOXEL_W];

  always @(posedge clk) begin
    if (keep_pipe[7]) begin
      upd_x_new <= x_pipe[7];
      upd_sat   <= 1'b0;
    end else begin
      upd_x_new <= saturate ? {AO_VOXEL_W{1'b1}} : rounded[AO_VOXEL_W-1:0];
      upd_sat   <= saturate;
    end
  end

endmodule
