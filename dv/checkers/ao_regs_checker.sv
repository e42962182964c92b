// =============================================================================
// ao_regs_checker.sv : register port and counter assertions
// =============================================================================

module ao_regs_checker #(
    parameter integer STICKY_W  = 7,
    parameter integer CNT_COUNT = 21,
    parameter integer COUNTER_W = 32
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [           STICKY_W-1:0] sticky_set,
    input wire [           STICKY_W-1:0] sticky,
    input wire [           STICKY_W-1:0] irq_enable,
    input wire                           irq,
    input wire                           cnt_clear_now,
    input wire [CNT_COUNT*COUNTER_W-1:0] cnt_value,
    input wire                           floor_nonzero
);

  // Reset and the cycle after it
  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Sticky bits, interrupt and counters
  // ---------------------------------------------------------------------------
  a_sticky_set_wins :
  assert property (@(posedge clk) disable iff (after_reset) 1'b1 |=> (sticky & $past(
      sticky_set
  )) == $past(
      sticky_set
  ));

  a_irq_flop :
  assert property (@(posedge clk) disable iff (after_reset) 1'b1 |=> irq == |($past(
      sticky
  ) & $past(
      irq_enable
  )));

  // A write of zero stores one, which the ratio floor relies on
  a_floor_nonzero :
  assert property (@(posedge clk) disable iff (after_reset) floor_nonzero);

  genvar counter;
  generate
    for (counter = 0; counter < CNT_COUNT; counter = counter + 1) begin : g_counter
      a_counter_rises :
      assert property (@(posedge clk) disable iff (after_reset)
          !cnt_clear_now |=>
          cnt_value[counter*COUNTER_W+:COUNTER_W] >= $past(
          cnt_value[counter*COUNTER_W+:COUNTER_W]
      ));

      a_counter_clears :
      assert property (@(posedge clk) disable iff (after_reset)
          cnt_clear_now |=> cnt_value[counter*COUNTER_W+:COUNTER_W] == 0);
    end
  endgenerate

endmodule

bind ao_regs ao_regs_checker #(
    .STICKY_W (AO_STICKY_W),
    .CNT_COUNT(AO_CNT_COUNT),
    .COUNTER_W(COUNTER_W)
) u_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sticky_set   (sticky_set),
    .sticky       (reg_sticky),
    .irq_enable   (reg_irq_enable),
    .irq          (irq),
    .cnt_clear_now(reg_cnt_clear_now),
    .cnt_value    (reg_cnt_value),
    .floor_nonzero(|reg_floor)
);
