// =============================================================================
// tb_regs_control.sv : registers and control unit testbench
// =============================================================================
`timescale 1ns / 1ps

`ifndef TB_SEED
`define TB_SEED 1
`endif
`ifndef TB_RANDOM_CYCLES
`define TB_RANDOM_CYCLES 20000
`endif

module tb_regs_control #(
    parameter int SEED          = `TB_SEED,
    parameter int RANDOM_CYCLES = `TB_RANDOM_CYCLES
);

  `include "ao_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int NX = 32;
  localparam int NY = 32;
  localparam int NZ = 16;
  localparam int LANES = 4;
  localparam int BANKS = 16;
  localparam int RAM_LATENCY = 1;
  localparam int COUNTERS = AO_CNT_COUNT;
  localparam int ADD_W = AO_CNT_ADD_W;
  localparam int STICKY_W = AO_STICKY_W;
  localparam int CNT_BUS_W = COUNTERS * ADD_W;
  localparam int SWEEP_CYCLES = 6;
  localparam int FLUSH_CYCLES = 5;
  localparam int STATE_TIMEOUT = 200;
  localparam logic [31:0] COUNTER_MAX = 32'hFFFF_FFFF;
  localparam logic [STICKY_W-1:0] STICKY_ALL = {STICKY_W{1'b1}};

  // Counters that the testbench drives, and the control unit never does
  localparam int TB_COUNTERS = 16;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;

  logic [           15:0] s_axil_awaddr;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [           31:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [           15:0] s_axil_araddr;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [           31:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;

  logic [            2:0] ctl_state;
  logic                   ctl_cmd_pending;
  logic                   ctl_take;
  logic                   ctl_barrier_open;
  logic                   ctl_sweep_start;
  logic [            1:0] ctl_sweep_mode;
  logic                   ctl_flush_go;
  logic                   ctl_clear_ack;
  logic                   ctl_run_clear;
  logic                   ctl_subset_next;
  logic                   ctl_subset_err;
  logic                   ctl_acc_dirty;
  logic [   STICKY_W-1:0] ctl_sticky_set;
  logic [  CNT_BUS_W-1:0] ctl_cnt_add;
  logic                   ctl_ready;
  logic [      LANES-1:0] ctl_rec_valid;
  logic [   AO_REC_W-1:0] ctl_rec;

  logic                   reg_run;
  logic                   reg_clear_pending;
  logic                   reg_flush_pending;
  logic                   reg_cnt_clear;
  logic                   reg_resync;
  logic                   reg_tbl_wr;
  logic [            1:0] reg_tbl_sel;
  logic [ AO_INDEX_W-1:0] reg_tbl_addr;
  logic [           31:0] reg_tbl_data;
  logic [            7:0] reg_ring_count;
  logic [           10:0] reg_crystals;
  logic [ AO_INDEX_W-1:0] reg_near_min;
  logic [            8:0] reg_tof_limit;
  logic [           15:0] reg_gate_mask;
  logic [            7:0] reg_resync_len;
  logic [           15:0] reg_subset_next;
  logic [           15:0] reg_subset_count;
  logic                   reg_tof_en;
  logic [AO_TOFREG_W-1:0] reg_tof_bin;
  logic [AO_TOFREG_W-1:0] reg_tof_window;
  logic [AO_TOFREG_W-1:0] reg_tof_scale;
  logic [            4:0] reg_img_frac;
  logic [            5:0] reg_acc_frac;
  logic [ AO_SHIFT_W-1:0] reg_update_shift;
  logic [           23:0] reg_floor;
  logic [           31:0] reg_sens_scale;
  logic                   irq;

  // Testbench side of the other units
  logic                   set_valid;
  logic                   set_marker;
  logic                   set_marker_bad;
  logic                   setup_busy;
  logic                   hm_burst_open;
  logic                   swp_done;
  logic                   swp_frame_err;
  logic                   swp_flush_done;
  logic                   swp_flushing;
  logic [   STICKY_W-1:0] tb_sticky_set;
  logic [  CNT_BUS_W-1:0] tb_cnt_add;
  logic [   STICKY_W-1:0] sticky_set;
  logic [  CNT_BUS_W-1:0] cnt_add;

  // The top ORs the counter events of the units. The testbench adds its own
  // instead, so that they never hide an event of the control unit.
  always_comb begin
    sticky_set = ctl_sticky_set | tb_sticky_set;
    for (int n = 0; n < COUNTERS; n++)
    cnt_add[n*ADD_W+:ADD_W] = ctl_cnt_add[n*ADD_W+:ADD_W] + tb_cnt_add[n*ADD_W+:ADD_W];
  end

  always #1.302 clk = ~clk;

  ao_regs #(
      .NX         (NX),
      .NY         (NY),
      .NZ         (NZ),
      .LANES      (LANES),
      .BANKS      (BANKS),
      .RAM_LATENCY(RAM_LATENCY),
      .SENS       (0)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .ctl_state        (ctl_state),
      .ctl_clear_ack    (ctl_clear_ack),
      .ctl_run_clear    (ctl_run_clear),
      .ctl_subset_next  (ctl_subset_next),
      .ctl_acc_dirty    (ctl_acc_dirty),
      .swp_flush_done   (swp_flush_done),
      .swp_flushing     (swp_flushing),
      .hm_burst_open    (hm_burst_open),
      .scr_seeded       (1'b0),
      .scr_time_valid   (1'b0),
      .scr_time         (48'd0),
      .sticky_set       (sticky_set),
      .cnt_add          (cnt_add),
      .reg_ring_count   (reg_ring_count),
      .reg_crystals     (reg_crystals),
      .reg_near_min     (reg_near_min),
      .reg_tof_limit    (reg_tof_limit),
      .reg_gate_mask    (reg_gate_mask),
      .reg_resync_len   (reg_resync_len),
      .reg_subset_next  (reg_subset_next),
      .reg_subset_count (reg_subset_count),
      .reg_tof_en       (reg_tof_en),
      .reg_tof_bin      (reg_tof_bin),
      .reg_tof_window   (reg_tof_window),
      .reg_tof_scale    (reg_tof_scale),
      .reg_img_frac     (reg_img_frac),
      .reg_acc_frac     (reg_acc_frac),
      .reg_update_shift (reg_update_shift),
      .reg_floor        (reg_floor),
      .reg_sens_scale   (reg_sens_scale),
      .reg_run          (reg_run),
      .reg_clear_pending(reg_clear_pending),
      .reg_flush_pending(reg_flush_pending),
      .reg_cnt_clear    (reg_cnt_clear),
      .reg_resync       (reg_resync),
      .reg_tbl_wr       (reg_tbl_wr),
      .reg_tbl_sel      (reg_tbl_sel),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_data     (reg_tbl_data),
      .irq              (irq)
  );

  ao_control #(
      .LANES(LANES)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_run             (reg_run),
      .reg_clear_pending   (reg_clear_pending),
      .reg_flush_pending   (reg_flush_pending),
      .hm_burst_open       (hm_burst_open),
      .set_valid           (set_valid),
      .ctl_ready           (ctl_ready),
      .set_marker          (set_marker),
      .set_marker_bad      (set_marker_bad),
      .set_rec             ({AO_REC_W{1'b0}}),
      .scr_busy            (1'b0),
      .set_busy            (set_valid | setup_busy),
      .lan_rec_ready       ({LANES{1'b1}}),
      .ctl_rec_valid       (ctl_rec_valid),
      .ctl_rec             (ctl_rec),
      .lan_idle            ({LANES{1'b1}}),
      .arb_idle            (1'b1),
      .rat_idle            (1'b1),
      .rmw_idle            (1'b1),
      .rmw_inc_pulse       (1'b0),
      .hm_acc_write_nonzero(1'b0),
      .swp_done            (swp_done),
      .swp_frame_err       (swp_frame_err),
      .swp_flush_done      (swp_flush_done),
      .ctl_state           (ctl_state),
      .ctl_cmd_pending     (ctl_cmd_pending),
      .ctl_take            (ctl_take),
      .ctl_barrier_open    (ctl_barrier_open),
      .ctl_sweep_start     (ctl_sweep_start),
      .ctl_sweep_mode      (ctl_sweep_mode),
      .ctl_flush_go        (ctl_flush_go),
      .ctl_clear_ack       (ctl_clear_ack),
      .ctl_run_clear       (ctl_run_clear),
      .ctl_subset_next     (ctl_subset_next),
      .ctl_subset_err      (ctl_subset_err),
      .ctl_acc_dirty       (ctl_acc_dirty),
      .ctl_sticky_set      (ctl_sticky_set),
      .ctl_cnt_add         (ctl_cnt_add)
  );

  // ---------------------------------------------------------------------------
  // Results and random numbers
  // ---------------------------------------------------------------------------
  `include "ao_unit_tb.svh"

  string phase = "start";

  always @(phase) $display("tb_regs_control: %0t %s", $time, phase);

  function automatic string where();
    return phase;
  endfunction

  // ===========================================================================
  // Cycle count and plans
  // ===========================================================================
  // Edge n is the n-th rising edge. Drivers change at the falling edge
  // before the edge that samples them, when cycle already holds its number.
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    longint edge_at;
    int counter;
    logic [ADD_W-1:0] amount;
  } count_plan_t;

  typedef struct {
    longint edge_at;
    logic [STICKY_W-1:0] mask;
  } sticky_plan_t;

  count_plan_t  count_plan [$];
  sticky_plan_t sticky_plan[$];

  // Testbench counter events and sticky sets, from the plans
  always @(negedge clk) begin
    tb_cnt_add    = '0;
    tb_sticky_set = '0;
    foreach (count_plan[k])
    if (count_plan[k].edge_at == cycle)
      tb_cnt_add[count_plan[k].counter*ADD_W+:ADD_W] += count_plan[k].amount;
    foreach (sticky_plan[k])
    if (sticky_plan[k].edge_at == cycle) tb_sticky_set |= sticky_plan[k].mask;
    while (count_plan.size() != 0 && count_plan[0].edge_at < cycle) void'(count_plan.pop_front());
    while (sticky_plan.size() != 0 && sticky_plan[0].edge_at < cycle)
    void'(sticky_plan.pop_front());
  end

  function automatic void plan_count(longint edge_at, int counter, int amount);
    count_plan_t entry;
    entry.edge_at = edge_at;
    entry.counter = counter;
    entry.amount  = ADD_W'(amount);
    count_plan.push_back(entry);
    count_plan.sort(x) with (x.edge_at);
  endfunction

  function automatic void plan_sticky(longint edge_at, logic [STICKY_W-1:0] mask);
    sticky_plan_t entry;
    entry.edge_at = edge_at;
    entry.mask    = mask;
    sticky_plan.push_back(entry);
    sticky_plan.sort(x) with (x.edge_at);
  endfunction

  // ===========================================================================
  // Sweep, flush and setup stand-ins
  // ===========================================================================
  bit          sweeping = 1'b0;
  bit          flushing = 1'b0;
  longint      sweep_end = 0;
  longint      flush_end = 0;
  bit          sweep_frame_err = 1'b0;
  longint      burst_close_at = -1;
  int unsigned sweep_starts           [4];
  int unsigned flush_starts = 0;

  always @(negedge clk) begin
    swp_done       = 1'b0;
    swp_frame_err  = 1'b0;
    swp_flush_done = 1'b0;
    if (rst_n) begin
      if (sweeping && cycle == sweep_end) begin
        swp_done      = 1'b1;
        swp_frame_err = sweep_frame_err;
        sweeping      = 1'b0;
      end
      if (flushing && cycle == flush_end) begin
        swp_flush_done = 1'b1;
        flushing       = 1'b0;
      end
      if (burst_close_at == cycle) begin
        hm_burst_open  = 1'b0;
        burst_close_at = -1;
      end
    end
    swp_flushing = flushing;
  end

  // ===========================================================================
  // Reference model and monitor
  // ===========================================================================
  // Counters and sticky bits follow the specification edge by edge. A clear
  // or a W1C write acts on the edge the write is applied on. The clear wins
  // over a counter event on that edge, and a sticky set wins over the W1C.
  // The apply edge is the handshake edge plus the write latency, which the
  // specification leaves free and the testbench measures on CTRL.RUN.
  logic         [        31:0] model_count               [COUNTERS];
  logic         [STICKY_W-1:0] model_sticky;
  int                          write_latency = -1;

  longint                      clear_edges               [       $];
  longint                      run_clear_edges           [       $];
  sticky_plan_t                w1c_plan                  [       $];

  bit                          aw_seen;
  bit                          w_seen;
  logic         [        15:0] seen_addr;
  logic         [        31:0] seen_data;
  logic         [         3:0] seen_strb;
  longint                      write_edge = -1;
  longint                      read_edge = -1;
  longint                      run_rise_edge = -1;
  longint                      run_clear_edge = -1;
  longint                      clear_ack_edge = -1;
  longint                      marker_edge = -1;
  longint                      release_edge = -1;
  bit                          run_before = 1'b0;
  bit                          rst_before = 1'b0;
  logic         [         2:0] state_before = AO_ST_IDLE;
  string                       state_trace = "";
  int unsigned                 irq_high = 0;
  int unsigned                 state_entries             [       8];

  function automatic void model_reset();
    foreach (model_count[n]) model_count[n] = '0;
    model_sticky = '0;
    clear_edges.delete();
    w1c_plan.delete();
    aw_seen = 1'b0;
    w_seen  = 1'b0;
  endfunction

  function automatic void note_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                     longint edge_at);
    sticky_plan_t entry;
    if (write_latency < 0) return;
    if (addr[15:2] == AO_REG_CTRL[15:2] && strb[0] && data[AO_CTRL_CNT_CLEAR])
      clear_edges.push_back(edge_at + write_latency);
    if (addr[15:2] == AO_REG_STICKY[15:2] && strb[0]) begin
      entry.edge_at = edge_at + write_latency;
      entry.mask    = data[STICKY_W-1:0];
      w1c_plan.push_back(entry);
    end
  endfunction

  always @(posedge clk) begin : monitor
    logic [STICKY_W-1:0] w1c;
    bit                  clear_now;
    logic [        32:0] sum;

    if (!rst_n) begin
      model_reset();
      check(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid,
          "ready or valid high in reset");
      rst_before = 1'b1;
    end else begin
      // Ready stays low in the first cycle after reset
      if (rst_before) begin
        release_edge = cycle;
        check(!s_axil_awready && !s_axil_wready && !s_axil_arready,
              "ready high in the first cycle after reset");
      end
      rst_before = 1'b0;

      // Write and read handshakes
      if (s_axil_awvalid && s_axil_awready) begin
        aw_seen   = 1'b1;
        seen_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_seen    = 1'b1;
        seen_data = s_axil_wdata;
        seen_strb = s_axil_wstrb;
      end
      if (aw_seen && w_seen) begin
        write_edge = cycle;
        note_write(seen_addr, seen_data, seen_strb, cycle);
        aw_seen = 1'b0;
        w_seen  = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) read_edge = cycle;

      // Counters and sticky bits on this edge
      clear_now = 1'b0;
      foreach (clear_edges[k]) if (clear_edges[k] == cycle) clear_now = 1'b1;
      w1c = '0;
      foreach (w1c_plan[k]) if (w1c_plan[k].edge_at == cycle) w1c |= w1c_plan[k].mask;
      for (int n = 0; n < COUNTERS; n++) begin
        sum = {1'b0, model_count[n]} + 33'(cnt_add[n*ADD_W+:ADD_W]);
        if (clear_now) model_count[n] = '0;
        else model_count[n] = sum[32] ? COUNTER_MAX : sum[31:0];
      end
      model_sticky = (model_sticky & ~w1c) | sticky_set;

      // Edges of interest, each the edge that changed the flop
      if (reg_run && !run_before) run_rise_edge = cycle - 1;
      if (ctl_run_clear) begin
        run_clear_edge = cycle;
        run_clear_edges.push_back(cycle);
      end
      if (ctl_clear_ack && clear_ack_edge < 0) clear_ack_edge = cycle;
      if (set_valid && ctl_ready) marker_edge = cycle;
      if (irq) irq_high++;

      // Stand-ins start on the design's requests
      if (ctl_sweep_start) begin
        sweeping = 1'b1;
        sweep_starts[ctl_sweep_mode]++;
        sweep_end = cycle + SWEEP_CYCLES;
      end
      if (ctl_flush_go && !flushing && !swp_flush_done) begin
        flushing = 1'b1;
        flush_starts++;
        flush_end = cycle + FLUSH_CYCLES;
      end

      if (ctl_state != state_before) begin
        state_trace = $sformatf("%s %0d", state_trace, ctl_state);
        state_entries[ctl_state]++;
      end
      state_before = ctl_state;
      run_before   = reg_run;
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic idle_inputs();
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    set_valid      = 1'b0;
    set_marker     = 1'b0;
    set_marker_bad = 1'b0;
    setup_busy     = 1'b0;
    hm_burst_open  = 1'b0;
  endtask

  // Called at a falling edge; the write is offered to the next rising edge
  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           output logic [1:0] resp, output bit aborted);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    aborted        = 1'b0;
    resp           = 2'bxx;
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) aborted = 1'b1;
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      @(negedge clk);
      if (aborted) break;
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    while (!aborted) begin
      @(posedge clk);
      if (!rst_n) aborted = 1'b1;
      else if (s_axil_bvalid) begin
        resp = s_axil_bresp;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                          output bit aborted);
    bit ar_done = 1'b0;
    bit answered = 1'b0;
    aborted        = 1'b0;
    data           = 'x;
    resp           = 2'bxx;
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) aborted = 1'b1;
      else if (s_axil_arvalid && s_axil_arready) ar_done = 1'b1;
      else if (ar_done && s_axil_rvalid) begin
        data     = s_axil_rdata;
        resp     = s_axil_rresp;
        answered = 1'b1;
      end
      @(negedge clk);
      if (ar_done) s_axil_arvalid = 1'b0;
      if (aborted || answered) break;
    end
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bit         aborted;
    write_reg(addr, data, strb, resp, aborted);
    check(!aborted && resp == AO_RESP_OKAY, $sformatf(
          "write %04h <- %08h answered %b%s", addr, data, resp, aborted ? " (reset)" : ""));
  endtask

  task automatic rd(logic [15:0] addr, logic [31:0] want, logic [31:0] mask = '1);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;
    read_reg(addr, data, resp, aborted);
    check(!aborted && resp == AO_RESP_OKAY && (data & mask) === (want & mask), $sformatf(
          "read %04h gave %08h resp %b, expected %08h mask %08h", addr, data, resp, want, mask));
  endtask

  function automatic logic [15:0] counter_addr(int n);
    return AO_REG_COUNTER_BASE + 16'(4 * n);
  endfunction

  task automatic check_counters(string what);
    for (int n = 0; n < COUNTERS; n++) rd(counter_addr(n), model_count[n]);
    rd(AO_REG_STICKY, 32'(model_sticky));
    $display("tb_regs_control: %s checked", what);
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_state(logic [2:0] state, string what);
    int waited = 0;
    while (ctl_state != state && waited < STATE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_state == state, $sformatf("%s: state %0d, expected %0d", what, ctl_state, state));
  endtask

  task automatic wait_quiet();
    while (sweeping || flushing || count_plan.size() != 0 || sticky_plan.size() != 0)
      @(negedge clk);
    cycles(4);
  endtask

  // ===========================================================================
  // Counter deposits
  // ===========================================================================
  // The testbench writes the counter flops between two edges, so that a
  // counter can be taken over its top in a few cycles. The model follows.
  bit          deposit_pending = 1'b0;
  int          deposit_index;
  logic [31:0] deposit_value;

  for (genvar n = 0; n < COUNTERS; n++) begin : g_deposit
    always @(negedge clk) begin
      if (deposit_pending && deposit_index == n) begin
        u_regs.g_counter[n].value = deposit_value;
        model_count[n]            = deposit_value;
        deposit_pending           = 1'b0;
      end
    end
  end

  task automatic deposit(int n, logic [31:0] value);
    deposit_index   = n;
    deposit_value   = value;
    deposit_pending = 1'b1;
    while (deposit_pending) @(negedge clk);
  endtask


  // ===========================================================================
  // Resets
  // ===========================================================================
  bit traffic_stop = 1'b0;

  task automatic enter_reset();
    rst_n = 1'b0;
    idle_inputs();
    count_plan.delete();
    sticky_plan.delete();
    deposit_pending = 1'b0;
    sweeping        = 1'b0;
    flushing        = 1'b0;
    burst_close_at  = -1;
    sweep_frame_err = 1'b0;
  endtask

  // A write and a read are offered in the first cycle after reset and must
  // be taken in a later cycle and answered as usual.
  task automatic leave_reset_with_access(int hold);
    logic [31:0] data;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    bit          read_lost;
    bit          write_lost;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    fork
      write_reg(AO_REG_IRQ_ENABLE, 32'h15, 4'hF, write_resp, write_lost);
      read_reg(AO_REG_ID, data, read_resp, read_lost);
    join
    check(!write_lost && write_resp == AO_RESP_OKAY, "write in the first cycle after reset");
    check(!read_lost && read_resp == AO_RESP_OKAY && data == AO_ID_VALUE, $sformatf(
          "read in the first cycle after reset gave %08h resp %b", data, read_resp));
    check(write_edge > release_edge && read_edge > release_edge,
          "access taken in the first cycle after reset");
    rd(AO_REG_IRQ_ENABLE, 32'h15);
    wr(AO_REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic check_reset_values();
    logic [31:0] hw_size;
    logic [31:0] hw_units;
    hw_size  = 32'(NX) | (32'(NY) << 8) | (32'(NZ) << 16);
    hw_units = 32'(LANES) | (32'(BANKS) << 8) | (32'(RAM_LATENCY) << 16);
    rd(AO_REG_ID, AO_ID_VALUE);
    rd(AO_REG_VERSION, AO_VERSION_VALUE);
    rd(AO_REG_HW_SIZE, hw_size);
    rd(AO_REG_HW_UNITS, hw_units);
    rd(AO_REG_CTRL, 32'h0);
    rd(AO_REG_STATUS, 32'h0);
    rd(AO_REG_STICKY, 32'h0);
    rd(AO_REG_IRQ_ENABLE, 32'h0);
    rd(AO_REG_RING_COUNT, 32'd128);
    rd(AO_REG_CRYSTALS, 32'd1024);
    rd(AO_REG_NEAR_MIN, 32'd1);
    rd(AO_REG_TOF_LIMIT, 32'd511);
    rd(AO_REG_GATE_MASK, 32'hFFFF);
    rd(AO_REG_RESYNC_LEN, 32'd8);
    rd(AO_REG_SUBSET_NEXT, 32'd0);
    rd(AO_REG_SUBSET_COUNT, 32'd1);
    rd(AO_REG_OPTIONS, 32'd1);
    rd(AO_REG_TOF_BIN, 32'd0);
    rd(AO_REG_TOF_WINDOW, 32'd0);
    rd(AO_REG_TOF_SCALE, 32'd0);
    rd(AO_REG_IMG_FRAC, 32'd0);
    rd(AO_REG_ACC_FRAC, 32'd0);
    rd(AO_REG_UPDATE_SHIFT, 32'd0);
    rd(AO_REG_FLOOR, 32'd1);
    rd(AO_REG_SENS_SCALE, 32'd0);
    rd(AO_REG_TIME_LO, 32'd0);
    rd(AO_REG_TIME_HI, 32'd0);
    for (int n = 0; n < COUNTERS; n++) rd(counter_addr(n), 32'd0);
    check(!irq && ctl_state == AO_ST_IDLE && !reg_run, "irq, state or RUN not at reset value");
  endtask

  // ===========================================================================
  // Write latency
  // ===========================================================================
  task automatic measure_write_latency();
    phase = "write latency";
    wr(AO_REG_CTRL, 32'h1);
    cycles(4);
    write_latency = int'(run_rise_edge - write_edge);
    check(run_rise_edge >= write_edge && write_latency <= 4, $sformatf(
          "CTRL.RUN applied %0d edges after the handshake", write_latency));
    $display("tb_regs_control: writes apply %0d edges after the handshake", write_latency);
    wait_state(AO_ST_RUN, "RUN after CTRL.RUN");
    wr(AO_REG_CTRL, 32'h0);
    wait_state(AO_ST_IDLE, "IDLE after a RUN clear");
  endtask

  // ===========================================================================
  // Counter event against COUNTER_CLEAR
  // ===========================================================================
  // One write sets RUN and COUNTER_CLEAR, so the edge it is applied on is
  // seen on reg_run. Counter n has one event, n - 10 edges from that edge.
  task automatic test_counter_clear();
    longint        handshake;
    longint        apply;
    longint        event_edge;
    logic   [31:0] want;
    int            same_edge = 0;
    phase = "counter clear";
    for (int n = 0; n < COUNTERS; n++) deposit(n, COUNTER_MAX - 32'(n % 4));
    handshake = cycle + 12;
    apply     = handshake + write_latency;
    for (int n = 0; n < COUNTERS; n++) plan_count(apply - 10 + n, n, n + 1);
    cycles(12);
    wr(AO_REG_CTRL, 32'h5);
    wait_quiet();
    check(write_edge == handshake && run_rise_edge == apply, $sformatf(
          "write taken on edge %0d and applied on %0d, planned %0d and %0d",
          write_edge,
          run_rise_edge,
          handshake,
          apply
          ));
    for (int n = 0; n < COUNTERS; n++) begin
      event_edge = apply - 10 + n;
      want = (event_edge > run_rise_edge) ? 32'(n + 1) : 32'd0;
      if (event_edge == run_rise_edge) same_edge++;
      rd(counter_addr(n), want);
      check(model_count[n] == want, $sformatf("model counter %0d disagrees", n));
    end
    check(same_edge == 1, "no event on the edge of the clear");
    wr(AO_REG_CTRL, 32'h0);
    wait_state(AO_ST_IDLE, "IDLE after the counter clear");
    wr(AO_REG_CTRL, 32'h4);
    check_counters("counter clear against events");
  endtask

  // ===========================================================================
  // Sticky set against its W1C write
  // ===========================================================================
  task automatic test_sticky_w1c();
    longint handshake;
    longint apply;
    bit     want;
    int     seen;
    phase     = "sticky W1C";

    // Bit k is set k - 3 edges from the edge the W1C write is applied on
    handshake = cycle + 12;
    apply     = handshake + write_latency;
    for (int k = 0; k < STICKY_W; k++) plan_sticky(apply - 3 + k, STICKY_W'(1) << k);
    cycles(12);
    wr(AO_REG_STICKY, 32'(STICKY_ALL));
    wait_quiet();
    check(write_edge == handshake, "STICKY write not taken on the planned edge");
    rd(AO_REG_STICKY, 32'h78);
    check(model_sticky == 7'h78, "model sticky disagrees");

    // A W1C write without byte 0 clears nothing
    wr(AO_REG_STICKY, 32'h7F, 4'hE);
    rd(AO_REG_STICKY, 32'h78);
    wr(AO_REG_STICKY, 32'h7F);
    rd(AO_REG_STICKY, 32'h0);

    // One bit at a time, watched on irq. A set is never lost, and it
    // survives a W1C write applied on the same edge or before it.
    wr(AO_REG_IRQ_ENABLE, 32'(1 << AO_STICKY_ACC_SAT));
    for (int offset = -3; offset <= 3; offset++) begin
      cycles(4);
      check(!irq, "irq high before the trial");
      irq_high  = 0;
      handshake = cycle + 8;
      apply     = handshake + write_latency;
      plan_sticky(apply + offset, STICKY_W'(1) << AO_STICKY_ACC_SAT);
      cycles(8);
      wr(AO_REG_STICKY, 32'(1 << AO_STICKY_ACC_SAT));
      wait_quiet();
      seen = irq_high;
      want = (offset >= 0);
      check(seen > 0, $sformatf("set %0d edges from the W1C write never reached irq", offset));
      rd(AO_REG_STICKY, 32'(want) << AO_STICKY_ACC_SAT);
      wr(AO_REG_STICKY, 32'(STICKY_ALL));
    end
    wr(AO_REG_IRQ_ENABLE, 32'h0);
    check_counters("sticky set against W1C");
  endtask

  // ===========================================================================
  // Read and write of one register together
  // ===========================================================================
  task automatic test_read_during_write();
    logic   [31:0] data;
    logic   [ 1:0] read_resp;
    logic   [ 1:0] write_resp;
    bit            read_lost;
    bit            write_lost;
    longint        handshake;
    phase = "read with write";
    for (int offset = -2; offset <= 3; offset++) begin
      wr(AO_REG_IRQ_ENABLE, 32'h55);
      handshake = cycle + 4;
      fork
        begin
          cycles(4);
          write_reg(AO_REG_IRQ_ENABLE, 32'h2A, 4'hF, write_resp, write_lost);
        end
        begin
          cycles(4 + offset);
          read_reg(AO_REG_IRQ_ENABLE, data, read_resp, read_lost);
        end
      join
      check(!write_lost && !read_lost && write_resp == AO_RESP_OKAY && read_resp == AO_RESP_OKAY,
            "write or read lost");
      check(read_edge == handshake + offset && write_edge == handshake,
            "read or write not taken on the planned edge");
      // Old value up to the write's edge, the new one from the next edge
      if (offset <= 0)
        check(data == 32'h55, $sformatf(
              "read %0d edges from the write gave %08h, expected the old value", offset, data));
      else
        check(data == 32'h2A, $sformatf(
              "read %0d edges after the write gave %08h, expected the new value", offset, data));
      $display("tb_regs_control: read %0d edges from the write returns %08h", offset, data);
    end
    wr(AO_REG_IRQ_ENABLE, 32'h0);
  endtask

  // ===========================================================================
  // Counter saturation
  // ===========================================================================
  task automatic test_saturation();
    logic   [31:0] start_value[TB_COUNTERS];
    int            total      [TB_COUNTERS];
    logic   [32:0] sum;
    longint        first;
    phase = "saturation";
    for (int n = 0; n < TB_COUNTERS; n++) begin
      case (n % 4)
        0: start_value[n] = COUNTER_MAX - 32'(n);
        1: start_value[n] = COUNTER_MAX - 32'd255;
        2: start_value[n] = COUNTER_MAX - 32'd254;
        default: start_value[n] = COUNTER_MAX - 32'd300;
      endcase
      deposit(n, start_value[n]);
    end
    for (int n = 0; n < TB_COUNTERS; n++) rd(counter_addr(n), start_value[n]);
    first = cycle + 2;
    for (int n = 0; n < TB_COUNTERS; n++) begin
      total[n] = 0;
      for (int k = 0; k < 1 + n % 3; k++) begin
        plan_count(first + k, n, (n % 4 == 0) ? 1 : 255);
        total[n] += (n % 4 == 0) ? 1 : 255;
      end
    end
    wait_quiet();
    for (int n = 0; n < TB_COUNTERS; n++) begin
      sum = {1'b0, start_value[n]} + 33'(total[n]);
      rd(counter_addr(n), sum[32] ? COUNTER_MAX : sum[31:0]);
    end

    // A counter at the top stays there and clears as usual
    plan_count(cycle + 2, 1, 255);
    wait_quiet();
    rd(counter_addr(1), COUNTER_MAX);
    wr(AO_REG_CTRL, 32'h4);
    for (int n = 0; n < COUNTERS; n++) rd(counter_addr(n), 32'd0);
    check_counters("saturation");
  endtask

  // ===========================================================================
  // Control commands
  // ===========================================================================

  task automatic test_clear_with_run();
    int unsigned clears;
    int unsigned runs;
    phase       = "CLEAR_ACC with RUN";
    clears      = state_entries[AO_ST_CLEAR];
    runs        = state_entries[AO_ST_RUN];
    state_trace = "";
    wr(AO_REG_CTRL, 32'h3);
    wait_state(AO_ST_RUN, "RUN after CLEAR");
    cycles(2);
    check(state_entries[AO_ST_CLEAR] == clears + 1 && state_entries[AO_ST_RUN] == runs + 1,
          $sformatf("states%s, expected CLEAR before RUN", state_trace));
    check(state_trace.len() >= 2 && state_trace.substr(0, 1) == " 4", $sformatf(
          "states%s, expected CLEAR first", state_trace));
    rd(AO_REG_CTRL, 32'h1);
    rd(AO_REG_STICKY, 32'(1 << AO_STICKY_CLEAR_DONE));
    wr(AO_REG_CTRL, 32'h0);
    wait_state(AO_ST_IDLE, "IDLE after stop");
    wr(AO_REG_STICKY, 32'(STICKY_ALL));
  endtask

  task automatic test_command_waits_for_burst();
    phase = "command with an open burst";
    hm_burst_open = 1'b1;
    wr(AO_REG_CTRL, 32'h3);
    cycles(30);
    check(ctl_state == AO_ST_IDLE && ctl_cmd_pending, "command served with a burst open");
    rd(AO_REG_STATUS, 32'h10, 32'h17);
    rd(AO_REG_CTRL, 32'h3);
    hm_burst_open = 1'b0;
    wait_state(AO_ST_CLEAR, "CLEAR after the burst");
    wait_state(AO_ST_RUN, "RUN after CLEAR");
    rd(AO_REG_CTRL, 32'h1);
    wr(AO_REG_CTRL, 32'h0);
    wait_state(AO_ST_IDLE, "IDLE after stop");
    wr(AO_REG_STICKY, 32'(STICKY_ALL));
  endtask

  // The first CLEAR_ACC waits behind an open burst, so the edge it is taken
  // on can be placed against the second write.
  task automatic test_clear_after_clear();
    longint      handshake;
    longint      apply;
    longint      take;
    int unsigned clears;
    int          aligned = 0;
    phase = "CLEAR_ACC written as the last is taken";
    for (int offset = -4; offset <= 6; offset++) begin
      clears        = state_entries[AO_ST_CLEAR];
      hm_burst_open = 1'b1;
      wr(AO_REG_CTRL, 32'h2);
      cycles(3);
      handshake      = cycle + 6;
      apply          = handshake + write_latency;
      burst_close_at = apply + offset;
      clear_ack_edge = -1;
      cycles(6);
      wr(AO_REG_CTRL, 32'h2);
      wait_state(AO_ST_IDLE, "IDLE after the clears");
      cycles(3 * SWEEP_CYCLES);
      wait_state(AO_ST_IDLE, "IDLE after the clears");
      take   = clear_ack_edge;
      clears = state_entries[AO_ST_CLEAR] - clears;
      $display("tb_regs_control: CLEAR_ACC applied %0d edges from the take gives %0d clears",
               apply - take, clears);
      if (apply == take) aligned++;
      if (apply >= take)
        check(clears == 2, $sformatf(
              "CLEAR_ACC applied %0d edges after the last was taken gave %0d clears",
              apply - take,
              clears
              ));
      else
        check(clears == 1, $sformatf(
              "CLEAR_ACC applied while the last was pending gave %0d clears", clears));
      rd(AO_REG_CTRL, 32'h0);
      wr(AO_REG_STICKY, 32'(STICKY_ALL));
    end
    check(aligned != 0, "no CLEAR_ACC write was applied on the edge of the take");
  endtask

  // Marker through the setup stand-in, taken by the control unit
  task automatic offer_marker(bit bad);
    set_valid      = 1'b1;
    set_marker     = 1'b1;
    set_marker_bad = bad;
    marker_edge    = -1;
    for (int waited = 0; marker_edge < 0 && waited < STATE_TIMEOUT; waited++) @(negedge clk);
    check(marker_edge >= 0, $sformatf("marker not taken in state %0d", ctl_state));
    set_valid      = 1'b0;
    set_marker     = 1'b0;
    set_marker_bad = 1'b0;
  endtask

  // RUN written as one on the edge a framing error or a subset error
  // clears it
  task automatic test_run_against_clear(bit bad);
    longint             handshake;
    longint             apply;
    logic        [31:0] earlier     [COUNTERS];
    logic        [15:0] subset;
    int unsigned        modes       [       4];
    bit                 want_run;
    int                 aligned = 0;
    phase = bad ? "RUN against a subset error" : "RUN against a framing error";
    for (int offset = -5; offset <= 3; offset++) begin
      earlier = model_count;
      modes   = sweep_starts;
      subset  = reg_subset_next;
      wr(AO_REG_CTRL, 32'h1);
      wait_state(AO_ST_RUN, "RUN");
      run_clear_edge = -1;
      run_clear_edges.delete();
      if (bad) begin
        // The subset error clears RUN a fixed number of edges after the
        // marker is taken, so the write is placed from the marker.
        handshake = cycle + 4 + offset + 5;
        apply = handshake + write_latency;
        fork
          begin
            cycles(4);
            offer_marker(1'b1);
          end
          begin
            cycles(4 + offset + 5);
            wr(AO_REG_CTRL, 32'h1);
          end
        join
      end else begin
        offer_marker(1'b0);
        while (!sweeping) @(negedge clk);
        handshake = cycle + 6;
        apply = handshake + write_latency;
        sweep_frame_err = 1'b1;
        sweep_end = apply + offset;
        cycles(6);
        wr(AO_REG_CTRL, 32'h1);
      end
      while (sweeping) @(negedge clk);
      cycles(10);
      sweep_frame_err = 1'b0;
      want_run = (apply > run_clear_edge);
      if (apply == run_clear_edge) aligned++;
      check(run_clear_edge >= 0, "RUN never cleared by the hardware");
      check(
          reg_run == want_run, $sformatf(
          "RUN applied %0d edges from the hardware clear reads %0d", apply - run_clear_edge, reg_run
          ));
      $display("tb_regs_control: RUN applied %0d edges from the hardware clear reads %0d",
               apply - run_clear_edge, reg_run);
      check(run_clear_edges.size() == 1, $sformatf(
            "hardware cleared RUN on %0d edges", run_clear_edges.size()));
      rd(AO_REG_CTRL, 32'(want_run), 32'h1);
      if (bad) begin
        check(
            model_count[AO_CNT_SUBSET_ERR] == earlier[AO_CNT_SUBSET_ERR] + 1 &&
              model_count[AO_CNT_SWEEPS] == earlier[AO_CNT_SWEEPS],
            "subset error counts");
        check(reg_subset_next == subset, "SUBSET_NEXT moved after a subset error");
        check(
            sweep_starts[AO_SWEEP_CLEAR] == modes[AO_SWEEP_CLEAR] + 1 &&
              sweep_starts[AO_SWEEP_UPDATE] == modes[AO_SWEEP_UPDATE] &&
              sweep_starts[AO_SWEEP_PASS] == modes[AO_SWEEP_PASS],
            "a subset error must clear and not sweep");
        rd(AO_REG_STICKY, 32'((1 << AO_STICKY_SUBSET_ERR) | (1 << AO_STICKY_CLEAR_DONE)));
      end else begin
        check(
            model_count[AO_CNT_FRAME_ERR] == earlier[AO_CNT_FRAME_ERR] + 1 &&
              model_count[AO_CNT_SWEEPS] == earlier[AO_CNT_SWEEPS] + 1 &&
              model_count[AO_CNT_EMPTY_SUBSET] == earlier[AO_CNT_EMPTY_SUBSET] + 1,
            "framing error counts");
        check(reg_subset_next == (subset + 16'd1) % reg_subset_count,
              "SUBSET_NEXT after a completed sweep");
        check(sweep_starts[AO_SWEEP_PASS] == modes[AO_SWEEP_PASS] + 1,
              "sweep with a clean accumulator must pass the image through");
        rd(AO_REG_STICKY,
           32'((1 << AO_STICKY_SWEEP_DONE) | (1 << AO_STICKY_FRAME_ERR) |
                              (1 << AO_STICKY_EMPTY_SUBSET)));
      end
      wr(AO_REG_CTRL, 32'h0);
      wait_state(AO_ST_IDLE, "IDLE after stop");
      wr(AO_REG_STICKY, 32'(STICKY_ALL));
      if (bad) wr(AO_REG_SUBSET_NEXT, 32'(subset));
    end
    check(aligned != 0, "no RUN write was applied on the edge of the hardware clear");
    check_counters(phase);
  endtask

  // A marker that the screen took before RUN was cleared still sweeps. The
  // setup holds it as busy from before the clear and offers it to the
  // control unit around the clear.
  task automatic test_marker_against_stop();
    longint        handshake;
    longint        apply;
    logic   [31:0] sweeps;
    phase = "marker against a RUN clear";
    for (int offset = -2; offset <= 3; offset++) begin
      sweeps = model_count[AO_CNT_SWEEPS];
      wr(AO_REG_CTRL, 32'h1);
      wait_state(AO_ST_RUN, "RUN");
      handshake = cycle + 6;
      apply     = handshake + write_latency;
      fork
        begin
          cycles(6);
          wr(AO_REG_CTRL, 32'h0);
        end
        begin
          while (cycle < apply - 3) @(negedge clk);
          setup_busy = 1'b1;
          while (cycle < apply + offset) @(negedge clk);
          offer_marker(1'b0);
          setup_busy = 1'b0;
        end
      join
      wait_state(AO_ST_IDLE, "IDLE after the marker's sweep");
      cycles(4);
      check(model_count[AO_CNT_SWEEPS] == sweeps + 1, $sformatf(
            "marker offered %0d edges from the RUN clear gave %0d sweeps",
            offset,
            model_count[AO_CNT_SWEEPS] - sweeps
            ));
      check(ctl_state == AO_ST_IDLE && !reg_run, "not IDLE after the marker's sweep");
      wr(AO_REG_STICKY, 32'(STICKY_ALL));
    end
  endtask

  // FLUSH written on the edges around the end of the flush being served
  task automatic test_flush_after_flush();
    longint      handshake;
    longint      apply;
    longint      flush_edge;
    int unsigned flushes;
    int          aligned = 0;
    phase = "FLUSH written as the last ends";
    for (int offset = -3; offset <= 3; offset++) begin
      flushes = flush_starts;
      wr(AO_REG_CTRL, 32'h10);
      while (!flushing) @(negedge clk);
      handshake = cycle + 4;
      apply = handshake + write_latency;
      flush_edge = apply + offset;
      flush_end = flush_edge;
      cycles(4);
      wr(AO_REG_CTRL, 32'h10);
      while (flushing || reg_flush_pending) @(negedge clk);
      cycles(10);
      flushes = flush_starts - flushes;
      $display("tb_regs_control: FLUSH applied %0d edges from the end of the last gives %0d",
               apply - flush_edge, flushes);
      if (apply == flush_edge) aligned++;
      if (apply >= flush_edge)
        check(flushes == 2, $sformatf(
              "FLUSH applied %0d edges after the last ended gave %0d flushes",
              apply - flush_edge,
              flushes
              ));
      check(flushes == 1 || flushes == 2, $sformatf("%0d flushes for two commands", flushes));
      rd(AO_REG_CTRL, 32'h0, 32'h10);
      rd(AO_REG_STATUS, 32'h0, 32'h20);
    end
    check(aligned != 0, "no FLUSH write was applied on the edge the last ended");
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // The checker expects a counter never to fall and to read zero after a
  // clear, so a random deposit only raises a counter and keeps off the edge
  // after a clear.
  task automatic deposit_upward(int n, logic [31:0] value);
    foreach (clear_edges[k]) if (clear_edges[k] >= cycle - 2) return;
    if (value > model_count[n]) deposit(n, value);
  endtask

  task automatic random_events(int count);
    for (int c = 0; c < count && !traffic_stop; c++) begin
      if (below(100) < 60)
        for (int k = 0; k < 1 + below(4); k++)
        plan_count(cycle + 1, below(TB_COUNTERS), below(256));
      if (below(100) < 5) plan_sticky(cycle + 1, STICKY_W'(rand32()));
      if (below(400) == 0) deposit_upward(below(TB_COUNTERS), COUNTER_MAX - below(700));
      @(negedge clk);
    end
  endtask

  task automatic random_writes(int count);
    logic [31:0] irq_enable = '0;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;
    write_reg(AO_REG_IRQ_ENABLE, irq_enable, 4'hF, resp, aborted);
    for (int c = 0; c < count && !traffic_stop; c++) begin
      case (below(
          4
      ))
        0: write_reg(AO_REG_CTRL, 32'h4, 4'(1 + below(15)), resp, aborted);
        1: write_reg(AO_REG_STICKY, rand32(), 4'(below(16)), resp, aborted);
        2: begin
          irq_enable = rand32() & 32'(STICKY_ALL);
          write_reg(AO_REG_IRQ_ENABLE, irq_enable, 4'hF, resp, aborted);
        end
        default: begin
          read_reg(AO_REG_IRQ_ENABLE, data, resp, aborted);
          if (!aborted) check(data == irq_enable, "IRQ_ENABLE changed under traffic");
        end
      endcase
      if (!aborted) check(resp == AO_RESP_OKAY, "register access under traffic refused");
      repeat (below(6)) @(negedge clk);
    end
  endtask

  task automatic test_random(int count);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;
    phase = "random";
    traffic_stop = 1'b0;
    fork
      random_events(count);
      random_writes(count / 8);
    join
    wait_quiet();
    check_counters("random traffic");
    read_reg(AO_REG_IRQ_ENABLE, data, resp, aborted);
    cycles(2);
    check(irq == |(model_sticky & data[STICKY_W-1:0]), "irq is not STICKY AND IRQ_ENABLE");
  endtask

  // Reset under random traffic, with a register access open
  task automatic test_reset_in_traffic(int hold);
    phase = "reset in traffic";
    traffic_stop = 1'b0;
    fork
      random_events(4000);
      random_writes(4000);
      begin
        cycles(200 + below(400));
        traffic_stop = 1'b1;
        enter_reset();
      end
    join
    leave_reset_with_access(hold);
    check_reset_values();
  endtask

  // Reset while the control unit sweeps
  task automatic test_reset_in_sweep();
    phase = "reset in a sweep";
    wr(AO_REG_SUBSET_COUNT, 32'd3);
    wr(AO_REG_IRQ_ENABLE, 32'h7F);
    wr(AO_REG_CTRL, 32'h1);
    wait_state(AO_ST_RUN, "RUN");
    offer_marker(1'b0);
    wait_state(AO_ST_SWEEP, "SWEEP");
    plan_count(cycle + 1, 0, 9);
    @(negedge clk);
    enter_reset();
    leave_reset_with_access(1);
    check_reset_values();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    seed_random(64'h9E37_79B9_7F4A_7C15);
    enter_reset();
    tb_cnt_add    = '0;
    tb_sticky_set = '0;
    model_reset();

    // Accesses offered in reset and in the first cycle after it
    phase = "first reset";
    s_axil_arvalid = 1'b1;
    s_axil_araddr = AO_REG_ID;
    repeat (3) @(negedge clk);
    s_axil_arvalid = 1'b0;
    leave_reset_with_access(0);
    check_reset_values();

    measure_write_latency();
    wr(AO_REG_SUBSET_COUNT, 32'd3);
    test_counter_clear();
    test_sticky_w1c();
    test_read_during_write();
    test_saturation();
    test_clear_with_run();
    test_command_waits_for_burst();
    test_clear_after_clear();
    test_run_against_clear(1'b0);
    test_run_against_clear(1'b1);
    test_marker_against_stop();
    test_flush_after_flush();
    test_random(RANDOM_CYCLES);

    test_reset_in_traffic(1);
    measure_write_latency();
    test_random(RANDOM_CYCLES / 2);
    test_reset_in_traffic(4);
    test_reset_in_sweep();
    wr(AO_REG_SUBSET_COUNT, 32'd3);
    test_counter_clear();
    test_random(RANDOM_CYCLES / 2);

    finish_test("tb_regs_control");
  end

  initial begin
    #2ms;
    $fatal(1, "tb_regs_control: time-out");
  end

endmodule
