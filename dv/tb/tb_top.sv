// =============================================================================
// tb_top.sv : top-level testbench of the recon and sens builds
// =============================================================================
module tb_top;
  import ao_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Size configuration
  // ---------------------------------------------------------------------------
  // Take the guard back so that the sizes are seen here even when a design
  // file included the same file before.
  `undef AO_SIZE_VH
`ifdef AO_CFG_FULL
  `include "ao_size_full.vh"
`elsif AO_CFG_FORMAL
  `include "ao_size_formal.vh"
`else
  `include "ao_size_pnr.vh"
`endif

`ifdef AO_TB_LANES
  localparam integer LANES = `AO_TB_LANES;
`else
  localparam integer LANES = CFG_LANES;
`endif

`ifdef AO_TB_RAM_LATENCY
  localparam integer RAM_LATENCY = `AO_TB_RAM_LATENCY;
`else
  localparam integer RAM_LATENCY = CFG_RAM_LATENCY;
`endif

  localparam longint unsigned MAX_CYCLES_DEFAULT = 64'd20_000_000;
  localparam int unsigned GAP_PCT_DEFAULT = 25;
  localparam int unsigned STALL_PCT_DEFAULT = 25;
  localparam int unsigned DRAIN_CYCLES = 100;
`ifdef AO_SENS
  localparam string BUILD = "sens";
`else
  localparam string BUILD = "recon";
`endif

  // ---------------------------------------------------------------------------
  // Clock, reset and port bundles
  // ---------------------------------------------------------------------------
  logic aclk = 1'b0;
  always #1 aclk = ~aclk;

  ao_sys_if sys (.aclk(aclk));

  ao_axil_if axil_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_axi_if axi_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if event_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if invsens_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if image_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // Both builds share one instance; the sens build has no inverse
  // sensitivity port group.
`ifdef AO_SENS
  `define AO_DUT_MODULE ao_sens
`else
  `define AO_DUT_MODULE ao_recon
`endif
  `AO_DUT_MODULE #(
      .NX         (CFG_NX),
      .NY         (CFG_NY),
      .NZ         (CFG_NZ),
      .LANES      (LANES),
      .BANKS      (CFG_BANKS),
      .RAM_LATENCY(RAM_LATENCY),
      .QUEUE_DEPTH(CFG_QUEUE_DEPTH),
      .MATCH_ITER (CFG_MATCH_ITER)
  ) u_dut (
      .aclk                 (aclk),
      .aresetn              (sys.aresetn),
      .s_axis_event_tdata   (event_bus.tdata[127:0]),
      .s_axis_event_tvalid  (event_bus.tvalid),
      .s_axis_event_tready  (event_bus.tready),
      .s_axil_awaddr        (axil_bus.awaddr),
      .s_axil_awvalid       (axil_bus.awvalid),
      .s_axil_awready       (axil_bus.awready),
      .s_axil_wdata         (axil_bus.wdata),
      .s_axil_wstrb         (axil_bus.wstrb),
      .s_axil_wvalid        (axil_bus.wvalid),
      .s_axil_wready        (axil_bus.wready),
      .s_axil_bresp         (axil_bus.bresp),
      .s_axil_bvalid        (axil_bus.bvalid),
      .s_axil_bready        (axil_bus.bready),
      .s_axil_araddr        (axil_bus.araddr),
      .s_axil_arvalid       (axil_bus.arvalid),
      .s_axil_arready       (axil_bus.arready),
      .s_axil_rdata         (axil_bus.rdata),
      .s_axil_rresp         (axil_bus.rresp),
      .s_axil_rvalid        (axil_bus.rvalid),
      .s_axil_rready        (axil_bus.rready),
      .s_axi_awid           (axi_bus.awid),
      .s_axi_awaddr         (axi_bus.awaddr),
      .s_axi_awlen          (axi_bus.awlen),
      .s_axi_awsize         (axi_bus.awsize),
      .s_axi_awburst        (axi_bus.awburst),
      .s_axi_awvalid        (axi_bus.awvalid),
      .s_axi_awready        (axi_bus.awready),
      .s_axi_wdata          (axi_bus.wdata),
      .s_axi_wstrb          (axi_bus.wstrb),
      .s_axi_wlast          (axi_bus.wlast),
      .s_axi_wvalid         (axi_bus.wvalid),
      .s_axi_wready         (axi_bus.wready),
      .s_axi_bid            (axi_bus.bid),
      .s_axi_bresp          (axi_bus.bresp),
      .s_axi_bvalid         (axi_bus.bvalid),
      .s_axi_bready         (axi_bus.bready),
      .s_axi_arid           (axi_bus.arid),
      .s_axi_araddr         (axi_bus.araddr),
      .s_axi_arlen          (axi_bus.arlen),
      .s_axi_arsize         (axi_bus.arsize),
      .s_axi_arburst        (axi_bus.arburst),
      .s_axi_arvalid        (axi_bus.arvalid),
      .s_axi_arready        (axi_bus.arready),
      .s_axi_rid            (axi_bus.rid),
      .s_axi_rdata          (axi_bus.rdata),
      .s_axi_rresp          (axi_bus.rresp),
      .s_axi_rlast          (axi_bus.rlast),
      .s_axi_rvalid         (axi_bus.rvalid),
      .s_axi_rready         (axi_bus.rready),
`ifndef AO_SENS
      .s_axis_invsens_tdata (invsens_bus.tdata),
      .s_axis_invsens_tvalid(invsens_bus.tvalid),
      .s_axis_invsens_tready(invsens_bus.tready),
      .s_axis_invsens_tlast (invsens_bus.tlast),
