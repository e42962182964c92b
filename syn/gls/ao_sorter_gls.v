// =============================================================================
// ao_sorter_gls.v : gate-level stand-in for the sorter top
// =============================================================================
// The netlist has no parameters, so the testbench instantiates this shell,
// which passes the ports to the netlist, renamed ao_sorter_netlist when it is
// copied for simulation. The netlist is built at the default parameters only.
module ao_sorter #(
    parameter integer INPUTS       = 4,
    parameter integer MULT_MAX     = 4,
    parameter integer OPENER_DEPTH = 32
) (
    aclk,
    aresetn,
    s_axis_single_tdata,
    s_axis_single_tvalid,
    s_axis_single_tready,
    m_axis_prompt_tdata,
    m_axis_prompt_tvalid,
    m_axis_prompt_tready,
    m_axis_delayed_tdata,
    m_axis_delayed_tvalid,
    m_axis_delayed_tready,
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
    irq
);

  `include "ao_sorter_ports.vh"

  // ===========================================================================
  // Parameter check
  // ===========================================================================
  generate
    if ((INPUTS != 4) || (MULT_MAX != 4) || (OPENER_DEPTH != 32)) begin : g_bad_parameters
      ao_sorter_gls_takes_the_default_parameters u_stop ();
    end
  endgenerate

  // ===========================================================================
  // Netlist
  // ===========================================================================
  ao_sorter_netlist u_netlist (.*);

  // ===========================================================================
  // Counter deposit targets
  // ===========================================================================
  // The testbench deposits counter values by hierarchical name. These
  // registers take the deposit and drive nothing, so a case that deposits a
  // counter can't pass at gate level.
  localparam integer COUNTERS  = 146;
  localparam integer COUNTER_W = 48;

  genvar k;

  if (1) begin : u_regs
    for (k = 0; k < COUNTERS; k = k + 1) begin : g_counter
      if (1) begin : g_flop
        reg [COUNTER_W-1:0] count_q;
      end
    end
  end

endmodule
