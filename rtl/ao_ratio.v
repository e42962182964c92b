// =============================================================================
// ao_ratio.v : expected count, floor, reciprocal and scale
// =============================================================================
module ao_ratio #(
    parameter integer LANES  = 4,
    // derived, leave at their defaults
    parameter integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1,
    parameter integer REQ_W  = 115,
    parameter integer RET_W  = 33
) (
    clk,
    rst_n,
    lan_rat_valid,
    lan_rat_entry,
    rat_grant,
    reg_img_frac,
    reg_acc_frac,
    reg_floor,
    rat_ret_valid,
    rat_ret_lane,
    rat_ret_entry,
    rat_clamp_pulse,
    rat_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] lan_rat_valid;
  input wire [LANES*REQ_W-1:0] lan_rat_entry;
  output reg [LANES-1:0] rat_grant;
  input wire [4:0] reg_img_frac;
  input wire [5:0] reg_acc_frac;
  input wire [23:0] reg_floor;
  output wire rat_ret_valid;
  output wire [LANE_W-1:0] rat_ret_lane;
  output wire [RET_W-1:0] rat_ret_entry;
  output wire rat_clamp_pulse;
  output wire rat_idle;

  // ===========================================================================
  // Entry fields and stages
  // ===========================================================================
  localparam integer TAG_LSB = 0;
  localparam integer FSUM_LSB = TAG_LSB + AO_TAG_W;
  localparam integer MULT_LSB = FSUM_LSB + AO_FSUM_W;
  localparam integer ADD_LSB = MULT_LSB + AO_MULT_W;
  localparam integer LEN_LSB = ADD_LSB + AO_ADD_W;
  localparam integer ENTRY_W = LEN_LSB + AO_LEN_W;

  localparam integer ML_W = AO_MULT_W + AO_LEN_W;
  localparam integer MULT_SPLIT = AO_MULT_W / 2;
  localparam integer PART_W = MULT_SPLIT + AO_LEN_W;
  localparam integer FLOAT_W = AO_MANT_W + AO_EXP_W + 1;
  localparam integer WIDE_EXP_W = AO_EXP_W + 2;
  localparam integer SHIFT_CNT_W = 5;
  localparam signed [WIDE_EXP_W-1:0] SCALE_BIAS = 40;
  localparam signed [WIDE_EXP_W-1:0] SHIFT_LIMIT = 63;
  localparam signed [WIDE_EXP_W-1:0] ALIGN_MAX = 25;
  localparam signed [AO_EXP_W-1:0] EXP_ONE = 1;

  // Stage at which each value is registered, counted from the grant
  localparam integer ST_ML = 3;
  localparam integer ST_FML = ST_ML + AO_FNORM_LATENCY;
  localparam integer ST_PROD = ST_FML + AO_FMUL_LATENCY;
  localparam integer ST_ALIGN = ST_PROD + 1;
  localparam integer ST_SHIFT = ST_ALIGN + 1;
  localparam integer ST_SUM = ST_SHIFT + 1;
  localparam integer ST_FLOOR = ST_SUM + 1;
  localparam integer ST_RCP = ST_FLOOR + AO_RECIP_LATENCY;
  localparam integer ST_SCALE = ST_RCP + AO_FMUL_LATENCY;
  localparam integer ST_OUT = ST_SCALE + 1;

  integer i;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // An instance of a module that does not exist stops elaboration, which
  // Verilog-2005 has no system task for.
  generate
    if ((REQ_W != ENTRY_W) || (RET_W != AO_SHIFT_W + AO_MANT_W + AO_TAG_W)) begin : g_bad_width
      ao_ratio_entry_width_mismatch u_stop ();
    end
  endgenerate

  // ===========================================================================
  // Rotating grant
  // ===========================================================================
  reg [LANE_W-1:0] next_lane;
  reg [LANE_W-1:0] pick_lane;
  reg              pick_found;
  reg [  LANE_W:0] probe_sum;
  reg [LANE_W-1:0] probe_lane;

  always @(*) begin
    pick_lane  = {LANE_W{1'b0}};
    pick_found = 1'b0;
    probe_sum  = {(LANE_W + 1) {1'b0}};
    probe_lane = {LANE_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      probe_sum = {1'b0, next_lane} + i[LANE_W:0];
      if (probe_sum >= LANES[LANE_W:0]) begin
        probe_sum = probe_sum - LANES[LANE_W:0];
      end
      probe_lane = probe_sum[LANE_W-1:0];
      if (!pick_found && lan_rat_valid[probe_lane]) begin
        pick_found = 1'b1;
        pick_lane  = probe_lane;
      end
    end
  end

  always @(*) begin
    rat_grant = {LANES{1'b0}};
    rat_grant[pick_lane] = pick_found;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_lane <= {LANE_W{1'b0}};
    end else if (pick_found) begin
      if ({1'b0, pick_lane} == LANES[LANE_W:0] - 1'b1) begin
        next_lane <= {LANE_W{1'b0}};
      end else begin
        next_lane <= pick_lane + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Valid, lane and tag pipeline
  // ===========================================================================
  reg [ST_OUT:1] valid_pipe;
  reg [LANE_W-1:0] lane_pipe[1:ST_OUT];
  reg [AO_TAG_W-1:0] tag_pipe[1:ST_OUT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {ST_OUT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[ST_OUT-1:1], pick_found};
    end
  end

  always @(posedge clk) begin
    lane_pipe[1] <= pick_lane;
    tag_pipe[1]  <= lan_rat_entry[pick_lane*REQ_W+TAG_LSB+:AO_TAG_W];
    for (i = 2; i <= ST_OUT; i = i + 1) begin
      lane_pipe[i] <= lane_pipe[i-1];
      tag_pipe[i]  <= tag_pipe[i-1];
    end
  end

  assign rat_idle = ~|valid_pipe;

  // ===========================================================================
  // Entry capture
  // ===========================================================================
  reg [AO_FSUM_W-1:0] fsum_s1;
  reg [AO_MULT_W-1:0] mult_s1;
  reg [ AO_ADD_W-1:0] add_s1;
  reg [ AO_LEN_W-1:0] len_s1;

  always @(posedge clk) begin
    fsum_s1 <= lan_rat_entry[pick_lane*REQ_W+FSUM_LSB+:AO_FSUM_W];
    mult_s1 <= lan_rat_entry[pick_lane*REQ_W+MULT_LSB+:AO_MULT_W];
    add_s1  <= lan_rat_entry[pick_lane*REQ_W+ADD_LSB+:AO_ADD_W];
    len_s1  <= lan_rat_entry[pick_lane*REQ_W+LEN_LSB+:AO_LEN_W];
  end

  // ===========================================================================
  // mult times length, split over two stages
  // ===========================================================================
  reg [PART_W-1:0] ml_high_s2;
  reg [PART_W-1:0] ml_low_s2;
  reg [AO_FSUM_W-1:0] fsum_s2;
  reg [ML_W-1:0] ml_s3;
  reg [AO_FSUM_W-1:0] fsum_s3;

  always @(posedge clk) begin
    ml_high_s2 <= mult_s1[AO_MULT_W-1:MULT_SPLIT] * len_s1;
    ml_low_s2  <= mult_s1[MULT_SPLIT-1:0] * len_s1;
    fsum_s2    <= fsum_s1;
    ml_s3      <= {ml_high_s2, {MULT_SPLIT{1'b0}}} + {{MULT_SPLIT{1'b0}}, ml_low_s2};
    fsum_s3    <= fsum_s2;
  end

  // add term waits until the product is ready
  reg [AO_ADD_W-1:0] add_pipe[2:ST_PROD-AO_FNORM_LATENCY];

  always @(posedge clk) begin
    add_pipe[2] <= add_s1;
    for (i = 3; i <= ST_PROD - AO_FNORM_LATENCY; i = i + 1) begin
      add_pipe[i] <= add_pipe[i-1];
    end
  end

  // ===========================================================================
  // Normalization and product
  // ===========================================================================
  wire [AO_MANT_W-1:0] fml_mant;
  wire signed [AO_EXP_W-1:0] fml_exp;
  wire fml_zero;
  wire [AO_MANT_W-1:0] sum_mant;
  wire signed [AO_EXP_W-1:0] sum_exp;
  wire sum_zero;
  wire [AO_MANT_W-1:0] addn_mant;
  wire signed [AO_EXP_W-1:0] addn_exp;
  wire addn_zero;
  wire [AO_MANT_W-1:0] floor_mant;
  wire signed [AO_EXP_W-1:0] floor_exp;
  // FLOOR reads at least one, so its zero flag is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire floor_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AO_MANT_W-1:0] prod_mant;
  wire signed [AO_EXP_W-1:0] prod_exp;
  wire prod_zero;

  ao_fnorm #(
      .IN_W(ML_W)
  ) u_norm_ml (
      .clk     (clk),
      .fn_value(ml_s3),
      .fn_mant (fml_mant),
      .fn_exp  (fml_exp),
      .fn_zero (fml_zero)
  );

  ao_fnorm #(
      .IN_W(AO_FSUM_W)
  ) u_norm_sum (
      .clk     (clk),
      .fn_value(fsum_s3),
      .fn_mant (sum_mant),
      .fn_exp  (sum_exp),
      .fn_zero (sum_zero)
  );

  ao_fnorm #(
      .IN_W(AO_ADD_W)
  ) u_norm_add (
      .clk     (clk),
      .fn_value(add_pipe[ST_PROD-AO_FNORM_LATENCY]),
      .fn_mant (addn_mant),
      .fn_exp  (addn_exp),
      .fn_zero (addn_zero)
  );

  // FLOOR is static outside IDLE, so its norm runs free
  ao_fnorm #(
      .IN_W(24)
  ) u_norm_floor (
      .clk     (clk),
      .fn_value(reg_floor),
      .fn_mant (floor_mant),
      .fn_exp  (floor_exp),
      .fn_zero (floor_zero)
  );

  ao_fmul u_mul_prod (
      .clk      (clk),
      .fm_a_mant(fml_mant),
      .fm_a_exp (fml_exp),
      .fm_a_zero(fml_zero),
      .fm_b_mant(sum_mant),
      .fm_b_exp (sum_exp),
      .fm_b_zero(sum_zero),
      .fm_mant  (prod_mant),
      .fm_exp   (prod_exp),
      .fm_zero  (prod_zero)
  );

  // mult times length is used again for the scale
  reg [FLOAT_W-1:0] fml_pipe[ST_FML+1:ST_RCP];

  always @(posedge clk) begin
    fml_pipe[ST_FML+1] <= {fml_zero, fml_exp, fml_mant};
    for (i = ST_FML + 2; i <= ST_RCP; i = i + 1) begin
      fml_pipe[i] <= fml_pipe[i-1];
    end
  end

  // ===========================================================================
  // Expected count: product plus add term
  // ===========================================================================
  wire signed [WIDE_EXP_W-1:0] prod_exp_adj;
  wire signed [WIDE_EXP_W-1:0] exp_diff;
  wire                         prod_big;
  wire signed [WIDE_EXP_W-1:0] align_dist;

  assign prod_exp_adj = {{(WIDE_EXP_W - AO_EXP_W) {prod_exp[AO_EXP_W-1]}}, prod_exp}
      - SCALE_BIAS - {{(WIDE_EXP_W - 5) {1'b0}}, reg_img_frac};
  assign exp_diff = prod_exp_adj - {{(WIDE_EXP_W - AO_EXP_W) {addn_exp[AO_EXP_W-1]}}, addn_exp};
  assign prod_big = addn_zero || (!prod_zero && (exp_diff >= 0));
  assign align_dist = prod_big ? exp_diff : -exp_diff;

  reg        [  AO_MANT_W-1:0] big_mant_s7;
  reg signed [   AO_EXP_W-1:0] big_exp_s7;
  reg        [  AO_MANT_W-1:0] small_mant_s7;
  reg        [SHIFT_CNT_W-1:0] align_s7;
  reg                          zero_s7;

  always @(posedge clk) begin
    big_mant_s7 <= prod_big ? prod_mant : addn_mant;
    big_exp_s7 <= prod_big ? prod_exp_adj[AO_EXP_W-1:0] : addn_exp;
    small_mant_s7 <= prod_big ? (addn_zero ? {AO_MANT_W{1'b0}} : addn_mant)
                              : (prod_zero ? {AO_MANT_W{1'b0}} : prod_mant);
    align_s7 <= (align_dist > ALIGN_MAX) ? ALIGN_MAX[SHIFT_CNT_W-1:0] : align_dist[SHIFT_CNT_W-1:0];
    zero_s7 <= prod_zero && addn_zero;
  end

  reg        [AO_MANT_W-1:0] big_mant_s8;
  reg signed [ AO_EXP_W-1:0] big_exp_s8;
  reg        [AO_MANT_W-1:0] small_mant_s8;
  reg                        zero_s8;

  always @(posedge clk) begin
    big_mant_s8   <= big_mant_s7;
    big_exp_s8    <= big_exp_s7;
    small_mant_s8 <= small_mant_s7 >> align_s7;
    zero_s8       <= zero_s7;
  end

  wire       [  AO_MANT_W:0] mant_sum;
  reg        [AO_MANT_W-1:0] fp_mant_s9;
  reg signed [ AO_EXP_W-1:0] fp_exp_s9;
  reg                        fp_zero_s9;

  assign mant_sum = {1'b0, big_mant_s8} + {1'b0, small_mant_s8};

  always @(posedge clk) begin
    fp_mant_s9 <= mant_sum[AO_MANT_W] ? mant_sum[AO_MANT_W:1] : mant_sum[AO_MANT_W-1:0];
    fp_exp_s9  <= mant_sum[AO_MANT_W] ? big_exp_s8 + EXP_ONE : big_exp_s8;
    fp_zero_s9 <= zero_s8;
  end

  // ===========================================================================
  // Floor clamp
  // ===========================================================================
  wire below_floor;
  reg [AO_MANT_W-1:0] fp_mant_s10;
  reg signed [AO_EXP_W-1:0] fp_exp_s10;
  reg clamp_s10;

  assign below_floor = fp_zero_s9 || (fp_exp_s9 < floor_exp)
      || ((fp_exp_s9 == floor_exp) && (fp_mant_s9 < floor_mant));

  always @(posedge clk) begin
    fp_mant_s10 <= below_floor ? floor_mant : fp_mant_s9;
    fp_exp_s10  <= below_floor ? floor_exp : fp_exp_s9;
    clamp_s10   <= below_floor;
  end

  assign rat_clamp_pulse = valid_pipe[ST_FLOOR] && clamp_s10;

  // ===========================================================================
  // Reciprocal and scale
  // ===========================================================================
  wire [AO_MANT_W-1:0] rcp_mant;
  wire signed [AO_EXP_W-1:0] rcp_exp;
  wire [AO_MANT_W-1:0] sc_mant;
  wire signed [AO_EXP_W-1:0] sc_exp;
  wire sc_zero;
  wire [FLOAT_W-1:0] fml_late;

  assign fml_late = fml_pipe[ST_RCP];

  ao_recip u_recip (
      .clk        (clk),
      .rcp_in_mant(fp_mant_s10),
      .rcp_in_exp (fp_exp_s10),
      .rcp_mant   (rcp_mant),
      .rcp_exp    (rcp_exp)
  );

  ao_fmul u_mul_scale (
      .clk      (clk),
      .fm_a_mant(fml_late[AO_MANT_W-1:0]),
      .fm_a_exp (fml_late[AO_MANT_W+:AO_EXP_W]),
      .fm_a_zero(fml_late[FLOAT_W-1]),
      .fm_b_mant(rcp_mant),
      .fm_b_exp (rcp_exp),
      .fm_b_zero(1'b0),
      .fm_mant  (sc_mant),
      .fm_exp   (sc_exp),
      .fm_zero  (sc_zero)
  );

  // ===========================================================================
  // Mantissa and shift
  // ===========================================================================
  wire signed [WIDE_EXP_W-1:0] sc_exp_adj;
  reg [AO_MANT_W-1:0] out_mant;
  reg [AO_SHIFT_W-1:0] out_shift;

  assign sc_exp_adj = {{(WIDE_EXP_W - AO_EXP_W) {sc_exp[AO_EXP_W-1]}}, sc_exp}
      + {{(WIDE_EXP_W - 6) {1'b0}}, reg_acc_frac} - SCALE_BIAS;

  always @(posedge clk) begin
    if (sc_zero || (sc_exp_adj < -SHIFT_LIMIT)) begin
      out_mant  <= {AO_MANT_W{1'b0}};
      out_shift <= {AO_SHIFT_W{1'b0}};
    end else if (sc_exp_adj > 0) begin
      out_mant  <= {AO_MANT_W{1'b1}};
      out_shift <= {AO_SHIFT_W{1'b0}};
    end else begin
      out_mant  <= sc_mant;
      out_shift <= {AO_SHIFT_W{1'b0}} - sc_exp_adj[AO_SHIFT_W-1:0];
    end
  end

  assign rat_ret_valid = valid_pipe[ST_OUT];
  assign rat_ret_lane  = lane_pipe[ST_OUT];
  assign rat_ret_entry = {out_shift, out_mant, tag_pipe[ST_OUT]};

endmodule
