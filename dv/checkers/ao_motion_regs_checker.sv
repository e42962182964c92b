// =============================================================================
// ao_motion_regs_checker.sv : refused writes, commands, irq and counters
// =============================================================================

module ao_motion_regs_checker #(
    parameter integer CONFIG_W  = 300,
    parameter integer COUNTERS  = 22,
    parameter integer COUNTER_W = 48,
    parameter integer STICKY_W  = 5
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          write_fire,
    input wire                          refused,
    input wire                          apply,
    input wire                          wr_config,
    input wire                          wr_ctrl,
    input wire                          run,
    input wire                          idle,
    input wire                          counter_clear,
    input wire                          resync,
    input wire                          pose_clear,
    input wire [          CONFIG_W-1:0] config_bus,
    input wire [          STICKY_W-1:0] sticky,
    input wire [          STICKY_W-1:0] irq_enable,
    input wire                          irq,
    input wire [COUNTERS*COUNTER_W-1:0] counters
);

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Configuration and commands
  // ---------------------------------------------------------------------------
  a_config_guarded :
  assert property (@(posedge clk) disable iff (!rst_n) !(apply && wr_config) |=> $stable(
      config_bus
  ));

  a_config_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) apply && wr_config |-> !run && idle);

  a_refused_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire && refused |=> $stable(
      config_bus
  ) && $stable(
      run
  ));

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_clear || pose_clear |-> !run && idle && apply && wr_ctrl);

  a_resync_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) resync |-> apply && wr_ctrl);

  // ---------------------------------------------------------------------------
  // irq
  // ---------------------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky & irq_enable));

  // ---------------------------------------------------------------------------
  // Counters only grow, except by a clear
  // ---------------------------------------------------------------------------
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire [COUNTER_W-1:0] value = counters[counter*COUNTER_W+:COUNTER_W];
      reg  [COUNTER_W-1:0] last_value;
      reg                  last_clear;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_value <= '0;
          last_clear <= 1'b0;
        end else begin
          last_value <= value;
          last_clear <= counter_clear;
        end
      end

      a_grows :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          !last_clear |-> value >= last_value);
    end
  endgenerate

endmodule

bind ao_motion_regs ao_motion_regs_checker #(
    .CONFIG_W (2 * AO_MC_RADIUS_W + AO_MC_CCOUNT_W + AO_MC_RCOUNT_W + AO_MC_PITCH_W +
               2 * AO_MC_RECIP_W + 2 * AO_MC_ANGLE_W + AO_MC_BIN_WIDTH_W + AO_MC_TOF_LIMIT_W +
               AO_MC_RESYNC_W + AO_MC_WAIT_W + AO_MC_NORM_TOL_W),
    .COUNTERS(COUNTERS),
    .COUNTER_W(COUNTER_W),
    .STICKY_W(AO_MK_W)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_fire(rg_write_fire),
    .refused(rg_refused),
    .apply(rg_apply),
    .wr_config(rg_wr_config),
    .wr_ctrl(rg_wr_ctrl),
    .run(reg_run),
    .idle(rg_idle),
    .counter_clear(rg_counter_clear),
    .resync(reg_resync),
    .pose_clear(reg_pose_clear),
    .config_bus({
      reg_radius,
      reg_fov_radius,
      reg_crystals,
      reg_ring_count,
      reg_ring_pitch,
      reg_ring_recip,
      reg_phi0,
      reg_angle_step,
      reg_tof_bin_width,
      reg_tof_bin_recip,
      reg_tof_limit,
      reg_resync_length,
      reg_pose_wait,
      reg_norm_tol
    }),
    .sticky(rg_sticky),
    .irq_enable(rg_irq_enable),
    .irq(irq),
    .counters(rg_counter_flat[COUNTERS*COUNTER_W-1:0])
);
