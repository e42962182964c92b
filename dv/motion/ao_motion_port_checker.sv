// =============================================================================
// ao_motion_port_checker.sv : protocol rules at the motion corrector ports
// =============================================================================
module ao_motion_port_checker (
    input logic         aclk,
    input logic         aresetn,
    input logic [127:0] s_axis_event_tdata,
    input logic         s_axis_event_tvalid,
    input logic         s_axis_event_tready,
    input logic [255:0] s_axis_pose_tdata,
    input logic         s_axis_pose_tvalid,
    input logic         s_axis_pose_tready,
    input logic [127:0] m_axis_event_tdata,
    input logic         m_axis_event_tvalid,
    input logic         m_axis_event_tready,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [ 11:0] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int POSE_INTERVAL = 4;

  // Read by the testbench for its summary
  int unsigned port_failures = 0;
  int unsigned axil_failures;
  int unsigned failures;
  logic        write_open;

  assign failures = port_failures + axil_failures;

  // ---------------------------------------------------------------------------
  // Reset window
  // ---------------------------------------------------------------------------
  // The count reaches SETTLED on the fourth edge after aresetn rises: two
  // synchronizer edges, then the release cycle, in which no port may take a
  // transfer yet.
  localparam logic [1:0] SETTLED = 2'd3;

  logic [1:0] since_reset;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) since_reset <= 2'd0;
    else if (since_reset != SETTLED) since_reset <= since_reset + 2'd1;
  end

  wire quiet = !aresetn || since_reset != SETTLED;

  wire [4:0] ready_outputs = {
    s_axis_event_tready, s_axis_pose_tready, s_axil_awready, s_axil_wready, s_axil_arready
  };
  wire [2:0] valid_outputs = {m_axis_event_tvalid, s_axil_bvalid, s_axil_rvalid};

  quiet_ready_a :
  assert property (@(posedge aclk) quiet |-> ready_outputs == '0)
  else begin
    port_failures++;
    $error("ready output %b high in reset or in the release cycle", ready_outputs);
  end

  quiet_valid_a :
  assert property (@(posedge aclk) quiet |-> valid_outputs == '0)
  else begin
    port_failures++;
    $error("valid output %b high in reset or in the release cycle", valid_outputs);
  end

  known_a :
  assert property (@(posedge aclk) !quiet |-> !$isunknown({ready_outputs, valid_outputs, irq}))
  else begin
    port_failures++;
    $error("handshake output or irq unknown");
  end

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  event_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_event_tvalid && !s_axis_event_tready |=>
      s_axis_event_tvalid && $stable(
      s_axis_event_tdata
  ))
  else begin
    port_failures++;
    $error("input event word withdrawn or changed before tready");
  end

  pose_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_pose_tvalid && !s_axis_pose_tready |=>
      s_axis_pose_tvalid && $stable(
      s_axis_pose_tdata
  ))
  else begin
    port_failures++;
    $error("pose word withdrawn or changed before tready");
  end

  output_hold_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axis_event_tvalid && !m_axis_event_tready |=>
      m_axis_event_tvalid && $stable(
      m_axis_event_tdata
  ))
  else begin
    port_failures++;
    $error("output word withdrawn or changed before tready");
  end

  output_known_a :
  assert property (@(posedge aclk) !quiet && m_axis_event_tvalid |-> !$isunknown(
      m_axis_event_tdata
  ))
  else begin
    port_failures++;
    $error("output word unknown");
  end

  // The pose input takes at most one word in four cycles
  pose_interval_a :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_pose_tvalid && s_axis_pose_tready |=>
      !(s_axis_pose_tvalid && s_axis_pose_tready) [* (POSE_INTERVAL - 1)])
  else begin
    port_failures++;
    $error("pose words taken less than %0d cycles apart", POSE_INTERVAL);
  end

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  ao_axil_port_checker #(
      .ADDR_W(12)
  ) u_axil (
      .*,
      .failures  (axil_failures),
      .write_open(write_open)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  // IRQ_ENABLE is followed through the writes answered OKAY with every strobe
  // set; a write with other strobes leaves it unknown here. A STICKY read
  // answered while no write is open shows bits that stay set until a write
  // clears them, so irq must be high if any of them is enabled.
  localparam logic [11:0] ADDR_STICKY = 12'h014;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h018;

  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  logic [11:0] read_addr;
  logic [ 4:0] irq_enable;
  logic        irq_enable_known;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      irq_enable       <= '0;
      irq_enable_known <= 1'b1;
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_addr <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        write_data <= s_axil_wdata;
        write_strb <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) read_addr <= s_axil_araddr;
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_OKAY &&
          {write_addr[11:2], 2'b00} == ADDR_IRQ_ENABLE) begin
        irq_enable       <= write_data[4:0];
        irq_enable_known <= write_strb == 4'hf;
      end
    end
  end

  irq_enabled_a :
  assert property (@(posedge aclk) disable iff (quiet)
      irq_enable_known && irq_enable == '0 && !write_open && $past(
      !write_open
  ) |-> !irq)
  else begin
    port_failures++;
    $error("irq high while IRQ_ENABLE is zero");
  end

  irq_sticky_a :
  assert property (@(posedge aclk) disable iff (quiet)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == RESP_OKAY && !write_open &&
      {read_addr[11:2], 2'b00} == ADDR_STICKY && irq_enable_known &&
      (s_axil_rdata[4:0] & irq_enable) != '0 |-> irq)
  else begin
    port_failures++;
    $error("irq low while STICKY %02h holds a bit of IRQ_ENABLE %02h", s_axil_rdata[4:0],
           irq_enable);
  end

endmodule

// =============================================================================
// Bind
// =============================================================================
bind ao_motion ao_motion_port_checker u_port_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_event_tdata (s_axis_event_tdata),
    .s_axis_event_tvalid(s_axis_event_tvalid),
    .s_axis_event_tready(s_axis_event_tready),
    .s_axis_pose_tdata  (s_axis_pose_tdata),
    .s_axis_pose_tvalid (s_axis_pose_tvalid),
    .s_axis_pose_tready (s_axis_pose_tready),
    .m_axis_event_tdata (m_axis_event_tdata),
    .m_axis_event_tvalid(m_axis_event_tvalid),
    .m_axis_event_tready(m_axis_event_tready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .irq                (irq)
);
