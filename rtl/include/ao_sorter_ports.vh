// =============================================================================
// ao_sorter_ports.vh : port declarations of the sorter top
// =============================================================================
  input  wire                 aclk;
  input  wire                 aresetn;
  // singles, one 64-bit stream per input
  input  wire [INPUTS*64-1:0] s_axis_single_tdata;
  input  wire    [INPUTS-1:0] s_axis_single_tvalid;
  output wire    [INPUTS-1:0] s_axis_single_tready;
  // prompt coincidences and time marks
  output wire         [127:0] m_axis_prompt_tdata;
  output wire                 m_axis_prompt_tvalid;
  input  wire                 m_axis_prompt_tready;
  // delayed coincidences
  output wire         [127:0] m_axis_delayed_tdata;
  output wire                 m_axis_delayed_tvalid;
  input  wire                 m_axis_delayed_tready;
  // register port
  input  wire          [11:0] s_axil_awaddr;
  input  wire                 s_axil_awvalid;
  output wire                 s_axil_awready;
  input  wire          [31:0] s_axil_wdata;
  input  wire           [3:0] s_axil_wstrb;
  input  wire                 s_axil_wvalid;
  output wire                 s_axil_wready;
  output wire           [1:0] s_axil_bresp;
  output wire                 s_axil_bvalid;
  input  wire                 s_axil_bready;
  input  wire          [11:0] s_axil_araddr;
  input  wire                 s_axil_arvalid;
  output wire                 s_axil_arready;
  output wire          [31:0] s_axil_rdata;
  output wire           [1:0] s_axil_rresp;
  output wire                 s_axil_rvalid;
  input  wire                 s_axil_rready;
  output wire                 irq;