`endif
      .m_axis_image_tdata   (image_bus.tdata),
      .m_axis_image_tvalid  (image_bus.tvalid),
      .m_axis_image_tready  (image_bus.tready),
      .m_axis_image_tlast   (image_bus.tlast),
      .irq                  (sys.irq)
  );


  // ---------------------------------------------------------------------------
  // Test components
  // ---------------------------------------------------------------------------
  ao_scoreboard    sb;
  ao_axil_master   axil;
  ao_axi_master    axi;
  ao_stream_driver events;
  ao_stream_driver invsens;
  ao_stream_sink   sink;
  ao_script        script;

  string           case_name = "";
  longint unsigned max_cycles = MAX_CYCLES_DEFAULT;

  task automatic finish_run();
    sb.finish(case_name, u_dut.u_port_checker.failures, $sformatf("%0d cycles", sys.cycle));
  endtask

  // ---------------------------------------------------------------------------
  // Counter deposits
  // ---------------------------------------------------------------------------
  // A deposit stands in for billions of events, so that a test can count
  // over the top of a counter. It writes the flops between two edges and the
  // design counts on from the new value.
  localparam int COUNTERS = 21;

  for (genvar n = 0; n < COUNTERS; n++) begin : g_deposit
    always @(negedge aclk) begin
      if (script != null && script.deposit_pending && script.deposit_index == n) begin
        u_dut.u_regs.g_counter[n].value = script.deposit_value;
        script.deposit_pending = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string           case_path;
    int unsigned     seed;
    int unsigned     gap_pct;
    int unsigned     stall_pct;
    longint unsigned value;

    // Assert reset at time zero as an event, so that every flop sees it
    sys.aresetn <= 1'b0;
    sb = new();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = GAP_PCT_DEFAULT;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = STALL_PCT_DEFAULT;

    axil   = new(axil_bus);
    axi    = new(axi_bus);
    events = new("event", event_bus);
`ifndef AO_SENS
    invsens = new("invsens", invsens_bus);
`endif
    sink           = new(image_bus, sb, CFG_NX, CFG_NY);
    axil.gap_pct   = gap_pct;
    axil.stall_pct = stall_pct;
    axi.gap_pct    = gap_pct;
    axi.stall_pct  = stall_pct;
    axi.sb         = sb;
    events.gap_pct = gap_pct;
    if (invsens != null) invsens.gap_pct = gap_pct;
    sink.stall_pct = stall_pct;
    axil.idle();
    axi.idle();
    script = new(sb, axil, axi, events, invsens, sink, sys);

    if (!$value$plusargs("case=%s", case_path)) begin
      case_name = "(none)";
      sb.fail("no +case=DIR/script.txt given");
      finish_run();
    end
    case_name = case_of(case_path);
    $display("case %s, %s build, size %0dx%0dx%0d, %0d lanes, gaps %0d%%, stalls %0d%%", case_path,
             BUILD, CFG_NX, CFG_NY, CFG_NZ, LANES, gap_pct, stall_pct);
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    fork
      events.run();
      sink.run();
      axi.monitor();
    join_none
    if (invsens != null)
      fork
        invsens.run();
      join_none

    script.run(case_path);

    sb.where = "end";
    repeat (DRAIN_CYCLES) @(posedge aclk);
    if (sink.pending())
      sb.fail($sformatf("%0d expected image beats never arrived", sink.expected.size()));
    if (events.busy()) sb.note($sformatf("%0d event words were not taken", events.queue.size()));
    if (invsens != null && invsens.busy())
      sb.note($sformatf("%0d inverse sensitivity beats were not taken", invsens.queue.size()));
    finish_run();
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge aclk) begin
    if (sys.cycle >= max_cycles) begin
      sb.fail($sformatf("watchdog: %0d cycles without end", max_cycles));
      finish_run();
    end
  end

endmodule
