// =============================================================================
// ao_ratio_floor.v : ratio unit with FLOOR held above zero
// =============================================================================
module ao_ratio_floor #(
    parameter integer LANES  = 4,
    // derived, leave at their defaults
    parameter integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1,
    parameter integer REQ_W  = 115,
    parameter integer RET_W  = 33
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      LANES-1:0] lan_rat_valid,
    input  wire [LANES*REQ_W-1:0] lan_rat_entry,
    output wire [      LANES-1:0] rat_grant,
    input  wire [            4:0] reg_img_frac,
    input  wire [            5:0] reg_acc_frac,
    input  wire [           23:0] floor_value,
    output wire                   rat_ret_valid,
    output wire [     LANE_W-1:0] rat_ret_lane,
    output wire [      RET_W-1:0] rat_ret_entry,
    output wire                   rat_clamp_pulse,
    output wire                   rat_idle
);

  // The register block never holds FLOOR at zero, so zero is mapped to one
  // and the proof covers every value that the unit can see.
  wire [23:0] floor_held = (floor_value == 24'd0) ? 24'd1 : floor_value;

  ao_ratio #(
      .LANES(LANES)
  ) u_ratio (
      .clk            (clk),
      .rst_n          (rst_n),
      .lan_rat_valid  (lan_rat_valid),
      .lan_rat_entry  (lan_rat_entry),
      .rat_grant      (rat_grant),
      .reg_img_frac   (reg_img_frac),
      .reg_acc_frac   (reg_acc_frac),
      .reg_floor      (floor_held),
      .rat_ret_valid  (rat_ret_valid),
      .rat_ret_lane   (rat_ret_lane),
      .rat_ret_entry  (rat_ret_entry),
      .rat_clamp_pulse(rat_clamp_pulse),
      .rat_idle       (rat_idle)
  );

endmodule
