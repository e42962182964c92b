// =============================================================================
// ao_motion_cordic.v : pipelined CORDIC, one iteration a stage
// =============================================================================
module ao_motion_cordic #(
    parameter integer VECTORING = 0
) (
    clk,
    cor_x_in,
    cor_y_in,
    cor_z_in,
    cor_x,
    cor_y,
    cor_z
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  `include "ao_motion_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = AO_MC_CORDIC_W;
  localparam integer ZW = AO_MC_CORDIC_Z_W;
  localparam integer ITER = AO_MC_CORDIC_ITER;

  input wire clk;
  input wire [W-1:0] cor_x_in;
  input wire [W-1:0] cor_y_in;
  input wire [ZW-1:0] cor_z_in;
  output wire [W-1:0] cor_x;
  output wire [W-1:0] cor_y;
  output wire [ZW-1:0] cor_z;

  // ===========================================================================
  // Iterations
  // ===========================================================================
  // Rotation mode drives z towards zero and vectoring mode drives y towards
  // zero. Both take the same step, so only the choice of direction differs.
  wire [ W*(ITER+1)-1:0] x_chain;
  wire [ W*(ITER+1)-1:0] y_chain;
  wire [ZW*(ITER+1)-1:0] z_chain;

  assign x_chain[W-1:0]  = cor_x_in;
  assign y_chain[W-1:0]  = cor_y_in;
  assign z_chain[ZW-1:0] = cor_z_in;

  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      localparam [ZW-1:0] ATAN = AO_MC_ATAN_TABLE[i*ZW+:ZW];

      wire signed [W-1:0] x = x_chain[i*W+:W];
      wire signed [W-1:0] y = y_chain[i*W+:W];
      wire [ZW-1:0] z = z_chain[i*ZW+:ZW];
      wire [W-1:0] x_step = x >>> i;
      wire [W-1:0] y_step = y >>> i;
      wire counter = (VECTORING != 0) ? y[W-1] : !z[ZW-1];

      reg [W-1:0] x_q;
      reg [W-1:0] y_q;
      reg [ZW-1:0] z_q;

      always @(posedge clk) begin
        if (counter) begin
          x_q <= x - y_step;
          y_q <= y + x_step;
          z_q <= z - ATAN;
        end else begin
          x_q <= x + y_step;
          y_q <= y - x_step;
          z_q <= z + ATAN;
        end
      end

      assign x_chain[(i+1)*W+:W]   = x_q;
      assign y_chain[(i+1)*W+:W]   = y_q;
      assign z_chain[(i+1)*ZW+:ZW] = z_q;
    end
  endgenerate

  assign cor_x = x_chain[ITER*W+:W];
  assign cor_y = y_chain[ITER*W+:W];
  assign cor_z = z_chain[ITER*ZW+:ZW];

endmodule
