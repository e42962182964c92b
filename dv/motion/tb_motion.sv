// =============================================================================
// tb_motion.sv : top-level testbench of the motion corrector
// =============================================================================
module tb_motion;
  import ao_motion_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam longint unsigned MAX_CYCLES_DEFAULT = 64'd5_000_000;
  localparam int unsigned GAP_PCT_DEFAULT = 20;
  localparam int unsigned STALL_PCT_DEFAULT = 20;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RELEASE_CYCLES = 2;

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

  ao_stream_if event_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if pose_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if out_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  assign out_bus.tdata[255:128] = '0;
  assign out_bus.tlast          = 1'b0;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  ao_motion u_dut (
      .aclk               (aclk),
      .aresetn            (sys.aresetn),
      .s_axis_event_tdata (event_bus.tdata[127:0]),
      .s_axis_event_tvalid(event_bus.tvalid),
      .s_axis_event_tready(event_bus.tready),
      .s_axis_pose_tdata  (pose_bus.tdata),
      .s_axis_pose_tvalid (pose_bus.tvalid),
      .s_axis_pose_tready (pose_bus.tready),
      .m_axis_event_tdata (out_bus.tdata[127:0]),
      .m_axis_event_tvalid(out_bus.tvalid),
      .m_axis_event_tready(out_bus.tready),
      .s_axil_awaddr      (axil_bus.awaddr[11:0]),
      .s_axil_awvalid     (axil_bus.awvalid),
      .s_axil_awready     (axil_bus.awready),
      .s_axil_wdata       (axil_bus.wdata),
      .s_axil_wstrb       (axil_bus.wstrb),
      .s_axil_wvalid      (axil_bus.wvalid),
      .s_axil_wready      (axil_bus.wready),
      .s_axil_bresp       (axil_bus.bresp),
      .s_axil_bvalid      (axil_bus.bvalid),
      .s_axil_bready      (axil_bus.bready),
      .s_axil_araddr      (axil_bus.araddr[11:0]),
      .s_axil_arvalid     (axil_bus.arvalid),
      .s_axil_arready     (axil_bus.arready),
      .s_axil_rdata       (axil_bus.rdata),
      .s_axil_rresp       (axil_bus.rresp),
      .s_axil_rvalid      (axil_bus.rvalid),
      .s_axil_rready      (axil_bus.rready),
      .irq                (sys.irq)
  );

  // ---------------------------------------------------------------------------
  // Test components
  // ---------------------------------------------------------------------------
  ao_scoreboard    sb;
  ao_axil_master   axil;
  ao_motion_driver events;
  ao_motion_driver poses;
  ao_motion_sink   sink;
  ao_motion_script script;

  string           case_name = "";
  longint unsigned max_cycles = MAX_CYCLES_DEFAULT;

  function automatic string case_of(string path);
    int slashes[$];
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == 8'h2f) slashes.push_back(i);
    if (slashes.size() == 0) return path;
    if (slashes.size() == 1) return path.substr(0, slashes[0] - 1);
    return path.substr(slashes[slashes.size()-2] + 1, slashes[slashes.size()-1] - 1);
  endfunction

  // A run without a single check has verified nothing, so it fails
  task automatic finish_run();
    if (u_dut.u_port_checker.failures != 0)
      sb.fail($sformatf("%0d port protocol assertions failed", u_dut.u_port_checker.failures));
    if (sb.passed == 0 && sb.failed == 0) sb.fail("no check ran");
    $display("%0d cycles, %0d event words and %0d poses taken, %0d words received", sys.cycle,
             events == null ? 0 : events.taken, poses == null ? 0 : poses.taken,
             sink == null ? 0 : sink.received);
    $display("%0d passed, %0d failed", sb.passed, sb.failed);
    if (sb.failed == 0) begin
      $display("TEST PASSED: %s (%0d checks)", case_name, sb.passed);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", case_name, sb.failed);
      $fatal(1, "test failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counter deposits
  // ---------------------------------------------------------------------------
  // A deposit stands in for 2^48 events, so that a test can count over the
  // top of a counter. It writes the counter's flops between two edges, under
  // the name that the motion microarchitecture gives them, and the design
  // counts on from the new value.
  localparam int COUNTERS = 22;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_deposit
    always @(negedge aclk) begin
      if (script != null && script.deposit_pending && script.deposit_index == k) begin
        u_dut.u_regs.g_counter[k].count_q = script.deposit_value;
        script.deposit_pending = 1'b0;
        script.deposit_done    = 1'b1;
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

    axil           = new(axil_bus);
    axil.gap_pct   = gap_pct;
    axil.stall_pct = stall_pct;
    axil.idle();
    events         = new("event", event_bus, sys);
    poses          = new("pose", pose_bus, sys);
    events.gap_pct = gap_pct;
    poses.gap_pct  = gap_pct;
    sink           = new(out_bus, sys, sb);
    sink.stall_pct = stall_pct;
    script         = new(sb, axil, events, poses, sink, sys);

    if (!$value$plusargs("case=%s", case_path)) begin
      case_name = "(none)";
      sb.fail("no +case=DIR/script.txt given");
      finish_run();
    end
    case_name = case_of(case_path);
    $display("case %s, gaps %0d%%, stalls %0d%%", case_path, gap_pct, stall_pct);
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    fork
      events.run();
      poses.run();
      sink.run();
    join_none

    repeat (RESET_CYCLES) @(posedge aclk);
    sys.aresetn <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge aclk);
    script.after_reset = 1'b1;
    script.run(case_path);
    sb.where = "end";
    finish_run();
  end

  // ---------------------------------------------------------------------------
  // Assertions from the first falling edge
  // ---------------------------------------------------------------------------
  // From a random start state the synchronized reset can already be low, so
  // the flops see no reset edge and only clear at the first rising edge. Every
  // assertion skips that edge to avoid reporting the start state.
  initial begin
    $assertoff;
    @(negedge aclk);
    $asserton;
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
