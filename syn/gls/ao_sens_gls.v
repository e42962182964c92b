// =============================================================================
// ao_sens_gls.v : gate-level stand-in for the sens top
// =============================================================================
// The netlist has no parameters, so the testbench instantiates this shell,
// which takes the parameters and passes the ports to the netlist, renamed
// ao_sens_netlist when it is copied for simulation.
module ao_sens #(
    parameter integer NX          = 32,
    parameter integer NY          = 32,
    parameter integer NZ          = 16,
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 1,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer MATCH_ITER  = 2
) (
    input  wire         aclk,
    input  wire         aresetn,
    // event stream
    input  wire [127:0] s_axis_event_tdata,
    input  wire         s_axis_event_tvalid,
    output wire         s_axis_event_tready,
    // register port
    input  wire [ 15:0] s_axil_awaddr,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    output wire [  1:0] s_axil_bresp,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    input  wire [ 15:0] s_axil_araddr,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    // image and accumulator port
    input  wire [  3:0] s_axi_awid,
    input  wire [ 23:0] s_axi_awaddr,
    input  wire [  7:0] s_axi_awlen,
    input  wire [  2:0] s_axi_awsize,
    input  wire [  1:0] s_axi_awburst,
    input  wire         s_axi_awvalid,
    output wire         s_axi_awready,
    input  wire [255:0] s_axi_wdata,
    input  wire [ 31:0] s_axi_wstrb,
    input  wire         s_axi_wlast,
    input  wire         s_axi_wvalid,
    output wire         s_axi_wready,
    output wire [  3:0] s_axi_bid,
    output wire [  1:0] s_axi_bresp,
    output wire         s_axi_bvalid,
    input  wire         s_axi_bready,
    input  wire [  3:0] s_axi_arid,
    input  wire [ 23:0] s_axi_araddr,
    input  wire [  7:0] s_axi_arlen,
    input  wire [  2:0] s_axi_arsize,
    input  wire [  1:0] s_axi_arburst,
    input  wire         s_axi_arvalid,
    output wire         s_axi_arready,
    output wire [  3:0] s_axi_rid,
    output wire [255:0] s_axi_rdata,
    output wire [  1:0] s_axi_rresp,
    output wire         s_axi_rlast,
    output wire         s_axi_rvalid,
    input  wire         s_axi_rready,
    // inverse sensitivity in
    // new image out
    output wire [255:0] m_axis_image_tdata,
    output wire         m_axis_image_tvalid,
    input  wire         m_axis_image_tready,
    output wire         m_axis_image_tlast,
    output wire         irq
    // Shared include, of which this module uses a part
    // ===========================================================================
    // Derived sizes
    // ===========================================================================
);

  // ===========================================================================
  // Netlist
  // ===========================================================================
  ao_sens_netlist u_netlist (
      .aclk                 (aclk),
      .aresetn              (aresetn),
      .s_axis_event_tdata   (s_axis_event_tdata),
      .s_axis_event_tvalid  (s_axis_event_tvalid),
      .s_axis_event_tready  (s_axis_event_tready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axi_awid           (s_axi_awid),
      .s_axi_awaddr         (s_axi_awaddr),
      .s_axi_awlen          (s_axi_awlen),
      .s_axi_awsize         (s_axi_awsize),
      .s_axi_awburst        (s_axi_awburst),
      .s_axi_awvalid        (s_axi_awvalid),
      .s_axi_awready        (s_axi_awready),
      .s_axi_wdata          (s_axi_wdata),
      .s_axi_wstrb          (s_axi_wstrb),
      .s_axi_wlast          (s_axi_wlast),
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .s_axi_rid            (s_axi_rid),
      .s_axi_rdata          (s_axi_rdata),
      .s_axi_rresp          (s_axi_rresp),
      .s_axi_rlast          (s_axi_rlast),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .m_axis_image_tdata   (m_axis_image_tdata),
      .m_axis_image_tvalid  (m_axis_image_tvalid),
      .m_axis_image_tready  (m_axis_image_tready),
      .m_axis_image_tlast   (m_axis_image_tlast),
      .irq                  (irq)
  );

  // ===========================================================================
  // Counter deposit targets
  // ===========================================================================
  // The testbench deposits counter values by hierarchical name. These
  // registers take the deposit and drive nothing, so a case that deposits a
  // counter can't pass at gate level.
  localparam integer COUNTERS = 21;

  genvar n;

  if (1) begin : u_regs
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      reg [63:0] value;
    end
  end

endmodule
