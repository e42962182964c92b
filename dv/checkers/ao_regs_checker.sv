// =============================================================================
// ao_regs_checker.sv : register port and counter assertions
// =============================================================================

module ao_regs_checker #(
    parameter integer ADDR_W    = 16,
    parameter integer DATA_W    = 32,
    parameter integer STICKY_W  = 7,
    parameter integer CNT_COUNT = 21,
    parameter integer COUNTER_W = 32
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [             ADDR_W-1:0] s_axil_awaddr,
    input wire                           s_axil_awvalid,
    input wire                           s_axil_awready,
    input wire [             DATA_W-1:0] s_axil_wdata,
    input wire [           DATA_W/8-1:0] s_axil_wstrb,
    input wire                           s_axil_wvalid,
    input wire                           s_axil_wready,
    input wire [                    1:0] s_axil_bresp,
    input wire                           s_axil_bvalid,
    input wire                           s_axil_bready,
    input wire [             ADDR_W-1:0] s_axil_araddr,
    input wire                           s_axil_arvalid,
    input wire                           s_axil_arready,
    input wire [             DATA_W-1:0] s_axil_rdata,
    input wire [                    1:0] s_axil_rresp,
    input wire                           s_axil_rvalid,
    input wire                           s_axil_rready,
    input wire [           STICKY_W-1:0] sticky_set,
    input wire [           STICKY_W-1:0] sticky,
    input wire [           STICKY_W-1:0] irq_enable,
    input wire                           irq,
    input wire                           cnt_clear_now,
    input wire [CNT_COUNT*COUNTER_W-1:0] cnt_value,
    input wire                           floor_nonzero
);

  wire aw_take = s_axil_awvalid & s_axil_awready;
  wire w_take = s_axil_wvalid & s_axil_wready;
  wire b_take = s_axil_bvalid & s_axil_bready;
  wire ar_take = s_axil_arvalid & s_axil_arready;
  wire r_take = s_axil_rvalid & s_axil_rready;

  // Reset and the cycle after it
  reg  after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // Transactions open between address or data and response
  reg aw_open;
  reg w_open;
  reg ar_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_take) aw_open <= 1'b1;
      else if (b_take) aw_open <= 1'b0;
      if (w_take) w_open <= 1'b1;
      else if (b_take) w_open <= 1'b0;
      if (ar_take) ar_open <= 1'b1;
      else if (r_take) ar_open <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready in reset
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk)
      after_reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid);

  // ---------------------------------------------------------------------------
  // Master side held until ready
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Slave side held until ready
  // ---------------------------------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_bvalid |-> !s_axil_bresp[0]);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_rvalid |-> !s_axil_rresp[0]);

  // ---------------------------------------------------------------------------
  // One write and one read outstanding
  // ---------------------------------------------------------------------------
  a_one_aw :
  assert property (@(posedge clk) disable iff (after_reset) aw_open |-> !s_axil_awready);

  a_one_w :
  assert property (@(posedge clk) disable iff (after_reset) w_open |-> !s_axil_wready);

  a_one_ar :
  assert property (@(posedge clk) disable iff (after_reset) ar_open |-> !s_axil_arready);

  a_b_answers :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_bvalid |-> aw_open && w_open);

  a_r_answers :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_rvalid |-> ar_open);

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
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .STICKY_W (AO_STICKY_W),
    .CNT_COUNT(AO_CNT_COUNT),
    .COUNTER_W(COUNTER_W)
) u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .sticky_set    (sticky_set),
    .sticky        (reg_sticky),
    .irq_enable    (reg_irq_enable),
    .irq           (irq),
    .cnt_clear_now (reg_cnt_clear_now),
    .cnt_value     (reg_cnt_value),
    .floor_nonzero (|reg_floor)
);
