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
    input wire                       s_axil_awvalid,
    input wire                       s_axil_awready,
    input wire                       s_axil_wvalid,
    input wire                       s_axil_wready,
    input wire [                1:0] s_axil_bresp,
    input wire                       s_axil_bvalid,
    input wire                       s_axil_bready,
    input wire                       s_axil_arvalid,
    input wire                       s_axil_arready,
    input wire [               31:0] s_axil_rdata,
    input wire [                1:0] s_axil_rresp,
    input wire                       s_axil_rvalid,
    input wire                       s_axil_rready,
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

  localparam [1:0] RESP_SLVERR = 2'b10;

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite handshakes
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      s_axil_rvalid && (s_axil_rresp == RESP_SLVERR) |-> s_axil_rdata == '0);

  // One write and one read in flight
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  reg read_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_open <= 1'b0;
    else if (s_axil_arvalid && s_axil_arready) read_open <= 1'b1;
    else if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) read_open |-> !s_axil_arready);

  a_response_of_read :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) s_axil_rvalid |-> read_open);

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      write_fire |=> s_axil_bvalid && (s_axil_bresp == (refused ? RESP_SLVERR : 2'b00)));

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
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .cfg_run       (cfg_run),
    .cfg_flush     (cfg_flush),
    .st_empty      (rg_empty),
    .write_fire    (rg_write_fire),
    .refused       (rg_refused),
    .counter_clear (rg_counter_clear),
    .flush_done    (rg_flush_done),
    .sticky        (rg_sticky),
    .irq_enable    (rg_irq_enable),
    .irq           (irq),
    .counters      (rg_counter_flat[SLOTS*COUNTER_W-1:0])
);
