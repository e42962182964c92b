// =============================================================================
// ao_motion_sqrt.v : table-seeded Newton square root of an integer
// =============================================================================
module ao_motion_sqrt #(
    parameter integer IN_W  = 59,
    parameter integer OUT_W = 30
) (
    clk,
    sqr_in,
    sqr_root
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Y_W = AO_MC_RECIP_Y_W;
  localparam integer FRAC = AO_MC_SEED_FRAC;
  localparam integer STEPS = AO_MC_NEWTON_STEPS;
  localparam integer ML = AO_MC_MUL_LATENCY;

  input wire clk;
  input wire [IN_W-1:0] sqr_in;
  output wire [OUT_W-1:0] sqr_root;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // m holds X 2^-2k in [2^30, 2^32) and y the inverse root in Q1.31. The
  // final shift s = 15 - k runs from 0 to 30 for every X below 2^62.
  localparam integer MSB_W = 6;
  localparam integer SHIFT_W = 5;
  localparam integer OP_W = Y_W + 1;
  localparam integer PROD_W = 2 * OP_W;
  localparam integer NORM_W = PROD_W - 2 - FRAC;
  localparam integer SCALE_W = OP_W + NORM_W + 1;
  localparam integer WIDE_W = IN_W + 30;
  localparam integer SEED_W = FRAC;
  localparam integer INDEX_W = 7;
  localparam integer AMOUNT_W = 7;
  localparam [SHIFT_W-1:0] HALF_TOP = 5'd30;
  localparam [AMOUNT_W-1:0] ROOT_SHIFT = FRAC[AMOUNT_W-1:0];
  localparam [AMOUNT_W-1:0] HALF_SHIFT = ROOT_SHIFT - 1'b1;

  function automatic [MSB_W-1:0] msb;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      msb = {MSB_W{1'b0}};
      for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          msb = bit_index[MSB_W-1:0];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Stage 1: leading one
  // ===========================================================================
  // An even shift 2k + 30 = msb with its low bit cleared puts the leading
  // one of X at bit 30 or 31. X = 0 gives a zero mantissa and a zero root.
  reg [ IN_W-1:0] value_s1;
  reg [MSB_W-1:0] p_s1;

  always @(posedge clk) begin
    value_s1 <= sqr_in;
    p_s1     <= msb(sqr_in);
  end

  // ===========================================================================
  // Stage 2: normalize
  // ===========================================================================
  reg [Y_W-1:0] m_s2;
  reg [SHIFT_W-1:0] s_s2;

  wire [WIDE_W-1:0] value_wide = {value_s1, 30'd0};
  wire [MSB_W-1:0] even_shift = {p_s1[MSB_W-1:1], 1'b0};
  wire [WIDE_W-1:0] value_shifted = value_wide >> even_shift;

  always @(posedge clk) begin
    m_s2 <= value_shifted[Y_W-1:0];
    s_s2 <= HALF_TOP - p_s1[MSB_W-1:1];
  end

  // ===========================================================================
  // Stage 3: seed
  // ===========================================================================
  wire [SEED_W-1:0] seed;

  ao_motion_rsq_rom u_rsq_rom (
      .rsq_index(m_s2[Y_W-1-:INDEX_W]),
      .rsq_seed (seed)
  );

  reg [Y_W-1:0] m_s3;
  reg [Y_W-1:0] y_s3;
  reg [SHIFT_W-1:0] s_s3;

  always @(posedge clk) begin
    m_s3 <= m_s2;
    y_s3 <= {{(Y_W - SEED_W) {1'b0}}, seed};
    s_s3 <= s_s2;
  end

  // ===========================================================================
  // Newton steps, six stages each
  // ===========================================================================
  // y becomes y (3 - m y^2) / 2, with the last product taken as
  // 3 2^30 y - y t so that no subtract stage is needed.
  wire [Y_W*(STEPS+1)-1:0] m_chain;
  wire [Y_W*(STEPS+1)-1:0] y_chain;
  wire [SHIFT_W*(STEPS+1)-1:0] s_chain;

  assign m_chain[Y_W-1:0]     = m_s3;
  assign y_chain[Y_W-1:0]     = y_s3;
  assign s_chain[SHIFT_W-1:0] = s_s3;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_newton
      wire [Y_W-1:0] m = m_chain[step*Y_W+:Y_W];
      wire [Y_W-1:0] y = y_chain[step*Y_W+:Y_W];
      wire [PROD_W-1:0] square;
      wire [PROD_W-1:0] norm;
      wire [SCALE_W-1:0] scale;
      wire [Y_W-1:0] m_late;
      wire [Y_W-1:0] y_late;
      wire [Y_W-1:0] square_t = square[FRAC+:Y_W];
      wire [NORM_W-1:0] norm_t = norm[FRAC+:NORM_W];
      wire [SCALE_W-1:0] y_wide = {{(SCALE_W - Y_W) {1'b0}}, y_late};
      wire [SCALE_W-1:0] y_triple = (y_wide << FRAC) + (y_wide << (FRAC - 1));

      ao_motion_mul #(
          .A_W   (OP_W),
          .B_W   (OP_W),
          .P_W   (PROD_W),
          .SQUARE(1)
      ) u_square (
          .clk       (clk),
          .mul_a     ({1'b0, y}),
          .mul_b     ({1'b0, y}),
          .mul_addend({PROD_W{1'b0}}),
          .mul_sum   (square)
      );

      ao_motion_delay #(
          .WIDTH(Y_W),
          .DEPTH(ML)
      ) u_m_delay (
          .clk    (clk),
          .dly_in (m),
          .dly_out(m_late)
      );

      ao_motion_mul #(
          .A_W(OP_W),
          .B_W(OP_W),
          .P_W(PROD_W)
      ) u_norm (
          .clk       (clk),
          .mul_a     ({1'b0, m_late}),
          .mul_b     ({1'b0, square_t}),
          .mul_addend({PROD_W{1'b0}}),
          .mul_sum   (norm)
      );

      ao_motion_delay #(
          .WIDTH(Y_W),
          .DEPTH(2 * ML)
      ) u_y_delay (
          .clk    (clk),
          .dly_in (y),
          .dly_out(y_late)
      );

      ao_motion_mul #(
          .A_W   (OP_W),
          .B_W   (NORM_W + 1),
          .P_W   (SCALE_W),
          .NEGATE(1)
      ) u_scale (
          .clk       (clk),
          .mul_a     ({1'b0, y_late}),
          .mul_b     ({1'b0, norm_t}),
          .mul_addend(y_triple),
          .mul_sum   (scale)
      );

      ao_motion_delay #(
          .WIDTH(Y_W + SHIFT_W),
          .DEPTH(3 * ML)
      ) u_pass (
          .clk    (clk),
          .dly_in ({m, s_chain[step*SHIFT_W+:SHIFT_W]}),
          .dly_out({m_chain[(step+1)*Y_W+:Y_W], s_chain[(step+1)*SHIFT_W+:SHIFT_W]})
      );

      assign y_chain[(step+1)*Y_W+:Y_W] = scale[FRAC+:Y_W];
    end
  endgenerate

  // ===========================================================================
  // Root: sqrt(m) 2^15, rounded by s and shifted to the units of X
  // ===========================================================================
  // rnd((m y) >> 31, s) equals (m y + 2^(30 + s)) >> (31 + s), so the
  // rounding constant joins the product and a single shift follows.
  wire [Y_W-1:0] m_last = m_chain[STEPS*Y_W+:Y_W];
  wire [Y_W-1:0] y_last = y_chain[STEPS*Y_W+:Y_W];
  wire [SHIFT_W-1:0] s_last = s_chain[STEPS*SHIFT_W+:SHIFT_W];
  wire [PROD_W-1:0] half_unit = (s_last == {SHIFT_W{1'b0}}) ? {PROD_W{1'b0}}
                              : ({{(PROD_W - 1) {1'b0}}, 1'b1} << (HALF_SHIFT + {2'b00, s_last}));
  wire [PROD_W-1:0] root_sum;
  wire [SHIFT_W-1:0] s_root;

  ao_motion_mul #(
      .A_W(OP_W),
      .B_W(OP_W),
      .P_W(PROD_W)
  ) u_root (
      .clk       (clk),
      .mul_a     ({1'b0, m_last}),
      .mul_b     ({1'b0, y_last}),
      .mul_addend(half_unit),
      .mul_sum   (root_sum)
  );

  ao_motion_delay #(
      .WIDTH(SHIFT_W),
      .DEPTH(ML)
  ) u_s_delay (
      .clk    (clk),
      .dly_in (s_last),
      .dly_out(s_root)
  );

  wire [PROD_W-1:0] root_shifted = root_sum >> (ROOT_SHIFT + {2'b00, s_root});
  reg  [ OUT_W-1:0] root_out;

  always @(posedge clk) begin
    root_out <= root_shifted[OUT_W-1:0];
  end

  assign sqr_root = root_out;

endmodule
