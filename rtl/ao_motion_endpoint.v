// =============================================================================
// ao_motion_endpoint.v : crystal positions, length and rigid transform
// =============================================================================
module ao_motion_endpoint (
    clk,
    rst_n,
    scr_valid,
    scr_marker,
    scr_bank,
    scr_word,
    reg_radius,
    reg_ring_count,
    reg_ring_pitch,
    reg_phi0,
    reg_angle_step,
    pose_matrix_0,
    pose_matrix_1,
    pose_trans_0,
    pose_trans_1,
    end_bank_release,
    end_release_bank,
    end_valid,
    end_marker,
    end_word,
    end_a_x,
    end_a_y,
    end_a_z,
    end_b_x,
    end_b_y,
    end_b_z,
    end_length_sq
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  `include "ao_motion_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and stages
  // ---------------------------------------------------------------------------
  localparam integer PASS_LSB = AO_MW_SEQ_MSB + 1;
  localparam integer POS_W = AO_MC_POS_W;
  localparam integer MAT_W = AO_MC_MAT_W;
  localparam integer TRANS_W = AO_MC_TRANS_W;
  localparam integer ANGLE_W = AO_MC_ANGLE_W;
  localparam integer CW = AO_MC_CORDIC_W;
  localparam integer ZW = AO_MC_CORDIC_Z_W;
  localparam integer GUARD = AO_MC_CORDIC_GUARD;
  localparam integer ML = AO_MC_MUL_LATENCY;
  localparam integer LAST = AO_MC_ENDPOINT_LATENCY;
  localparam integer READ = AO_MC_BANK_READ_STAGE;

  localparam integer PHI_STAGE = ML;
  localparam integer ROTATED_STAGE = PHI_STAGE + AO_MC_CORDIC_LATENCY;
  localparam integer Z_STAGE = 1 + ML;
  localparam integer DZ_SQ_STAGE = Z_STAGE + 1 + ML;
  localparam integer DIFF_STAGE = READ + 1;

  localparam integer STEP_PROD_W = AO_MC_INDEX_W + 1 + ANGLE_W + 1;
  localparam integer RADIUS_PROD_W = AO_MC_RADIUS_W + 1 + ANGLE_W + 1;
  localparam integer KINV_SHIFT = 26;
  localparam integer OFFSET_W = AO_MC_RCOUNT_W + 1;
  localparam integer Z_PROD_W = OFFSET_W + AO_MC_PITCH_W + 1;
  localparam integer DIFF_W = POS_W + 1;
  localparam integer SQ_W = 2 * DIFF_W + 1;
  localparam integer TERM_W = MAT_W + POS_W;
  localparam integer ROW_SUM_W = TERM_W + 2;
  localparam integer MAT_FRAC = AO_MC_MAT_FRAC;

  localparam [CW-1:0] HALF_GUARD = {{(CW - GUARD) {1'b0}}, 1'b1, {(GUARD - 1) {1'b0}}};
  localparam [CW-1:0] HALF_GUARD_NEG = HALF_GUARD + 1'b1;
  localparam [RADIUS_PROD_W-1:0] HALF_KINV = {
    {(RADIUS_PROD_W - KINV_SHIFT) {1'b0}}, 1'b1, {(KINV_SHIFT - 1) {1'b0}}
  };

  input wire clk;
  input wire rst_n;
  input wire scr_valid;
  input wire scr_marker;
  input wire scr_bank;
  input wire [AO_MC_PASS_W-1:0] scr_word;
  input wire [AO_MC_RADIUS_W-1:0] reg_radius;
  input wire [AO_MC_RCOUNT_W-1:0] reg_ring_count;
  input wire [AO_MC_PITCH_W-1:0] reg_ring_pitch;
  input wire [ANGLE_W-1:0] reg_phi0;
  input wire [ANGLE_W-1:0] reg_angle_step;
  input wire [9*MAT_W-1:0] pose_matrix_0;
  input wire [9*MAT_W-1:0] pose_matrix_1;
  input wire [3*TRANS_W-1:0] pose_trans_0;
  input wire [3*TRANS_W-1:0] pose_trans_1;
  output wire end_bank_release;
  output wire end_release_bank;
  output wire end_valid;
  output wire end_marker;
  output wire [AO_MC_PASS_W-1:0] end_word;
  output wire [POS_W-1:0] end_a_x;
  output wire [POS_W-1:0] end_a_y;
  output wire [POS_W-1:0] end_a_z;
  output wire [POS_W-1:0] end_b_x;
  output wire [POS_W-1:0] end_b_y;
  output wire [POS_W-1:0] end_b_z;
  output wire [AO_MC_LENGTH_SQ_W-1:0] end_length_sq;

  // ===========================================================================
  // Slot control, stages 1 to 30
  // ===========================================================================
  reg [LAST:1] end_valid_s;
  reg [LAST:1] end_marker_s;
  reg [LAST:1] end_bank_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s  <= {LAST{1'b0}};
      end_marker_s <= {LAST{1'b0}};
      end_bank_s   <= {LAST{1'b0}};
    end else begin
      end_valid_s  <= {end_valid_s[LAST-1:1], scr_valid};
      end_marker_s <= {end_marker_s[LAST-1:1], scr_marker};
      end_bank_s   <= {end_bank_s[LAST-1:1], scr_bank};
    end
  end

  ao_motion_delay #(
      .WIDTH(AO_MC_PASS_W),
      .DEPTH(LAST)
  ) u_word_delay (
      .clk    (clk),
      .dly_in (scr_word),
      .dly_out(end_word)
  );

  assign end_valid        = end_valid_s[LAST];
  assign end_marker       = end_marker_s[LAST];
  assign end_bank_release = end_valid_s[READ];
  assign end_release_bank = end_bank_s[READ];

  // ===========================================================================
  // CORDIC start radius, from the register
  // ===========================================================================
  // RADIUS changes only while the block is idle, so the product settles
  // long before the first word reaches stage 2.
  wire [RADIUS_PROD_W-1:0] end_radius_prod;

  ao_motion_mul #(
      .A_W(AO_MC_RADIUS_W + 1),
      .B_W(ANGLE_W + 1),
      .P_W(RADIUS_PROD_W)
  ) u_radius_mul (
      .clk       (clk),
      .mul_a     ({1'b0, reg_radius}),
      .mul_b     ({1'b0, AO_MC_KINV}),
      .mul_addend(HALF_KINV),
      .mul_sum   (end_radius_prod)
  );

  wire [CW-1:0] end_x0 = {
    {(CW - RADIUS_PROD_W + KINV_SHIFT) {1'b0}}, end_radius_prod[RADIUS_PROD_W-1:KINV_SHIFT]
  };

  // ===========================================================================
  // Crystal positions of endpoints A and B
  // ===========================================================================
  wire [2*POS_W-1:0] end_x_s27;
  wire [2*POS_W-1:0] end_y_s27;
  wire [2*POS_W-1:0] end_z_s3;
  wire [2*POS_W-1:0] end_z_s27;

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      localparam integer RING_LSB = (side == 0) ? AO_MW_RING_A_LSB : AO_MW_RING_B_LSB;
      localparam integer INDEX_LSB = (side == 0) ? AO_MW_INDEX_A_LSB : AO_MW_INDEX_B_LSB;

      wire [ AO_MC_RING_W-1:0] ring = scr_word[RING_LSB-PASS_LSB+:AO_MC_RING_W];
      wire [AO_MC_INDEX_W-1:0] index = scr_word[INDEX_LSB-PASS_LSB+:AO_MC_INDEX_W];

      // -----------------------------------------------------------------------
      // Stages 1 to 2: angle PHI0 + k ANGLE_STEP
      // -----------------------------------------------------------------------
      wire [  STEP_PROD_W-1:0] phi_sum_s2;

      ao_motion_mul #(
          .A_W(AO_MC_INDEX_W + 1),
          .B_W(ANGLE_W + 1),
          .P_W(STEP_PROD_W)
      ) u_phi_mul (
          .clk       (clk),
          .mul_a     ({1'b0, index}),
          .mul_b     ({1'b0, reg_angle_step}),
          .mul_addend({{(STEP_PROD_W - ANGLE_W) {1'b0}}, reg_phi0}),
          .mul_sum   (phi_sum_s2)
      );

      // Nearest quarter turn and the residual in [-1/8, 1/8) turn
      wire [ANGLE_W-1:0] phi_s2 = phi_sum_s2[ANGLE_W-1:0];
      wire [1:0] quarter_s2 = phi_s2[ANGLE_W-1-:2] + {1'b0, phi_s2[ANGLE_W-3]};
      wire [ZW-1:0] residual_s2 = {{2{phi_s2[ANGLE_W-3]}}, phi_s2[ANGLE_W-3:0]};

      // -----------------------------------------------------------------------
      // Stages 3 to 26: rotation
      // -----------------------------------------------------------------------
      wire [CW-1:0] rot_x_s26;
      wire [CW-1:0] rot_y_s26;
      wire [ZW-1:0] rot_z_s26;
      wire [1:0] quarter_s26;

      ao_motion_cordic #(
          .VECTORING(0)
      ) u_rotate (
          .clk     (clk),
          .cor_x_in(end_x0),
          .cor_y_in({CW{1'b0}}),
          .cor_z_in(residual_s2),
          .cor_x   (rot_x_s26),
          .cor_y   (rot_y_s26),
          .cor_z   (rot_z_s26)
      );

      ao_motion_delay #(
          .WIDTH(2),
          .DEPTH(ROTATED_STAGE - PHI_STAGE)
      ) u_quarter_delay (
          .clk    (clk),
          .dly_in (quarter_s2),
          .dly_out(quarter_s26)
      );

      // -----------------------------------------------------------------------
      // Stage 27: quarter turn and rounding to Q12.16
      // -----------------------------------------------------------------------
      // A negated value rounds as (~v + 33) >> 6, so each coordinate takes
      // one adder.
      wire swap = quarter_s26[0];
      wire negate_x = quarter_s26[0] ^ quarter_s26[1];
      wire negate_y = quarter_s26[1];
      wire [CW-1:0] pick_x = swap ? rot_y_s26 : rot_x_s26;
      wire [CW-1:0] pick_y = swap ? rot_x_s26 : rot_y_s26;
      wire [CW-1:0] round_x = negate_x ? (~pick_x + HALF_GUARD_NEG) : (pick_x + HALF_GUARD);
      wire [CW-1:0] round_y = negate_y ? (~pick_y + HALF_GUARD_NEG) : (pick_y + HALF_GUARD);

      reg [POS_W-1:0] x_s27;
      reg [POS_W-1:0] y_s27;

      always @(posedge clk) begin
        x_s27 <= round_x[GUARD+:POS_W];
        y_s27 <= round_y[GUARD+:POS_W];
      end

      assign end_x_s27[side*POS_W+:POS_W] = x_s27;
      assign end_y_s27[side*POS_W+:POS_W] = y_s27;

      // -----------------------------------------------------------------------
      // Stages 1 to 3: z = ((2r + 1 - RC) RING_PITCH + 1) >> 1
      // -----------------------------------------------------------------------
      reg  [OFFSET_W-1:0] ring_offset_s1;
      wire [Z_PROD_W-1:0] z_sum_s3;

      always @(posedge clk) begin
        ring_offset_s1 <= {1'b0, ring, 1'b1} - {1'b0, reg_ring_count};
      end

      ao_motion_mul #(
          .A_W(OFFSET_W),
          .B_W(AO_MC_PITCH_W + 1),
          .P_W(Z_PROD_W)
      ) u_z_mul (
          .clk       (clk),
          .mul_a     (ring_offset_s1),
          .mul_b     ({1'b0, reg_ring_pitch}),
          .mul_addend({{(Z_PROD_W - 1) {1'b0}}, 1'b1}),
          .mul_sum   (z_sum_s3)
      );

      assign end_z_s3[side*POS_W+:POS_W] = {
        {(POS_W - Z_PROD_W + 1) {z_sum_s3[Z_PROD_W-1]}}, z_sum_s3[Z_PROD_W-1:1]
      };
    end
  endgenerate

  ao_motion_delay #(
      .WIDTH(2 * POS_W),
      .DEPTH(READ - Z_STAGE)
  ) u_z_delay (
      .clk    (clk),
      .dly_in (end_z_s3),
      .dly_out(end_z_s27)
  );

  // ===========================================================================
  // Stages 4 to 30: L^2 of the unmoved pair
  // ===========================================================================
  // The axial term is known early and joins the transverse squares as the
  // addend of their sum.
  reg  [DIFF_W-1:0] end_dz_s4;
  wire [  SQ_W-1:0] end_dz_sq_s6;
  wire [  SQ_W-1:0] end_dz_sq_s28;
  reg  [DIFF_W-1:0] end_dx_s28;
  reg  [DIFF_W-1:0] end_dy_s28;
  wire [  SQ_W-1:0] end_length_sq_s30;

  wire [DIFF_W-1:0] end_z_a_s3 = {end_z_s3[POS_W-1], end_z_s3[POS_W-1:0]};
  wire [DIFF_W-1:0] end_z_b_s3 = {end_z_s3[2*POS_W-1], end_z_s3[2*POS_W-1:POS_W]};
  wire [DIFF_W-1:0] end_x_a_s27 = {end_x_s27[POS_W-1], end_x_s27[POS_W-1:0]};
  wire [DIFF_W-1:0] end_x_b_s27 = {end_x_s27[2*POS_W-1], end_x_s27[2*POS_W-1:POS_W]};
  wire [DIFF_W-1:0] end_y_a_s27 = {end_y_s27[POS_W-1], end_y_s27[POS_W-1:0]};
  wire [DIFF_W-1:0] end_y_b_s27 = {end_y_s27[2*POS_W-1], end_y_s27[2*POS_W-1:POS_W]};

  always @(posedge clk) begin
    end_dz_s4  <= end_z_b_s3 - end_z_a_s3;
    end_dx_s28 <= end_x_b_s27 - end_x_a_s27;
    end_dy_s28 <= end_y_b_s27 - end_y_a_s27;
  end

  ao_motion_mul #(
      .A_W   (DIFF_W),
      .B_W   (DIFF_W),
      .P_W   (SQ_W),
      .SQUARE(1)
  ) u_dz_square (
      .clk       (clk),
      .mul_a     (end_dz_s4),
      .mul_b     (end_dz_s4),
      .mul_addend({SQ_W{1'b0}}),
      .mul_sum   (end_dz_sq_s6)
  );

  ao_motion_delay #(
      .WIDTH(SQ_W),
      .DEPTH(DIFF_STAGE - DZ_SQ_STAGE)
  ) u_dz_sq_delay (
      .clk    (clk),
      .dly_in (end_dz_sq_s6),
      .dly_out(end_dz_sq_s28)
  );

  ao_motion_mul #(
      .A_W   (DIFF_W),
      .B_W   (DIFF_W),
      .P_W   (SQ_W),
      .TERMS (2),
      .SQUARE(1)
  ) u_length_sq (
      .clk       (clk),
      .mul_a     ({end_dy_s28, end_dx_s28}),
      .mul_b     ({end_dy_s28, end_dx_s28}),
      .mul_addend(end_dz_sq_s28),
      .mul_sum   (end_length_sq_s30)
  );

  // ===========================================================================
  // Stages 28 to 30: P' = M P + T from the bank the word names
  // ===========================================================================
  // The bank is read in stage 27 only. Each product is summed alone in
  // stage 29, and the three of a row meet with the translation in stage 30.
  wire [  9*MAT_W-1:0] end_matrix_s27 = end_bank_s[READ] ? pose_matrix_1 : pose_matrix_0;
  wire [3*TRANS_W-1:0] end_trans_s27 = end_bank_s[READ] ? pose_trans_1 : pose_trans_0;
  wire [  6*POS_W-1:0] end_moved_s30;

  genvar point;
  genvar row;
  genvar column;
  generate
    for (point = 0; point < 2; point = point + 1) begin : g_point
      wire [3*POS_W-1:0] position = {
        end_z_s27[point*POS_W+:POS_W], end_y_s27[point*POS_W+:POS_W], end_x_s27[point*POS_W+:POS_W]
      };

      for (row = 0; row < 3; row = row + 1) begin : g_row
        wire [TRANS_W-1:0] trans = end_trans_s27[row*TRANS_W+:TRANS_W];
        wire [3*TERM_W-1:0] term_s29;
        wire [TERM_W-1:0] trans_term = {
          {(TERM_W - TRANS_W - MAT_FRAC) {trans[TRANS_W-1]}}, trans, 1'b1, {(MAT_FRAC - 1) {1'b0}}
        };

        for (column = 0; column < 3; column = column + 1) begin : g_column
          ao_motion_mul #(
              .A_W(MAT_W),
              .B_W(POS_W),
              .P_W(TERM_W)
          ) u_term (
              .clk       (clk),
              .mul_a     (end_matrix_s27[(3*row+column)*MAT_W+:MAT_W]),
              .mul_b     (position[column*POS_W+:POS_W]),
              .mul_addend((column == 2) ? trans_term : {TERM_W{1'b0}}),
              .mul_sum   (term_s29[column*TERM_W+:TERM_W])
          );
        end

        wire [ROW_SUM_W-1:0] sum = {{2{term_s29[TERM_W-1]}}, term_s29[TERM_W-1:0]}
                                 + {{2{term_s29[2*TERM_W-1]}}, term_s29[2*TERM_W-1:TERM_W]}
                                 + {{2{term_s29[3*TERM_W-1]}}, term_s29[3*TERM_W-1:2*TERM_W]};

        reg [POS_W-1:0] moved_s30;

        always @(posedge clk) begin
          moved_s30 <= end_marker_s[LAST-1] ? {POS_W{1'b0}} : sum[MAT_FRAC+:POS_W];
        end

        assign end_moved_s30[(3*point+row)*POS_W+:POS_W] = moved_s30;
      end
    end
  endgenerate

  assign end_a_x = end_moved_s30[0*POS_W+:POS_W];
  assign end_a_y = end_moved_s30[1*POS_W+:POS_W];
  assign end_a_z = end_moved_s30[2*POS_W+:POS_W];
  assign end_b_x = end_moved_s30[3*POS_W+:POS_W];
  assign end_b_y = end_moved_s30[4*POS_W+:POS_W];
  assign end_b_z = end_moved_s30[5*POS_W+:POS_W];

  assign end_length_sq = end_marker ? {AO_MC_LENGTH_SQ_W{1'b0}}
                                     : end_length_sq_s30[AO_MC_LENGTH_SQ_W-1:0];

endmodule
