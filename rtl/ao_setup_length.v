// =============================================================================
// ao_setup_length.v : length factor and its inverse
// =============================================================================
module ao_setup_length (
    clk,
    len_sv_s20,
    len_sw_s20,
    len_sv_s29,
    len_sw_s29,
    len_ilen_s27,
    len_fine_s36,
    len_len_s36
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer SW = AO_SLOPE_COARSE_W;
  localparam integer SQ_W = 2 * SW;
  localparam integer SQ_SUM_W = SQ_W + 1;
  localparam integer SQ_TOP = 48;
  localparam integer Q_W = 15;
  localparam integer Q_LOW = SQ_TOP - Q_W + 1;
  localparam integer Q_FRAC_W = 9;
  localparam integer LEN_DELTA_W = 11;
  localparam integer ILEN_DELTA_W = 12;
  localparam integer LEN_STEP_W = LEN_DELTA_W + Q_FRAC_W;
  localparam integer ILEN_STEP_W = ILEN_DELTA_W + Q_FRAC_W + 1;
  localparam [Q_W-1:0] Q_MAX = {Q_W{1'b1}};
  localparam integer RW = AO_SLOPE_W;
  localparam integer RSQ_W = 2 * RW;
  localparam integer X_FRAC = 2 * AO_LEN_FRAC;
  localparam integer SQ_SHIFT = 2 * AO_POS_FRAC - X_FRAC;
  localparam integer X_W = RSQ_W - SQ_SHIFT + 1;
  localparam integer SEED_SQ_W = 2 * AO_LEN_W;
  localparam integer E_W = 24;
  localparam integer NEWTON_W = E_W + AO_LEN_W + 1;
  localparam integer NEWTON_SHIFT = X_FRAC + AO_LEN_FRAC - AO_LEN_FINE_FRAC + 1;
  localparam integer FINE_SHIFT = AO_LEN_FINE_FRAC - AO_LEN_FRAC;
  localparam [X_W-1:0] X_ONE = {{(X_W - X_FRAC - 1) {1'b0}}, 1'b1, {X_FRAC{1'b0}}};
  localparam [AO_LEN_FINE_W-1:0] FINE_HALF = {
    {(AO_LEN_FINE_W - FINE_SHIFT) {1'b0}}, 1'b1, {(FINE_SHIFT - 1) {1'b0}}
  };

  input clk;
  input [SW-1:0] len_sv_s20;
  input [SW-1:0] len_sw_s20;
  input [RW-1:0] len_sv_s29;
  input [RW-1:0] len_sw_s29;
  output [AO_LEN_W-1:0] len_ilen_s27;
  output [AO_LEN_FINE_W-1:0] len_fine_s36;
  output [AO_LEN_W-1:0] len_len_s36;

  // ===========================================================================
  // Stages 21 to 24: sum of squared slopes
  // ===========================================================================
  wire [SQ_W-1:0] sv_sq_s23;
  wire [SQ_W-1:0] sw_sq_s23;

  ao_setup_mul #(
      .A_W(SW),
      .B_W(SW)
  ) u_mul_sv_sq (
      .clk        (clk),
      .mul_a      (len_sv_s20),
      .mul_b      (len_sv_s20),
      .mul_product(sv_sq_s23)
  );

  ao_setup_mul #(
      .A_W(SW),
      .B_W(SW)
  ) u_mul_sw_sq (
      .clk        (clk),
      .mul_a      (len_sw_s20),
      .mul_b      (len_sw_s20),
      .mul_product(sw_sq_s23)
  );

  // Squares are never negative.
  wire [SQ_SUM_W-1:0] sq_total = {1'b0, sv_sq_s23} + {1'b0, sw_sq_s23};

  reg [SQ_SUM_W-1:Q_LOW] sq_top_s24;

  always @(posedge clk) begin
    sq_top_s24 <= sq_total[SQ_SUM_W-1:Q_LOW];
  end

  // ===========================================================================
  // Stage 25: length index
  // ===========================================================================
  wire sq_over = |sq_top_s24[SQ_SUM_W-1:SQ_TOP+1];
  wire [Q_W-1:0] q_s24 = sq_over ? Q_MAX : sq_top_s24[SQ_TOP:Q_LOW];

  // ===========================================================================
  // Stages 25 to 27: table interpolation
  // ===========================================================================
  wire [AO_LEN_W-1:0] rom_len_base;
  wire [AO_LEN_W-1:0] rom_ilen_base;
  wire [LEN_DELTA_W-1:0] rom_len_delta;
  wire [ILEN_DELTA_W-1:0] rom_ilen_delta;

  ao_length_rom u_length_rom (
      .lrom_index     (q_s24[Q_W-1:Q_FRAC_W]),
      .lrom_len_base  (rom_len_base),
      .lrom_len_delta (rom_len_delta),
      .lrom_ilen_base (rom_ilen_base),
      .lrom_ilen_delta(rom_ilen_delta)
  );

  reg [AO_LEN_W-1:0] len_base_s25;
  reg [AO_LEN_W-1:0] ilen_base_s25;
  reg [LEN_DELTA_W-1:0] len_delta_s25;
  reg signed [ILEN_DELTA_W-1:0] ilen_delta_s25;
  reg [Q_FRAC_W-1:0] q_frac_s25;
  reg [LEN_STEP_W-1:0] len_step_s26;
  reg signed [ILEN_STEP_W-1:0] ilen_step_s26;
  reg [AO_LEN_W-1:0] len_base_s26;
  reg [AO_LEN_W-1:0] ilen_base_s26;
  reg [AO_LEN_W-1:0] len_s27;
  reg [AO_LEN_W-1:0] ilen_s27;

  wire signed [ILEN_STEP_W-1:0] ilen_delta_wide = $signed(
      {{(ILEN_STEP_W - ILEN_DELTA_W) {ilen_delta_s25[ILEN_DELTA_W-1]}}, ilen_delta_s25}
  );
  wire signed [ILEN_STEP_W-1:0] q_frac_signed = $signed(
      {{(ILEN_STEP_W - Q_FRAC_W) {1'b0}}, q_frac_s25}
  );
  wire [LEN_STEP_W-1:0] len_delta_wide = {{Q_FRAC_W{1'b0}}, len_delta_s25};
  wire [LEN_STEP_W-1:0] q_frac_wide = {{LEN_DELTA_W{1'b0}}, q_frac_s25};

  // The step's fraction bits fall below the table resolution.
  wire [LEN_STEP_W-1:0] len_step = len_step_s26;
  wire [ILEN_STEP_W-1:0] ilen_step = ilen_step_s26;

  always @(posedge clk) begin
    len_base_s25 <= rom_len_base;
    len_delta_s25 <= rom_len_delta;
    ilen_base_s25 <= rom_ilen_base;
    ilen_delta_s25 <= rom_ilen_delta;
    q_frac_s25 <= q_s24[Q_FRAC_W-1:0];

    len_step_s26 <= len_delta_wide * q_frac_wide;
    ilen_step_s26 <= ilen_delta_wide * q_frac_signed;
    len_base_s26 <= len_base_s25;
    ilen_base_s26 <= ilen_base_s25;

    len_s27        <= len_base_s26 + {{(AO_LEN_W - LEN_STEP_W + Q_FRAC_W) {1'b0}},
                                      len_step[LEN_STEP_W-1:Q_FRAC_W]};
    ilen_s27       <= ilen_base_s26 + {{(AO_LEN_W - ILEN_STEP_W + Q_FRAC_W) {ilen_step[ILEN_STEP_W-1]}},
                                       ilen_step[ILEN_STEP_W-1:Q_FRAC_W]};
  end

  assign len_ilen_s27 = ilen_s27;

  // ===========================================================================
  // Stages 28 to 36: one Newton step LF = L0 + (x - L0^2) IL / 2
  // ===========================================================================
  reg [SEED_SQ_W-1:0] seed_sq_q[28:33];
  reg [AO_LEN_W-1:0] seed_q[28:35];
  reg [AO_LEN_W-1:0] ilen_q[28:34];

  always @(posedge clk) begin : seed_shift
    integer stage;
    seed_sq_q[28] <= len_s27 * len_s27;
    seed_q[28]    <= len_s27;
    ilen_q[28]    <= ilen_s27;
    for (stage = 29; stage <= 33; stage = stage + 1) seed_sq_q[stage] <= seed_sq_q[stage-1];
    for (stage = 29; stage <= 35; stage = stage + 1) seed_q[stage] <= seed_q[stage-1];
    for (stage = 29; stage <= 34; stage = stage + 1) ilen_q[stage] <= ilen_q[stage-1];
  end

  wire [RSQ_W-1:0] sv_fine_sq_s32;
  wire [RSQ_W-1:0] sw_fine_sq_s32;

  ao_setup_mul #(
      .A_W(RW),
      .B_W(RW)
  ) u_mul_sv_fine_sq (
      .clk        (clk),
      .mul_a      (len_sv_s29),
      .mul_b      (len_sv_s29),
      .mul_product(sv_fine_sq_s32)
  );

  ao_setup_mul #(
      .A_W(RW),
      .B_W(RW)
  ) u_mul_sw_fine_sq (
      .clk        (clk),
      .mul_a      (len_sw_s29),
      .mul_b      (len_sw_s29),
      .mul_product(sw_fine_sq_s32)
  );

  // Squares are never negative.
  wire [RSQ_W:0] fine_sq_total = {1'b0, sv_fine_sq_s32} + {1'b0, sw_fine_sq_s32};

  reg [X_W-1:0] square_s33;
  reg signed [E_W-1:0] error_s34;
  reg signed [NEWTON_W-1:0] newton_s35;
  reg [AO_LEN_FINE_W-1:0] fine_s36;
  reg [AO_LEN_W-1:0] len_s36;

  // x - L0^2 stays below 2^22 in magnitude, because L0 is within 7.6e-5 of L.
  wire [X_W-1:0] seed_sq_wide = {{(X_W - SEED_SQ_W) {1'b0}}, seed_sq_q[33]};
  wire [X_W-1:0] error_wide = square_s33 - seed_sq_wide;
  wire signed [NEWTON_W-1:0] newton_step = error_s34 * $signed({1'b0, ilen_q[34]});
  wire signed [NEWTON_W-1:0] newton_half = newton_s35 >>> NEWTON_SHIFT;
  wire [AO_LEN_FINE_W-1:0] seed_fine = {seed_q[35], {FINE_SHIFT{1'b0}}};
  wire [AO_LEN_FINE_W-1:0] fine_sum = seed_fine + newton_half[AO_LEN_FINE_W-1:0];
  wire [AO_LEN_FINE_W-1:0] fine_round = fine_sum + FINE_HALF;

  always @(posedge clk) begin
    square_s33 <= X_ONE + fine_sq_total[RSQ_W:SQ_SHIFT];
    error_s34  <= error_wide[E_W-1:0];
    newton_s35 <= newton_step;
    fine_s36   <= fine_sum;
    len_s36    <= fine_round[AO_LEN_FINE_W-1:FINE_SHIFT];
  end

  assign len_fine_s36 = fine_s36;
  assign len_len_s36  = len_s36;

  // Bits below each rounding point, and the error's sign extension
  wire unused_newton_bits = &{1'b0, fine_sq_total[SQ_SHIFT-1:0], error_wide[X_W-1:E_W],
                              newton_half[NEWTON_W-1:AO_LEN_FINE_W], fine_round[FINE_SHIFT-1:0]};

endmodule
