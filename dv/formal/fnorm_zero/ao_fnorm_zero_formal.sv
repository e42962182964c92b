// =============================================================================
// ao_fnorm_zero_formal.sv : zero exponent reaches the ratio at FLOOR zero
// =============================================================================

module ao_fnorm_zero_formal #(
    parameter LANES = 2,
    parameter LANE_W = 1,
    parameter REQ_W = 115,
    parameter RET_W = 33
) (
    input                   clk,
    input                   rst_n,
    input [      LANES-1:0] lan_rat_valid,
    input [LANES*REQ_W-1:0] lan_rat_entry,
    input [            4:0] reg_img_frac,
    input [            5:0] reg_acc_frac,
    input [           23:0] reg_floor
);

  // ---------------------------------------------------------------------------
  // Both sides
  // ---------------------------------------------------------------------------
  // The proof script flattens ao_ratio twice, as ao_ratio_ref with the RTL
  // normalize and as ao_ratio_free with ao_fnorm_free.sv. REQ_W and RET_W are
  // the defaults of ao_ratio.
  wire [ LANES-1:0] ref_grant;
  wire              ref_ret_valid;
  wire [LANE_W-1:0] ref_ret_lane;
  wire [ RET_W-1:0] ref_ret_entry;
  wire              ref_clamp_pulse;
  wire              ref_idle;
  wire [ LANES-1:0] free_grant;
  wire              free_ret_valid;
  wire [LANE_W-1:0] free_ret_lane;
  wire [ RET_W-1:0] free_ret_entry;
  wire              free_clamp_pulse;
  wire              free_idle;

  ao_ratio_ref u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .lan_rat_valid  (lan_rat_valid),
      .lan_rat_entry  (lan_rat_entry),
      .rat_grant      (ref_grant),
      .reg_img_frac   (reg_img_frac),
      .reg_acc_frac   (reg_acc_frac),
      .reg_floor      (reg_floor),
      .rat_ret_valid  (ref_ret_valid),
      .rat_ret_lane   (ref_ret_lane),
      .rat_ret_entry  (ref_ret_entry),
      .rat_clamp_pulse(ref_clamp_pulse),
      .rat_idle       (ref_idle)
  );

  ao_ratio_free u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .lan_rat_valid  (lan_rat_valid),
      .lan_rat_entry  (lan_rat_entry),
      .rat_grant      (free_grant),
      .reg_img_frac   (reg_img_frac),
      .reg_acc_frac   (reg_acc_frac),
      .reg_floor      (reg_floor),
      .rat_ret_valid  (free_ret_valid),
      .rat_ret_lane   (free_ret_lane),
      .rat_ret_entry  (free_ret_entry),
      .rat_clamp_pulse(free_clamp_pulse),
      .rat_idle       (free_idle)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Outputs differ
  // ---------------------------------------------------------------------------
  // FLOOR is free here, and the outputs can differ once it reads zero. The
  // equivalence proof holds FLOOR above zero, so this shows that its free
  // exponent is not a constant that no reader sees.
  always @(*) begin
    if (started && rst_n) cover (ref_ret_valid && free_ret_entry != ref_ret_entry);
  end

endmodule
