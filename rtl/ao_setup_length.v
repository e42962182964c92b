// =============================================================================
// ao_setup_length.v : length factor and its inverse
// =============================================================================
module ao_setup_length (
    clk,
    len_sv_s20,
    len_sw_s20,
    len_len_s27,
    len_ilen_s27
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer SW = AO_SLOPE_W;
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

  input clk;
  input [SW-1:0] len_sv_s20;
  input [SW-1:0] len_sw_s20;
  output [AO_LEN_W-1:0] len_len_s27;
  output [AO_LEN_W-1:0] len_ilen_s27;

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

  assign len_len_s27  = len_s27;
  assign len_ilen_s27 = ilen_s27;

endmodule
