// =============================================================================
// ao_motion_rebin.v : new crystal pair, TOF bin and drops
// =============================================================================
module ao_motion_rebin (
    clk,
    rst_n,
    int_valid,
    int_marker,
    int_miss,
    int_word,
    int_p1_x,
    int_p1_y,
    int_p1_z,
    int_p2_x,
    int_p2_y,
    int_p2_z,
    int_offset,
    reg_crystals,
    reg_ring_count,
    reg_ring_recip,
    reg_phi0,
    reg_tof_bin_recip,
    reg_tof_limit,
    reb_valid,
    reb_marker,
    reb_drop,
    reb_word
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer PASS_LSB = AO_MW_SEQ_MSB + 1;
  localparam integer POS_W = AO_MC_POS_W;
  localparam integer ANGLE_W = AO_MC_ANGLE_W;
  localparam integer CW = AO_MC_CORDIC_W;
  localparam integer ZW = AO_MC_CORDIC_Z_W;
  localparam integer GUARD = AO_MC_CORDIC_GUARD;
  localparam integer RING_W = AO_MC_RING_W;
  localparam integer INDEX_W = AO_MC_INDEX_W;
  localparam integer TOF_W = AO_MC_TOF_W;
  localparam integer RECIP_W = AO_MC_RECIP_W;
  localparam integer CCOUNT_W = AO_MC_CCOUNT_W;
  localparam integer RCOUNT_W = AO_MC_RCOUNT_W;
  localparam integer LIMIT_W = AO_MC_TOF_LIMIT_W;
  localparam integer OFFSET_W = AO_MC_OFFSET_W;
  localparam integer SHIFT = AO_MC_BIN_FRAC;
  localparam integer INDEX_PROD_W = ANGLE_W + 1 + CCOUNT_W + 1;
  localparam integer RING_PROD_W = POS_W + RECIP_W + 1;
  localparam integer RING_VAL_W = RING_PROD_W - SHIFT;
  localparam integer BIN_PROD_W = OFFSET_W + RECIP_W + 1;
  localparam integer BIN_VAL_W = BIN_PROD_W - SHIFT;
  localparam integer FIELDS_W = 2 * RING_W + TOF_W + 2;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  localparam integer ML = AO_MC_MUL_LATENCY;
  localparam integer FIRST = AO_MC_ENDPOINT_LATENCY + AO_MC_INTERSECT_LATENCY;
  localparam integer LAST = FIRST + AO_MC_REBIN_LATENCY;
  localparam integer TURN_STAGE = FIRST + 1;
  localparam integer ANGLE_STAGE = TURN_STAGE + AO_MC_CORDIC_LATENCY;
  localparam integer INDEX_STAGE = ANGLE_STAGE + ML;
  localparam integer LIMIT_STAGE = FIRST + ML + 1;

  localparam [INDEX_PROD_W-1:0] HALF_INDEX = {
    {(INDEX_PROD_W - ANGLE_W) {1'b0}}, 1'b1, {(ANGLE_W - 1) {1'b0}}
  };
  localparam [BIN_PROD_W-1:0] HALF_BIN = {
    {(BIN_PROD_W - SHIFT) {1'b0}}, 1'b1, {(SHIFT - 1) {1'b0}}
  };

  input wire clk;
  input wire rst_n;
  input wire int_valid;
  input wire int_marker;
  input wire int_miss;
  input wire [AO_MC_PASS_W-1:0] int_word;
  input wire [POS_W-1:0] int_p1_x;
  input wire [POS_W-1:0] int_p1_y;
  input wire [POS_W-1:0] int_p1_z;
  input wire [POS_W-1:0] int_p2_x;
  input wire [POS_W-1:0] int_p2_y;
  input wire [POS_W-1:0] int_p2_z;
  input wire [OFFSET_W-1:0] int_offset;
  input wire [CCOUNT_W-1:0] reg_crystals;
  input wire [RCOUNT_W-1:0] reg_ring_count;
  input wire [RECIP_W-1:0] reg_ring_recip;
  input wire [ANGLE_W-1:0] reg_phi0;
  input wire [RECIP_W-1:0] reg_tof_bin_recip;
  input wire [LIMIT_W-1:0] reg_tof_limit;
  output wire reb_valid;
  output wire reb_marker;
  output wire [1:0] reb_drop;
  output wire [AO_MC_PASS_W-1:0] reb_word;

  // ===========================================================================
  // Slot control, stages 63 to 90
  // ===========================================================================
  reg [LAST:FIRST+1] reb_valid_s;
  reg [LAST:FIRST+1] reb_marker_s;
  reg [LAST-1:FIRST+1] reb_miss_s;
  wire [AO_MC_PASS_W-1:0] reb_word_s89;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_valid_s  <= {AO_MC_REBIN_LATENCY{1'b0}};
      reb_marker_s <= {AO_MC_REBIN_LATENCY{1'b0}};
      reb_miss_s   <= {(AO_MC_REBIN_LATENCY - 1) {1'b0}};
    end else begin
      reb_valid_s  <= {reb_valid_s[LAST-1:FIRST+1], int_valid};
      reb_marker_s <= {reb_marker_s[LAST-1:FIRST+1], int_marker};
      reb_miss_s   <= {reb_miss_s[LAST-2:FIRST+1], int_miss};
    end
  end

  ao_motion_delay #(
      .WIDTH(AO_MC_PASS_W),
      .DEPTH(AO_MC_REBIN_LATENCY - 1)
  ) u_word_delay (
      .clk    (clk),
      .dly_in (int_word),
      .dly_out(reb_word_s89)
  );

  assign reb_valid  = reb_valid_s[LAST];
  assign reb_marker = reb_marker_s[LAST];

  // ===========================================================================
  // Angle offset -PHI0, from the register
  // ===========================================================================
  reg [ANGLE_W-1:0] reb_phi0_neg;

  always @(posedge clk) begin
    reb_phi0_neg <= {ANGLE_W{1'b0}} - reg_phi0;
  end

  // ===========================================================================
  // Stages 63 to 89: in-ring index of each endpoint
  // ===========================================================================
  wire [2*CCOUNT_W-1:0] reb_index_s89;

  genvar point;
  generate
    for (point = 0; point < 2; point = point + 1) begin : g_point
      wire [POS_W-1:0] px = (point == 0) ? int_p1_x : int_p2_x;
      wire [POS_W-1:0] py = (point == 0) ? int_p1_y : int_p2_y;

      // -----------------------------------------------------------------------
      // Stage 63: half turn for x < 0, angle counted from PHI0
      // -----------------------------------------------------------------------
      // z starts at -PHI0 rather than zero, so the CORDIC ends on
      // theta - PHI0 modulo a turn and no subtract stage follows it.
      wire [CW-1:0] x_wide = {{(CW - POS_W - GUARD) {px[POS_W-1]}}, px, {GUARD{1'b0}}};
      wire [CW-1:0] y_wide = {{(CW - POS_W - GUARD) {py[POS_W-1]}}, py, {GUARD{1'b0}}};
      wire turn = px[POS_W-1];

      reg [CW-1:0] x_s63;
      reg [CW-1:0] y_s63;
      reg [ZW-1:0] z_s63;

      always @(posedge clk) begin
        x_s63 <= turn ? {CW{1'b0}} - x_wide : x_wide;
        y_s63 <= turn ? {CW{1'b0}} - y_wide : y_wide;
        z_s63 <= {reb_phi0_neg[ANGLE_W-1] ^ turn, reb_phi0_neg[ANGLE_W-2:0]};
      end

      // -----------------------------------------------------------------------
      // Stages 64 to 87: vectoring
      // -----------------------------------------------------------------------
      wire [CW-1:0] x_s87;
      wire [CW-1:0] y_s87;
      wire [ZW-1:0] angle_s87;

      ao_motion_cordic #(
          .VECTORING(1)
      ) u_angle (
          .clk     (clk),
          .cor_x_in(x_s63),
          .cor_y_in(y_s63),
          .cor_z_in(z_s63),
          .cor_x   (x_s87),
          .cor_y   (y_s87),
          .cor_z   (angle_s87)
      );

      // -----------------------------------------------------------------------
      // Stages 88 to 89: k = rnd((theta - PHI0) N, 32)
      // -----------------------------------------------------------------------
      wire [INDEX_PROD_W-1:0] index_sum_s89;

      ao_motion_mul #(
          .A_W(ANGLE_W + 1),
          .B_W(CCOUNT_W + 1),
          .P_W(INDEX_PROD_W)
      ) u_index (
          .clk       (clk),
          .mul_a     ({1'b0, angle_s87}),
          .mul_b     ({1'b0, reg_crystals}),
          .mul_addend(HALF_INDEX),
          .mul_sum   (index_sum_s89)
      );

      assign reb_index_s89[point*CCOUNT_W+:CCOUNT_W] = index_sum_s89[ANGLE_W+:CCOUNT_W];
    end
  endgenerate

  // ===========================================================================
  // Stages 63 to 65: rings, TOF bin and their limits
  // ===========================================================================
  wire [RING_PROD_W-1:0] reb_ring1_sum_s64;
  wire [RING_PROD_W-1:0] reb_ring2_sum_s64;
  wire [BIN_PROD_W-1:0] reb_bin_sum_s64;
  wire [RING_PROD_W-1:0] reb_ring_base = {
    {(RING_PROD_W - RCOUNT_W - SHIFT + 1) {1'b0}}, reg_ring_count, {(SHIFT - 1) {1'b0}}
  };

  ao_motion_mul #(
      .A_W(POS_W),
      .B_W(RECIP_W + 1),
      .P_W(RING_PROD_W)
  ) u_ring1 (
      .clk       (clk),
      .mul_a     (int_p1_z),
      .mul_b     ({1'b0, reg_ring_recip}),
      .mul_addend(reb_ring_base),
      .mul_sum   (reb_ring1_sum_s64)
  );

  ao_motion_mul #(
      .A_W(POS_W),
      .B_W(RECIP_W + 1),
      .P_W(RING_PROD_W)
  ) u_ring2 (
      .clk       (clk),
      .mul_a     (int_p2_z),
      .mul_b     ({1'b0, reg_ring_recip}),
      .mul_addend(reb_ring_base),
      .mul_sum   (reb_ring2_sum_s64)
  );

  ao_motion_mul #(
      .A_W(OFFSET_W),
      .B_W(RECIP_W + 1),
      .P_W(BIN_PROD_W)
  ) u_bin (
      .clk       (clk),
      .mul_a     (int_offset),
      .mul_b     ({1'b0, reg_tof_bin_recip}),
      .mul_addend(HALF_BIN),
      .mul_sum   (reb_bin_sum_s64)
  );

  wire signed [RING_VAL_W-1:0] reb_ring1 = reb_ring1_sum_s64[RING_PROD_W-1:SHIFT];
  wire signed [RING_VAL_W-1:0] reb_ring2 = reb_ring2_sum_s64[RING_PROD_W-1:SHIFT];
  wire signed [BIN_VAL_W-1:0] reb_bin = reb_bin_sum_s64[BIN_PROD_W-1:SHIFT];
  wire signed [RING_VAL_W-1:0] reb_ring_count = {{(RING_VAL_W - RCOUNT_W) {1'b0}}, reg_ring_count};
  wire signed [BIN_VAL_W-1:0] reb_limit = {{(BIN_VAL_W - LIMIT_W) {1'b0}}, reg_tof_limit};
  wire reb_axial = reb_ring1[RING_VAL_W-1] || reb_ring2[RING_VAL_W-1]
                || (reb_ring1 >= reb_ring_count) || (reb_ring2 >= reb_ring_count);
  wire reb_tof_over = (reb_bin > reb_limit) || (reb_bin < -reb_limit);

  reg [FIELDS_W-1:0] reb_fields_s65;
  wire [FIELDS_W-1:0] reb_fields_s89;

  always @(posedge clk) begin
    reb_fields_s65 <= {
      reb_axial, reb_tof_over, reb_ring1[RING_W-1:0], reb_ring2[RING_W-1:0], reb_bin[TOF_W-1:0]
    };
  end

  ao_motion_delay #(
      .WIDTH(FIELDS_W),
      .DEPTH(INDEX_STAGE - LIMIT_STAGE)
  ) u_fields_delay (
      .clk    (clk),
      .dly_in (reb_fields_s65),
      .dly_out(reb_fields_s89)
  );

  // ===========================================================================
  // Stage 90: drop class and output word
  // ===========================================================================
  wire reb_axial_s89 = reb_fields_s89[FIELDS_W-1];
  wire reb_tof_s89 = reb_fields_s89[FIELDS_W-2];
  wire [RING_W-1:0] reb_ring1_s89 = reb_fields_s89[TOF_W+RING_W+:RING_W];
  wire [RING_W-1:0] reb_ring2_s89 = reb_fields_s89[TOF_W+:RING_W];
  wire [TOF_W-1:0] reb_bin_s89 = reb_fields_s89[TOF_W-1:0];
  wire [CCOUNT_W-1:0] reb_index1_raw = reb_index_s89[CCOUNT_W-1:0];
  wire [CCOUNT_W-1:0] reb_index2_raw = reb_index_s89[2*CCOUNT_W-1:CCOUNT_W];

  // An angle that rounds up to a full turn is index 0.
  wire [INDEX_W-1:0] reb_index1 = (reb_index1_raw == reg_crystals) ? {INDEX_W{1'b0}}
                                                                    : reb_index1_raw[INDEX_W-1:0];
  wire [INDEX_W-1:0] reb_index2 = (reb_index2_raw == reg_crystals) ? {INDEX_W{1'b0}}
                                                                    : reb_index2_raw[INDEX_W-1:0];

  reg [1:0] reb_drop_s90;
  reg [AO_MC_PASS_W-1:0] reb_word_s90;
  reg [1:0] reb_class;
  reg [AO_MC_PASS_W-1:0] reb_event_word;

  always @(*) begin
    if (!reb_valid_s[LAST-1] || reb_marker_s[LAST-1]) begin
      reb_class = AO_MC_DROP_NONE;
    end else if (reb_miss_s[LAST-1]) begin
      reb_class = AO_MC_DROP_MISS;
    end else if (reb_axial_s89) begin
      reb_class = AO_MC_DROP_AXIAL;
    end else if (reb_tof_s89) begin
      reb_class = AO_MC_DROP_TOF;
    end else begin
      reb_class = AO_MC_DROP_NONE;
    end
  end

  always @(*) begin
    reb_event_word = reb_word_s89;
    reb_event_word[AO_MW_RING_A_LSB-PASS_LSB+:RING_W] = reb_ring1_s89;
    reb_event_word[AO_MW_INDEX_A_LSB-PASS_LSB+:INDEX_W] = reb_index1;
    reb_event_word[AO_MW_RING_B_LSB-PASS_LSB+:RING_W] = reb_ring2_s89;
    reb_event_word[AO_MW_INDEX_B_LSB-PASS_LSB+:INDEX_W] = reb_index2;
    reb_event_word[AO_MW_TOF_LSB-PASS_LSB+:TOF_W] = reb_bin_s89;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_drop_s90 <= AO_MC_DROP_NONE;
    end else begin
      reb_drop_s90 <= reb_class;
    end
  end

  always @(posedge clk) begin
    reb_word_s90 <= reb_marker_s[LAST-1] ? reb_word_s89 : reb_event_word;
  end

  assign reb_drop = reb_drop_s90;
  assign reb_word = reb_word_s90;

endmodule
