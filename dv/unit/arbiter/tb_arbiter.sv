// =============================================================================
// tb_arbiter.sv : bank arbiter unit testbench
// =============================================================================
`timescale 1ns / 1ps

`ifndef TB_LANES
`define TB_LANES 4
`endif
`ifndef TB_BANKS
`define TB_BANKS 16
`endif
`ifndef TB_QUEUE_DEPTH
`define TB_QUEUE_DEPTH 4
`endif
`ifndef TB_MATCH_ITER
`define TB_MATCH_ITER 2
`endif
`ifndef TB_BANK_AW
`define TB_BANK_AW 10
`endif
`ifndef TB_PHASE_CYCLES
`define TB_PHASE_CYCLES 3000
`endif
`ifndef TB_SEED
`define TB_SEED 1
`endif

module tb_arbiter #(
    parameter int LANES        = `TB_LANES,
    parameter int BANKS        = `TB_BANKS,
    parameter int QUEUE_DEPTH  = `TB_QUEUE_DEPTH,
    parameter int MATCH_ITER   = `TB_MATCH_ITER,
    parameter int BANK_AW      = `TB_BANK_AW,
    parameter int PHASE_CYCLES = `TB_PHASE_CYCLES,
    parameter int SEED         = `TB_SEED
);

  // ---------------------------------------------------------------------------
  // Sizes and bounds
  // ---------------------------------------------------------------------------
  localparam int PORTS = 4;
  localparam int PAYLOAD_W = BANK_AW + 27;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int CLASS_BANKS = BANKS / PORTS;
  localparam int QUEUES = LANES * BANKS;
  localparam int HEAD_BOUND  = (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2
      + LANES + CLASS_BANKS - 1;
  localparam int ENTRY_BOUND = QUEUE_DEPTH * HEAD_BOUND;

  typedef enum int {
    MODE_LIGHT,
    MODE_HEAVY,
    MODE_HOT_ONLY,
    MODE_HOT_MIXED,
    MODE_ONE_CLASS,
    MODE_RESET,
    MODE_BURST,
    MODE_DRAIN
  } mode_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic [          LANES*PORTS-1:0] push_valid;
  logic [   LANES*PORTS*BANK_W-1:0] push_bank;
  logic [LANES*PORTS*PAYLOAD_W-1:0] push_payload;
  logic [          LANES*BANKS-1:0] arb_full;
  logic [                BANKS-1:0] arb_bank_valid;
  logic [         BANKS*LANE_W-1:0] arb_bank_lane;
  logic [      BANKS*PAYLOAD_W-1:0] arb_bank_payload;
  logic                             arb_idle;

  ao_arbiter #(
      .LANES      (LANES),
      .BANKS      (BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MATCH_ITER (MATCH_ITER),
      .PAYLOAD_W  (PAYLOAD_W),
      .BANK_AW    (BANK_AW)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid),
      .push_bank       (push_bank),
      .push_payload    (push_payload),
      .arb_full        (arb_full),
      .arb_bank_valid  (arb_bank_valid),
      .arb_bank_lane   (arb_bank_lane),
      .arb_bank_payload(arb_bank_payload),
      .arb_idle        (arb_idle)
  );

  always #1.302 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Tallies and random numbers
  // ---------------------------------------------------------------------------
  `include "ao_unit_tb.svh"

  // ---------------------------------------------------------------------------
  // Model and results
  // ---------------------------------------------------------------------------
  logic        [PAYLOAD_W-1:0] model_payload    [QUEUES] [$];
  int unsigned                 model_pushed     [QUEUES] [$];
  int unsigned                 last_pop         [QUEUES];
  int unsigned                 serial = 0;
  int unsigned                 max_head = 0;
  int unsigned                 max_wait = 0;
  int unsigned                 heavy_pops = 0;
  int unsigned                 heavy_cycles = 0;
  mode_t                       mode;

  function automatic string where();
    return $sformatf("cycle %0d mode %s", cycle, mode.name());
  endfunction

  function automatic bit model_empty();
    for (int q = 0; q < QUEUES; q++) if (model_payload[q].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic model_clear();
    for (int q = 0; q < QUEUES; q++) begin
      model_payload[q].delete();
      model_pushed[q].delete();
      last_pop[q] = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output check, once a cycle after the clock edge
  // ---------------------------------------------------------------------------
  // A push driven now is sampled at edge cycle + 1 and a match popped in the
  // cycle ending at edge n shows at the outputs while cycle equals n.
  task automatic check_outputs();
    bit [LANES*PORTS-1:0] port_used;
    int unsigned head;
    int unsigned waited;
    int l;
    int q;

    port_used = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (!arb_bank_valid[b]) continue;
      l = int'(arb_bank_lane[b*LANE_W+:LANE_W]);
      if (l >= LANES) begin
        fail($sformatf("bank %0d served lane %0d", b, l));
        continue;
      end
      if (port_used[l*PORTS+b%PORTS])
        fail($sformatf("lane %0d port %0d served twice", l, b % PORTS));
      port_used[l*PORTS+b%PORTS] = 1'b1;
      q = l * BANKS + b;
      if (model_payload[q].size() == 0) begin
        fail($sformatf("bank %0d lane %0d output with nothing queued", b, l));
        continue;
      end
      if (arb_bank_payload[b*PAYLOAD_W+:PAYLOAD_W] !== model_payload[q][0]) begin
        fail($sformatf(
             "bank %0d lane %0d payload %h expected %h",
             b,
             l,
             arb_bank_payload[b*PAYLOAD_W+:PAYLOAD_W],
             model_payload[q][0]
             ));
      end else begin
        passed++;
      end
      waited = cycle - model_pushed[q][0];
      head   = cycle - ((model_pushed[q][0] > last_pop[q]) ? model_pushed[q][0] : last_pop[q]);
      if (head > max_head) max_head = head;
      if (waited > max_wait) max_wait = waited;
      if (head > HEAD_BOUND) fail($sformatf("queue %0d head waited %0d", q, head));
      if (waited > ENTRY_BOUND) fail($sformatf("queue %0d entry waited %0d", q, waited));
      void'(model_payload[q].pop_front());
      void'(model_pushed[q].pop_front());
      last_pop[q] = cycle;
      if (mode inside {MODE_HEAVY, MODE_HOT_MIXED, MODE_ONE_CLASS}) heavy_pops++;
    end

    for (int k = 0; k < QUEUES; k++) begin
      if (arb_full[k] !== (model_payload[k].size() == QUEUE_DEPTH)) begin
        fail($sformatf("queue %0d full %b with %0d queued", k, arb_full[k], model_payload[k].size()
             ));
      end
    end
    if (arb_idle !== (model_empty() && arb_bank_valid == '0)) fail("idle flag wrong");
    else passed++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  localparam int HOT = 1 % BANKS;

  task automatic drive_pushes();
    bit   [    BANKS-1:0] used;
    int                   slot;
    int                   bank;
    logic [         63:0] filler;
    logic [PAYLOAD_W-1:0] payload;

    // Draw every number in a statement of its own. Verilator skips a call
    // whose bits a cast throws away, and the sequence would then differ.
    for (int i = 0; i < LANES * PORTS; i++) begin
      push_valid[i] = 1'b0;
      push_bank[i*BANK_W+:BANK_W] = BANK_W'(rand32());
      filler[63:32] = rand32();
      filler[31:0] = rand32();
      push_payload[i*PAYLOAD_W+:PAYLOAD_W] = PAYLOAD_W'(filler);
    end
    if (mode == MODE_DRAIN) return;

    for (int l = 0; l < LANES; l++) begin
      used = '0;
      slot = below(PORTS);
      for (int k = 0; k < PORTS; k++) begin
        bank = -1;
        case (mode)
          MODE_LIGHT: if (below(100) < 20) bank = below(BANKS);
          MODE_HEAVY, MODE_RESET: if (below(100) < 90) bank = below(BANKS);
          MODE_HOT_ONLY: if (k == 0) bank = HOT;
          MODE_HOT_MIXED: bank = (k == 0) ? HOT : ((below(100) < 30) ? below(BANKS) : -1);
          MODE_ONE_CLASS: bank = PORTS * below(CLASS_BANKS);
          MODE_BURST: if ((cycle / 64) % 2 == 0) bank = below(BANKS);
          default: bank = -1;
        endcase
        if (bank < 0 || used[bank] || arb_full[l*BANKS+bank]) continue;
        used[bank] = 1'b1;
        filler[63:32] = rand32();
        filler[31:0] = rand32();
        payload = PAYLOAD_W'(filler);
        payload[23:0] = serial[23:0];
        serial++;
        push_valid[l*PORTS+slot] = 1'b1;
        push_bank[(l*PORTS+slot)*BANK_W+:BANK_W] = BANK_W'(bank);
        push_payload[(l*PORTS+slot)*PAYLOAD_W+:PAYLOAD_W] = payload;
        model_payload[l*BANKS+bank].push_back(payload);
        model_pushed[l*BANKS+bank].push_back(cycle + 1);
        slot = (slot + 1) % PORTS;
      end
    end
  endtask

  task automatic run_phase(mode_t phase_mode, int cycles);
    mode = phase_mode;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs();
      if (mode inside {MODE_HEAVY, MODE_HOT_MIXED, MODE_ONE_CLASS}) heavy_cycles++;

      // Reset halfway, then push in the first cycle after it ends
      if (mode == MODE_RESET && c == cycles / 2) begin
        rst_n = 1'b0;
        push_valid = '0;
        model_clear();
        repeat (3) begin
          @(negedge clk);
          if (arb_bank_valid != '0 || arb_full != '0 || !arb_idle)
            fail("outputs not cleared in reset");
          else passed++;
        end
        rst_n = 1'b1;
        model_clear();
      end
      drive_pushes();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed_random(64'h9E37_79B9_7F4A_7C15);
    push_valid   = '0;
    push_bank    = '0;
    push_payload = '0;
    mode         = MODE_DRAIN;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_clear();

    run_phase(MODE_LIGHT, PHASE_CYCLES);
    run_phase(MODE_HEAVY, PHASE_CYCLES);
    run_phase(MODE_HOT_ONLY, PHASE_CYCLES / 2);
    run_phase(MODE_HOT_MIXED, PHASE_CYCLES);
    run_phase(MODE_ONE_CLASS, PHASE_CYCLES);
    run_phase(MODE_RESET, PHASE_CYCLES);
    run_phase(MODE_BURST, PHASE_CYCLES);
    run_phase(MODE_DRAIN, ENTRY_BOUND + 4);

    if (!model_empty()) fail("entries left after drain");
    else passed++;
    if (!arb_idle) fail("not idle after drain");
    else passed++;

    $display("tb_arbiter: LANES %0d BANKS %0d QUEUE_DEPTH %0d MATCH_ITER %0d", LANES, BANKS,
             QUEUE_DEPTH, MATCH_ITER);
    $display("tb_arbiter: %0d entries, head wait %0d of %0d, entry wait %0d of %0d", serial,
             max_head, HEAD_BOUND, max_wait, ENTRY_BOUND);
    $display("tb_arbiter: %0d accesses a cycle under load (x100)",
             (heavy_pops * 100) / ((heavy_cycles == 0) ? 1 : heavy_cycles));
    finish_test("tb_arbiter");
  end

endmodule
