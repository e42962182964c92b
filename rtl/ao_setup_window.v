// =============================================================================
// ao_setup_window.v : TOF window clip and step range
// =============================================================================
module ao_setup_window (
    clk,
    win_tof_on,
    reg_tof_window,
    win_tof_cn_s27,
    win_ilen_s27,
    win_um2_s30,
    win_fov_lo_s27,
    win_fov_hi_s27,
    win_early_empty_s34,
    win_empty_s35,
    win_start_s35,
    win_steps_s35
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer CW = AO_COORD_W;
  localparam integer PW = AO_PLANE_W;
  localparam integer BW = 24;
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_C_W = 10 + AO_TOFREG_W;
  localparam integer TCN_W = TOF_C_W + 1;
  localparam integer ILEN_LOW_W = 9;
  localparam integer ILEN_HIGH_W = AO_LEN_W - ILEN_LOW_W;
  localparam integer CI_PROD_W = TCN_W + AO_LEN_W + 1;
  localparam integer HW_LOW_W = AO_TOFREG_W + ILEN_LOW_W;
  localparam integer HW_HIGH_W = AO_TOFREG_W + ILEN_HIGH_W;
  localparam integer HW_TOTAL_W = AO_TOFREG_W + AO_LEN_W;
  localparam integer CTR_W = TOF_C_W + 3;
  localparam integer PICK = 16;
  localparam integer RANGE_W = CTR_W + 1 - PICK;
  localparam [BW-1:0] BW_ONE = {{(BW - 1) {1'b0}}, 1'b1};
  localparam [PW-1:0] PW_ONE = {{(PW - 1) {1'b0}}, 1'b1};

  input clk;
  input win_tof_on;
  input [AO_TOFREG_W-1:0] reg_tof_window;
  input [TCN_W-1:0] win_tof_cn_s27;
  input [AO_LEN_W-1:0] win_ilen_s27;
  input [UM2_W-1:0] win_um2_s30;
  input [BW-1:0] win_fov_lo_s27;
  input [BW-1:0] win_fov_hi_s27;
  input win_early_empty_s34;
  output win_empty_s35;
  output [PW-1:0] win_start_s35;
  output [PW-1:0] win_steps_s35;

  function automatic signed [BW-1:0] bound_max;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_max = (first > second) ? first : second;
    end
  endfunction

  function automatic signed [BW-1:0] bound_min;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_min = (first < second) ? first : second;
    end
  endfunction

  // ===========================================================================
  // Stages 28 to 33: TOF window clip
  // ===========================================================================
  wire [CI_PROD_W-1:0] ci_prod_s30;

  ao_setup_mul #(
      .A_W(TCN_W),
      .B_W(AO_LEN_W + 1)
  ) u_mul_ci (
      .clk        (clk),
      .mul_a      (win_tof_cn_s27),
      .mul_b      ({1'b0, win_ilen_s27}),
      .mul_product(ci_prod_s30)
  );

  wire [HW_LOW_W-1:0] window_low_wide = {{ILEN_LOW_W{1'b0}}, reg_tof_window};
  wire [HW_HIGH_W-1:0] window_high_wide = {{ILEN_HIGH_W{1'b0}}, reg_tof_window};
  wire [HW_LOW_W-1:0] hw_ilen_low = {{AO_TOFREG_W{1'b0}}, win_ilen_s27[ILEN_LOW_W-1:0]};
  wire [HW_HIGH_W-1:0] hw_ilen_high = {{AO_TOFREG_W{1'b0}}, win_ilen_s27[AO_LEN_W-1:ILEN_LOW_W]};

  reg [HW_LOW_W-1:0] hw_low_s28;
  reg [HW_HIGH_W-1:0] hw_high_s28;
  reg [AO_TOFREG_W-1:0] hw_s29;
  reg [AO_TOFREG_W-1:0] hw_s30;
  reg [AO_TOFREG_W-1:0] hw_s31;
  reg signed [CTR_W-1:0] ctr_s31;
  reg signed [CTR_W:0] ctr_lo_s32;
  reg signed [CTR_W:0] ctr_hi_s32;
  reg signed [BW-1:0] tof_lo_s33;
  reg signed [BW-1:0] tof_hi_s33;
  reg signed [BW-1:0] fov_lo_s28;
  reg signed [BW-1:0] fov_hi_s28;
  reg signed [BW-1:0] fov_lo_s29;
  reg signed [BW-1:0] fov_hi_s29;
  reg signed [BW-1:0] fov_lo_s30;
  reg signed [BW-1:0] fov_hi_s30;
  reg signed [BW-1:0] fov_lo_s31;
  reg signed [BW-1:0] fov_hi_s31;
  reg signed [BW-1:0] fov_lo_s32;
  reg signed [BW-1:0] fov_hi_s32;
  reg signed [BW-1:0] fov_lo_s33;
  reg signed [BW-1:0] fov_hi_s33;

  wire signed [CTR_W-1:0] ci_s30 = ci_prod_s30[PICK+:CTR_W];
  wire [HW_TOTAL_W-1:0] hw_total = {hw_high_s28, {ILEN_LOW_W{1'b0}}}
                                 + {{(HW_TOTAL_W - HW_LOW_W) {1'b0}}, hw_low_s28};
  wire signed [CTR_W-1:0] um2_twice = $signed(
      {{(CTR_W - UM2_W - 1) {win_um2_s30[UM2_W-1]}}, win_um2_s30, 1'b0}
  );
  wire signed [CTR_W:0] hw_wide = $signed({{(CTR_W + 1 - AO_TOFREG_W) {1'b0}}, hw_s31});
  wire signed [CTR_W:0] ctr_wide = $signed({ctr_s31[CTR_W-1], ctr_s31});
  wire signed [BW-1:0] tof_lo_floor = $signed(
      {{(BW - RANGE_W) {ctr_lo_s32[CTR_W]}}, ctr_lo_s32[CTR_W:PICK]}
  );
  wire signed [BW-1:0] tof_hi_floor = $signed(
      {{(BW - RANGE_W) {ctr_hi_s32[CTR_W]}}, ctr_hi_s32[CTR_W:PICK]}
  );

  always @(posedge clk) begin
    hw_low_s28  <= window_low_wide * hw_ilen_low;
    hw_high_s28 <= window_high_wide * hw_ilen_high;

    hw_s29      <= hw_total[PICK+:AO_TOFREG_W];
    hw_s30      <= hw_s29;
    hw_s31      <= hw_s30;

    ctr_s31     <= um2_twice + ci_s30;

    ctr_lo_s32  <= ctr_wide - hw_wide;
    ctr_hi_s32  <= ctr_wide + hw_wide;

    tof_lo_s33  <= tof_lo_floor - $signed(BW_ONE);
    tof_hi_s33  <= tof_hi_floor + $signed(BW_ONE);

    fov_lo_s28  <= win_fov_lo_s27;
    fov_hi_s28  <= win_fov_hi_s27;
    fov_lo_s29  <= fov_lo_s28;
    fov_hi_s29  <= fov_hi_s28;
    fov_lo_s30  <= fov_lo_s29;
    fov_hi_s30  <= fov_hi_s29;
    fov_lo_s31  <= fov_lo_s30;
    fov_hi_s31  <= fov_hi_s30;
    fov_lo_s32  <= fov_lo_s31;
    fov_hi_s32  <= fov_hi_s31;
    fov_lo_s33  <= fov_lo_s32;
    fov_hi_s33  <= fov_hi_s32;
  end

  // ===========================================================================
  // Stages 34 to 35: step range
  // ===========================================================================
  reg signed [BW-1:0] lo_s34;
  reg signed [BW-1:0] hi_s34;
  reg empty_s35;
  reg [PW-1:0] start_s35;
  reg [PW-1:0] steps_s35;

  wire [PW-1:0] steps_count = hi_s34[PW-1:0] - lo_s34[PW-1:0] + PW_ONE;

  always @(posedge clk) begin
    lo_s34    <= win_tof_on ? bound_max(fov_lo_s33, tof_lo_s33) : fov_lo_s33;
    hi_s34    <= win_tof_on ? bound_min(fov_hi_s33, tof_hi_s33) : fov_hi_s33;

    empty_s35 <= win_early_empty_s34 || (lo_s34 > hi_s34);
    start_s35 <= lo_s34[PW-1:0];
    steps_s35 <= steps_count;
  end

  assign win_empty_s35 = empty_s35;
  assign win_start_s35 = start_s35;
  assign win_steps_s35 = steps_s35;

endmodule
