// =============================================================================
// ao_recon_port_checker.sv : protocol rules at the top ports
// =============================================================================
module ao_recon_port_checker (
    input logic         aclk,
    input logic         aresetn,
    input logic [127:0] s_axis_event_tdata,
    input logic         s_axis_event_tvalid,
    input logic         s_axis_event_tready,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [ 15:0] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [  3:0] s_axi_awid,
    input logic [ 23:0] s_axi_awaddr,
    input logic [  7:0] s_axi_awlen,
    input logic [  2:0] s_axi_awsize,
    input logic [  1:0] s_axi_awburst,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic [255:0] s_axi_wdata,
    input logic [ 31:0] s_axi_wstrb,
    input logic         s_axi_wlast,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic [  3:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  3:0] s_axi_arid,
    input logic [ 23:0] s_axi_araddr,
    input logic [  7:0] s_axi_arlen,
    input logic [  2:0] s_axi_arsize,
    input logic [  1:0] s_axi_arburst,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  3:0] s_axi_rid,
    input logic [255:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic [255:0] s_axis_invsens_tdata,
    input logic         s_axis_invsens_tvalid,
    input logic         s_axis_invsens_tready,
    input logic         s_axis_invsens_tlast,
    input logic [255:0] m_axis_image_tdata,
    input logic         m_axis_image_tvalid,
    input logic         m_axis_image_tready,
    input logic         m_axis_image_tlast,
    input logic         irq
);

  // ---------------------------------------------------------------------------
  // Reset window
  // ---------------------------------------------------------------------------
  // The count reaches SETTLED on the fourth edge after aresetn rises: two
  // synchronizer edges, then one cycle in which every ready and valid output
  // is still low.
  localparam logic [1:0] SETTLED = 2'd3;

  // Read by the testbench for its summary
  int unsigned failures;
  int unsigned port_failures = 0;

  logic [1:0] since_reset;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) since_reset <= 2'd0;
    else if (since_reset != SETTLED) since_reset <= since_reset + 2'd1;
  end

  wire quiet = !aresetn || since_reset != SETTLED;

  wire [7:0] ready_outputs = {
    s_axis_event_tready,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axi_awready,
    s_axi_wready,
    s_axi_arready,
    s_axis_invsens_tready
  };

  wire [4:0] valid_outputs = {
    s_axil_bvalid, s_axil_rvalid, s_axi_bvalid, s_axi_rvalid, m_axis_image_tvalid
  };

  quiet_ready_a :
  assert property (@(posedge aclk) quiet |-> ready_outputs == '0)
  else begin
    port_failures++;
    $error("ready output %b high in reset or in the first cycle after it", ready_outputs);
  end

  quiet_valid_a :
  assert property (@(posedge aclk) quiet |-> valid_outputs == '0)
  else begin
    port_failures++;
    $error("valid output %b high in reset or in the first cycle after it", valid_outputs);
  end

  known_a :
  assert property (@(posedge aclk) !quiet |-> !$isunknown({ready_outputs, valid_outputs, irq}))
  else begin
    port_failures++;
    $error("handshake output or irq unknown");
  end

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  event_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_event_tvalid && !s_axis_event_tready |=>
      s_axis_event_tvalid && $stable(
      s_axis_event_tdata
  ))
  else begin
    port_failures++;
    $error("event word withdrawn or changed before tready");
  end

  invsens_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_invsens_tvalid && !s_axis_invsens_tready |=>
      s_axis_invsens_tvalid && $stable(
      {s_axis_invsens_tdata, s_axis_invsens_tlast}
  ))
  else begin
    port_failures++;
    $error("inverse sensitivity beat withdrawn or changed before tready");
  end

  image_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axis_image_tvalid && !m_axis_image_tready |=>
      m_axis_image_tvalid && $stable(
      {m_axis_image_tdata, m_axis_image_tlast}
  ))
  else begin
    port_failures++;
    $error("image beat withdrawn or changed before tready");
  end

  axi_aw_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_awvalid && !s_axi_awready |=>
      s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ))
  else begin
    port_failures++;
    $error("AXI4 AW withdrawn or changed before awready");
  end

  axi_w_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_wvalid && !s_axi_wready |=>
      s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else begin
    port_failures++;
    $error("AXI4 W withdrawn or changed before wready");
  end

  axi_b_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else begin
    port_failures++;
    $error("AXI4 B withdrawn or changed before bready");
  end

  axi_ar_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_arvalid && !s_axi_arready |=>
      s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ))
  else begin
    port_failures++;
    $error("AXI4 AR withdrawn or changed before arready");
  end

  axi_r_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else begin
    port_failures++;
    $error("AXI4 R withdrawn or changed before rready");
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite
  // ---------------------------------------------------------------------------
  int unsigned axil_failures;
  logic        unused_axil_write_open;

  ao_axil_port_checker #(
      .ADDR_W(16)
  ) u_axil (
      .*,
      .failures  (axil_failures),
      .write_open(unused_axil_write_open)
  );

  assign failures = port_failures + axil_failures;

  // ---------------------------------------------------------------------------
  // AXI4 bursts
  // ---------------------------------------------------------------------------
  wire        axi_aw_fire = s_axi_awvalid && s_axi_awready;
  wire        axi_w_fire = s_axi_wvalid && s_axi_wready;
  wire        axi_b_fire = s_axi_bvalid && s_axi_bready;
  wire        axi_ar_fire = s_axi_arvalid && s_axi_arready;
  wire        axi_r_fire = s_axi_rvalid && s_axi_rready;

  logic       write_open;
  logic [3:0] write_id;
  logic [7:0] write_len;
  logic [8:0] write_beat;
  logic       write_data_done;
  logic       read_open;
  logic [3:0] read_id;
  logic [7:0] read_len;
  logic [8:0] read_beat;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      write_open      <= 1'b0;
      write_id        <= 4'd0;
      write_len       <= 8'd0;
      write_beat      <= 9'd0;
      write_data_done <= 1'b0;
      read_open       <= 1'b0;
      read_id         <= 4'd0;
      read_len        <= 8'd0;
      read_beat       <= 9'd0;
    end else begin
      if (axi_b_fire) begin
        write_open      <= 1'b0;
        write_data_done <= 1'b0;
      end
      if (axi_aw_fire) begin
        write_open <= 1'b1;
        write_id   <= s_axi_awid;
        write_len  <= s_axi_awlen;
      end
      if (axi_w_fire) begin
        write_beat <= s_axi_wlast ? 9'd0 : write_beat + 9'd1;
        if (s_axi_wlast) write_data_done <= 1'b1;
      end

      if (axi_r_fire) begin
        read_beat <= read_beat + 9'd1;
        if (s_axi_rlast) read_open <= 1'b0;
      end
      if (axi_ar_fire) begin
        read_open <= 1'b1;
        read_id   <= s_axi_arid;
        read_len  <= s_axi_arlen;
        read_beat <= 9'd0;
      end
    end
  end

  wire write_closing = axi_b_fire;
  wire read_closing = axi_r_fire && s_axi_rlast;
  wire burst_busy = (write_open && !write_closing) || (read_open && !read_closing);

  axi_one_burst_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      axi_aw_fire || axi_ar_fire |-> !burst_busy && !(axi_aw_fire && axi_ar_fire))
  else begin
    port_failures++;
    $error("AXI4 burst address taken while another burst is open");
  end

  axi_wlast_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      axi_w_fire && write_open |-> s_axi_wlast == (write_beat == {1'b0, write_len}))
  else begin
    port_failures++;
    $error("AXI4 WLAST not on beat AWLEN + 1");
  end

  axi_b_after_data_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_bvalid |-> write_open && write_data_done)
  else begin
    port_failures++;
    $error("AXI4 B before the address and every W beat were taken");
  end

  axi_bid_a :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axi_bvalid |-> s_axi_bid == write_id)
  else begin
    port_failures++;
    $error("AXI4 BID %h differs from AWID %h", s_axi_bid, write_id);
  end

  axi_r_open_a :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axi_rvalid |-> read_open)
  else begin
    port_failures++;
    $error("AXI4 R beat without an open read burst");
  end

  axi_rlast_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_rvalid |-> s_axi_rlast == (read_beat == {1'b0, read_len}))
  else begin
    port_failures++;
    $error("AXI4 RLAST not on beat ARLEN + 1");
  end

  axi_rid_a :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axi_rvalid |-> s_axi_rid == read_id)
  else begin
    port_failures++;
    $error("AXI4 RID %h differs from ARID %h", s_axi_rid, read_id);
  end

  axi_r_error_zero_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axi_rvalid && s_axi_rresp != 2'b00 |-> s_axi_rdata == '0)
  else begin
    port_failures++;
    $error("AXI4 read data not zero on an error beat");
  end

endmodule

// ---------------------------------------------------------------------------
// Binds
// ---------------------------------------------------------------------------
// The sens top has no inverse sensitivity stream, so its inputs are tied off.
`ifdef AO_SENS
bind ao_sens ao_recon_port_checker u_port_checker (
    .*,
    .s_axis_invsens_tdata ('0),
    .s_axis_invsens_tvalid(1'b0),
    .s_axis_invsens_tready(1'b0),
    .s_axis_invsens_tlast (1'b0)
);
`else
bind ao_recon ao_recon_port_checker u_port_checker (.*);
`endif
