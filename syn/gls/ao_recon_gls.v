// =============================================================================
// ao_recon_gls.v : gate-level stand-in for the recon top
// =============================================================================
// The netlist has no parameters, so the testbench instantiates this shell,
// which takes the parameters and passes the ports to the netlist, renamed
// ao_recon_netlist when it is copied for simulation.
module ao_recon #(
    parameter integer NX          = 32,
    parameter integer NY          = 32,
    parameter integer NZ          = 16,
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 1,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer MATCH_ITER  = 2
) (
    aclk,
    aresetn,
    s_axis_event_tdata,
    s_axis_event_tvalid,
    s_axis_event_tready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    s_axis_invsens_tdata,
    s_axis_invsens_tvalid,
    s_axis_invsens_tready,
    s_axis_invsens_tlast,
    m_axis_image_tdata,
    m_axis_image_tvalid,
    m_axis_image_tready,
    m_axis_image_tlast,
    irq
);

  `include "ao_kernel_ports.vh"
  input  wire [255:0] s_axis_invsens_tdata;
  input  wire         s_axis_invsens_tvalid;
  output wire         s_axis_invsens_tready;
  input  wire         s_axis_invsens_tlast;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  ao_recon_netlist u_netlist (.*);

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
