// =============================================================================
// ao_kernel_ports.vh : port declarations shared by the kernel tops
// =============================================================================
  input  wire         aclk;
  input  wire         aresetn;
  // event stream
  input  wire [127:0] s_axis_event_tdata;
  input  wire         s_axis_event_tvalid;
  output wire         s_axis_event_tready;
  // register port
  input  wire [ 15:0] s_axil_awaddr;
  input  wire         s_axil_awvalid;
  output wire         s_axil_awready;
  input  wire [ 31:0] s_axil_wdata;
  input  wire [  3:0] s_axil_wstrb;
  input  wire         s_axil_wvalid;
  output wire         s_axil_wready;
  output wire [  1:0] s_axil_bresp;
  output wire         s_axil_bvalid;
  input  wire         s_axil_bready;
  input  wire [ 15:0] s_axil_araddr;
  input  wire         s_axil_arvalid;
  output wire         s_axil_arready;
  output wire [ 31:0] s_axil_rdata;
  output wire [  1:0] s_axil_rresp;
  output wire         s_axil_rvalid;
  input  wire         s_axil_rready;
  // image and accumulator port
  input  wire [  3:0] s_axi_awid;
  input  wire [ 23:0] s_axi_awaddr;
  input  wire [  7:0] s_axi_awlen;
  input  wire [  2:0] s_axi_awsize;
  input  wire [  1:0] s_axi_awburst;
  input  wire         s_axi_awvalid;
  output wire         s_axi_awready;
  input  wire [255:0] s_axi_wdata;
  input  wire [ 31:0] s_axi_wstrb;
  input  wire         s_axi_wlast;
  input  wire         s_axi_wvalid;
  output wire         s_axi_wready;
  output wire [  3:0] s_axi_bid;
  output wire [  1:0] s_axi_bresp;
  output wire         s_axi_bvalid;
  input  wire         s_axi_bready;
  input  wire [  3:0] s_axi_arid;
  input  wire [ 23:0] s_axi_araddr;
  input  wire [  7:0] s_axi_arlen;
  input  wire [  2:0] s_axi_arsize;
  input  wire [  1:0] s_axi_arburst;
  input  wire         s_axi_arvalid;
  output wire         s_axi_arready;
  output wire [  3:0] s_axi_rid;
  output wire [255:0] s_axi_rdata;
  output wire [  1:0] s_axi_rresp;
  output wire         s_axi_rlast;
  output wire         s_axi_rvalid;
  input  wire         s_axi_rready;
  // new image out
  output wire [255:0] m_axis_image_tdata;
  output wire         m_axis_image_tvalid;
  input  wire         m_axis_image_tready;
  output wire         m_axis_image_tlast;
  output wire         irq;
