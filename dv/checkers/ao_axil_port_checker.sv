// =============================================================================
// ao_axil_port_checker.sv : AXI4-Lite rules at a top port
// =============================================================================
module ao_axil_port_checker #(
    parameter integer ADDR_W = 16
) (
    input  logic                     aclk,
    input  logic                     aresetn,
    input  logic        [ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_awvalid,
    input  logic                     s_axil_awready,
    input  logic        [      31:0] s_axil_wdata,
    input  logic        [       3:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    input  logic                     s_axil_wready,
    input  logic        [       1:0] s_axil_bresp,
    input  logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic        [ADDR_W-1:0] s_axil_araddr,
    input  logic                     s_axil_arvalid,
    input  logic                     s_axil_arready,
    input  logic        [      31:0] s_axil_rdata,
    input  logic        [       1:0] s_axil_rresp,
    input  logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output int unsigned              failures,
    output logic                     write_open
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  initial failures = 0;

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  axil_aw_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else begin
    failures++;
    $error("AXI4-Lite AW withdrawn or changed before awready");
  end

  axil_w_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else begin
    failures++;
    $error("AXI4-Lite W withdrawn or changed before wready");
  end

  axil_b_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("AXI4-Lite B withdrawn or changed before bready");
  end

  axil_ar_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else begin
    failures++;
    $error("AXI4-Lite AR withdrawn or changed before arready");
  end

  axil_r_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else begin
    failures++;
    $error("AXI4-Lite R withdrawn or changed before rready");
  end

  // ---------------------------------------------------------------------------
  // Transaction order
  // ---------------------------------------------------------------------------
  wire  axil_aw_fire = s_axil_awvalid && s_axil_awready;
  wire  axil_w_fire = s_axil_wvalid && s_axil_wready;
  wire  axil_b_fire = s_axil_bvalid && s_axil_bready;
  wire  axil_ar_fire = s_axil_arvalid && s_axil_arready;
  wire  axil_r_fire = s_axil_rvalid && s_axil_rready;

  logic axil_aw_taken;
  logic axil_w_taken;
  logic axil_ar_taken;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      axil_aw_taken <= 1'b0;
      axil_w_taken  <= 1'b0;
      axil_ar_taken <= 1'b0;
    end else begin
      if (axil_b_fire) begin
        axil_aw_taken <= 1'b0;
        axil_w_taken  <= 1'b0;
      end
      if (axil_aw_fire) axil_aw_taken <= 1'b1;
      if (axil_w_fire) axil_w_taken <= 1'b1;
      if (axil_r_fire) axil_ar_taken <= 1'b0;
      if (axil_ar_fire) axil_ar_taken <= 1'b1;
    end
  end

  assign write_open = axil_aw_taken || axil_w_taken;

  axil_b_after_aw_w_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_bvalid |-> axil_aw_taken && axil_w_taken)
  else begin
    failures++;
    $error("AXI4-Lite B before its AW and W were taken");
  end

  axil_r_after_ar_a :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> axil_ar_taken)
  else begin
    failures++;
    $error("AXI4-Lite R without a read");
  end

  axil_one_write_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      axil_aw_fire |-> !axil_aw_taken || axil_b_fire)
  else begin
    failures++;
    $error("AXI4-Lite second write address taken before B");
  end

  axil_one_read_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      axil_ar_fire |-> !axil_ar_taken || axil_r_fire)
  else begin
    failures++;
    $error("AXI4-Lite second read address taken before R");
  end

  axil_error_zero_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0)
  else begin
    failures++;
    $error("AXI4-Lite read error with data %08h", s_axil_rdata);
  end

endmodule
