// =============================================================================
// ao_motion_recip.v : table-seeded Newton reciprocal of an integer
// =============================================================================
module ao_motion_recip #(
    parameter integer IN_W = 29
) (
    clk,
    rcp_in,
    rcp_y,
    rcp_p
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Y_W = AO_MC_RECIP_Y_W;
  localparam integer EXP_W = AO_MC_RECIP_EXP_W;
  localparam integer FRAC = AO_MC_SEED_FRAC;
  localparam integer STEPS = AO_MC_NEWTON_STEPS;
  localparam integer ML = AO_MC_MUL_LATENCY;

  input wire clk;
  input wire [IN_W-1:0] rcp_in;
  output wire [Y_W-1:0] rcp_y;
  output wire [EXP_W-1:0] rcp_p;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // The mantissa m and the estimate y enter the products with a zero sign
  // bit. The check m y stays below 2^64 and the scaled estimate below 2^63.
  localparam integer OP_W = Y_W + 1;
  localparam integer CHECK_W = 2 * OP_W;
  localparam integer T_W = CHECK_W - 2 - FRAC;
  localparam integer SCALE_W = OP_W + T_W + 1;
  localparam integer SEED_W = FRAC;
  localparam integer INDEX_W = 6;
  localparam integer TOP_INT = Y_W - 1;
  localparam [EXP_W-1:0] TOP = TOP_INT[EXP_W-1:0];

  function automatic [EXP_W-1:0] msb;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      msb = {EXP_W{1'b0}};
      for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          msb = bit_index[EXP_W-1:0];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Stage 1: leading one
  // ===========================================================================
  reg [ IN_W-1:0] value_s1;
  reg [EXP_W-1:0] p_s1;

  always @(posedge clk) begin
    value_s1 <= rcp_in;
    p_s1     <= msb(rcp_in);
  end

  // ===========================================================================
  // Stage 2: normalize to [2^31, 2^32)
  // ===========================================================================
  reg  [  Y_W-1:0] m_s2;
  reg  [EXP_W-1:0] p_s2;

  wire [  Y_W-1:0] value_wide = {{(Y_W - IN_W) {1'b0}}, value_s1};

  always @(posedge clk) begin
    m_s2 <= value_wide << (TOP - p_s1);
    p_s2 <= p_s1;
  end

  // ===========================================================================
  // Stage 3: seed
  // ===========================================================================
  wire [SEED_W-1:0] seed;

  ao_motion_rcp_rom u_rcp_rom (
      .rcp_index(m_s2[Y_W-2-:INDEX_W]),
      .rcp_seed (seed)
  );

  reg [  Y_W-1:0] m_s3;
  reg [  Y_W-1:0] y_s3;
  reg [EXP_W-1:0] p_s3;

  always @(posedge clk) begin
    m_s3 <= m_s2;
    y_s3 <= {{(Y_W - SEED_W) {1'b0}}, seed};
    p_s3 <= p_s2;
  end

  // ===========================================================================
  // Newton steps, four stages each
  // ===========================================================================
  // y becomes y (2 - m y), with the product taken as y 2^32 - y t so that
  // no subtract stage sits between the two multiplies.
  wire [  Y_W*(STEPS+1)-1:0] m_chain;
  wire [  Y_W*(STEPS+1)-1:0] y_chain;
  wire [EXP_W*(STEPS+1)-1:0] p_chain;

  assign m_chain[Y_W-1:0]   = m_s3;
  assign y_chain[Y_W-1:0]   = y_s3;
  assign p_chain[EXP_W-1:0] = p_s3;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_newton
      wire [Y_W-1:0] m = m_chain[step*Y_W+:Y_W];
      wire [Y_W-1:0] y = y_chain[step*Y_W+:Y_W];
      wire [CHECK_W-1:0] check;
      wire [Y_W-1:0] y_late;
      wire [SCALE_W-1:0] scale;
      wire [T_W-1:0] t = check[FRAC+:T_W];

      ao_motion_mul #(
          .A_W(OP_W),
          .B_W(OP_W),
          .P_W(CHECK_W)
      ) u_check (
          .clk       (clk),
          .mul_a     ({1'b0, m}),
          .mul_b     ({1'b0, y}),
          .mul_addend({CHECK_W{1'b0}}),
          .mul_sum   (check)
      );

      ao_motion_delay #(
          .WIDTH(Y_W),
          .DEPTH(ML)
      ) u_y_delay (
          .clk    (clk),
          .dly_in (y),
          .dly_out(y_late)
      );

      ao_motion_mul #(
          .A_W   (OP_W),
          .B_W   (T_W + 1),
          .P_W   (SCALE_W),
          .NEGATE(1)
      ) u_scale (
          .clk       (clk),
          .mul_a     ({1'b0, y_late}),
          .mul_b     ({1'b0, t}),
          .mul_addend({{(SCALE_W - Y_W - Y_W) {1'b0}}, y_late, {Y_W{1'b0}}}),
          .mul_sum   (scale)
      );

      ao_motion_delay #(
          .WIDTH(Y_W + EXP_W),
          .DEPTH(2 * ML)
      ) u_pass (
          .clk    (clk),
          .dly_in ({m, p_chain[step*EXP_W+:EXP_W]}),
          .dly_out({m_chain[(step+1)*Y_W+:Y_W], p_chain[(step+1)*EXP_W+:EXP_W]})
      );

      assign y_chain[(step+1)*Y_W+:Y_W] = scale[FRAC+:Y_W];
    end
  endgenerate

  assign rcp_y = y_chain[STEPS*Y_W+:Y_W];
  assign rcp_p = p_chain[STEPS*EXP_W+:EXP_W];

endmodule
