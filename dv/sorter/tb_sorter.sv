// =============================================================================
// tb_sorter.sv : top-level testbench of the coincidence sorter
// =============================================================================
module tb_sorter;
  import ao_sorter_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
`ifdef AO_TB_INPUTS
  localparam integer INPUTS = `AO_TB_INPUTS;
`else
  localparam integer INPUTS = 4;
`endif
`ifdef AO_TB_MULT_MAX
  localparam integer MULT_MAX = `AO_TB_MULT_MAX;
`else
  localparam integer MULT_MAX = 4;
`endif
`ifdef AO_TB_OPENER_DEPTH
  localparam integer OPENER_DEPTH = `AO_TB_OPENER_DEPTH;
`else
  localparam integer OPENER_DEPTH = 32;
`endif

  localparam longint unsigned MAX_CYCLES_DEFAULT = 64'd5_000_000;
  localparam int unsigned GAP_PCT_DEFAULT = 20;
  localparam int unsigned STALL_PCT_DEFAULT = 20;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned STREAMS = 8;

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

  ao_sorter_single_if singles (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if prompt_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  ao_stream_if delayed_bus (
      .aclk   (aclk),
      .aresetn(sys.aresetn)
  );

  logic [INPUTS*64-1:0] single_tdata;
  logic [   INPUTS-1:0] single_tvalid;
  logic [   INPUTS-1:0] single_tready;

  for (genvar n = 0; n < INPUTS; n++) begin : g_single
    assign single_tdata[64*n+:64] = singles.tdata[n];
    assign single_tvalid[n]       = singles.tvalid[n];
    assign singles.tready[n]      = single_tready[n];
  end

  for (genvar n = INPUTS; n < STREAMS; n++) begin : g_unused
    assign singles.tready[n] = 1'b0;
  end

  assign prompt_bus.tdata[255:128]  = '0;
  assign delayed_bus.tdata[255:128] = '0;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  ao_sorter #(
      .INPUTS      (INPUTS),
      .MULT_MAX    (MULT_MAX),
      .OPENER_DEPTH(OPENER_DEPTH)
  ) u_dut (
      .aclk                 (aclk),
      .aresetn              (sys.aresetn),
      .s_axis_single_tdata  (single_tdata),
      .s_axis_single_tvalid (single_tvalid),
      .s_axis_single_tready (single_tready),
      .m_axis_prompt_tdata  (prompt_bus.tdata[127:0]),
      .m_axis_prompt_tvalid (prompt_bus.tvalid),
      .m_axis_prompt_tready (prompt_bus.tready),
      .m_axis_delayed_tdata (delayed_bus.tdata[127:0]),
      .m_axis_delayed_tvalid(delayed_bus.tvalid),
      .m_axis_delayed_tready(delayed_bus.tready),
      .s_axil_awaddr        (axil_bus.awaddr[11:0]),
      .s_axil_awvalid       (axil_bus.awvalid),
      .s_axil_awready       (axil_bus.awready),
      .s_axil_wdata         (axil_bus.wdata),
      .s_axil_wstrb         (axil_bus.wstrb),
      .s_axil_wvalid        (axil_bus.wvalid),
      .s_axil_wready        (axil_bus.wready),
      .s_axil_bresp         (axil_bus.bresp),
      .s_axil_bvalid        (axil_bus.bvalid),
      .s_axil_bready        (axil_bus.bready),
      .s_axil_araddr        (axil_bus.araddr[11:0]),
      .s_axil_arvalid       (axil_bus.arvalid),
      .s_axil_arready       (axil_bus.arready),
      .s_axil_rdata         (axil_bus.rdata),
      .s_axil_rresp         (axil_bus.rresp),
      .s_axil_rvalid        (axil_bus.rvalid),
      .s_axil_rready        (axil_bus.rready),
      .irq                  (sys.irq)
  );

  // ---------------------------------------------------------------------------
  // Test components
  // ---------------------------------------------------------------------------
  ao_scoreboard    sb;
  ao_axil_master   axil;
  ao_sorter_driver drivers                         [$];
  ao_sorter_sink   prompt;
  ao_sorter_sink   delayed;
  ao_sorter_script script;

  string           case_name = "";
  longint unsigned max_cycles = MAX_CYCLES_DEFAULT;

  task automatic finish_run();
    sb.finish(case_name, u_dut.u_port_checker.failures, $sformatf(
              "%0d cycles, %0d prompt and %0d delayed words received",
              sys.cycle,
              prompt == null ? 0 : prompt.received,
              delayed == null ? 0 : delayed.received
              ));
  endtask

  // ---------------------------------------------------------------------------
  // Counter deposits
  // ---------------------------------------------------------------------------
  // A deposit stands in for billions of events, so that a test can count
  // over the top of a counter. It writes the counter's flops between two
  // edges, and the design counts on from the new value. An unmapped counter
  // has no flops, so its deposit stays pending and the script fails it.
  localparam int COUNTERS = 146;
  localparam int INPUT_STRIDE = 16;
  localparam int INPUT_CLASSES = 10;
  localparam int GLOBAL_BASE = 128;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_deposit
    if ((k < INPUT_STRIDE * INPUTS && k % INPUT_STRIDE < INPUT_CLASSES) || k >= GLOBAL_BASE)
    begin : g_mapped
      always @(negedge aclk) begin
        if (script != null && script.deposit_pending && script.deposit_index == k) begin
          u_dut.u_regs.g_counter[k].g_flop.count_q = script.deposit_value;
          script.deposit_pending = 1'b0;
          script.deposit_done    = 1'b1;
        end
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
    for (int n = 0; n < INPUTS; n++) begin
      ao_sorter_driver driver;
      driver         = new(singles, n);
      driver.gap_pct = gap_pct;
      drivers.push_back(driver);
    end
    for (int n = INPUTS; n < STREAMS; n++) begin
      singles.tvalid[n] = 1'b0;
      singles.tdata[n]  = '0;
    end
    prompt            = new("prompt", prompt_bus, sb);
    delayed           = new("delayed", delayed_bus, sb);
    prompt.stall_pct  = stall_pct;
    delayed.stall_pct = stall_pct;
    script            = new(sb, axil, drivers, prompt, delayed, sys);

    if (!$value$plusargs("case=%s", case_path)) begin
      case_name = "(none)";
      sb.fail("no +case=DIR/script.txt given");
      finish_run();
    end
    case_name = case_of(case_path);
    $display("case %s, %0d inputs, MULT_MAX %0d, OPENER_DEPTH %0d, gaps %0d%%, stalls %0d%%",
             case_path, INPUTS, MULT_MAX, OPENER_DEPTH, gap_pct, stall_pct);
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    foreach (drivers[n]) begin
      automatic int k = n;
      fork
        drivers[k].run();
      join_none
    end
    fork
      prompt.run();
      delayed.run();
    join_none

    repeat (RESET_CYCLES) @(posedge aclk);
    sys.aresetn <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge aclk);
    script.run(case_path);
    sb.where = "end";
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
