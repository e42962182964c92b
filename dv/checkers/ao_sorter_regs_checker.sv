// =============================================================================
// ao_sorter_regs_checker.sv : register port, control and counter assertions
// =============================================================================

module ao_sorter_regs_checker #(
    parameter integer SLOTS     = 146,
    parameter integer COUNTER_W = 48,
    parameter integer STICKY_W  = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       cfg_run,
    input wire                       cfg_flush,
    input wire                       st_empty,
    input wire                       write_fire,
    input wire                       refused,
    input wire                       counter_clear,
    input wire                       flush_done,
    input wire [       STICKY_W-1:0] sticky,
    input wire [       STICKY_W-1:0] irq_enable,
    input wire                       irq,
    input wire [SLOTS*COUNTER_W-1:0] counters
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Write spacing
  // ---------------------------------------------------------------------------
  // The delay limit flag needs writes three cycles apart
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      write_fire |=> !write_fire ##1 !write_fire);

  // ---------------------------------------------------------------------------
  // Run, flush and sticky bits
  // ---------------------------------------------------------------------------
  a_flush_not_running :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) cfg_flush |-> !cfg_run);

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      counter_clear |-> !cfg_run && !cfg_flush && st_empty);

  a_config_error :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      write_fire && refused |=> sticky[AO_SK_CONFIG_ERROR]);

  a_flush_done :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      flush_done |=> !cfg_flush && sticky[AO_SK_FLUSH_DONE]);

  a_irq_exact :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) irq == |(sticky & irq_enable));

  // ---------------------------------------------------------------------------
  // Counters: never falling but by a clear, saturating, cleared together
  // ---------------------------------------------------------------------------
  // A rise of more than one is allowed, because a testbench may deposit a
  // counter near saturation.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_counter
      a_counter_rises :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          !counter_clear |=> counters[slot*COUNTER_W+:COUNTER_W] >= $past(
          counters[slot*COUNTER_W+:COUNTER_W]
      ));

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          !counter_clear && (counters[slot*COUNTER_W+:COUNTER_W] == {COUNTER_W{1'b1}}) |=>
          counters[slot*COUNTER_W+:COUNTER_W] == {COUNTER_W{1'b1}});

      a_counter_clears :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          counter_clear |=> counters[slot*COUNTER_W+:COUNTER_W] == '0);
    end
  endgenerate

endmodule

bind ao_sorter_regs ao_sorter_regs_checker #(
    .SLOTS    (SLOTS),
    .COUNTER_W(COUNTER_W),
    .STICKY_W (AO_SK_W)
) u_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_run      (cfg_run),
    .cfg_flush    (cfg_flush),
    .st_empty     (rg_empty),
    .write_fire   (rg_write_fire),
    .refused      (rg_refused),
    .counter_clear(rg_counter_clear),
    .flush_done   (rg_flush_done),
    .sticky       (rg_sticky),
    .irq_enable   (rg_irq_enable),
    .irq          (irq),
    .counters     (rg_counter_flat[SLOTS*COUNTER_W-1:0])
);
