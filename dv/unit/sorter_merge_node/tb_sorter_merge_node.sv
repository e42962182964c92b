// =============================================================================
// tb_sorter_merge_node.sv : merge node unit testbench
// =============================================================================
`ifndef TB_LEAF
`define TB_LEAF 1
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 3
`endif
`ifndef TB_ELEMENTS
`define TB_ELEMENTS 3000
`endif
`ifndef TB_SEED
`define TB_SEED 1
`endif
`ifndef TB_SETTLE
`define TB_SETTLE 0
`endif

module tb_sorter_merge_node #(
    parameter int LEAF     = `TB_LEAF,
    parameter int DEPTH    = `TB_DEPTH,
    parameter int ELEMENTS = `TB_ELEMENTS,
    parameter int SEED     = `TB_SEED,
    parameter int SETTLE   = `TB_SETTLE
);

  `include "ao_sorter_defs.vh"

  localparam int TIME_W = AO_SO_TIME_W;
  localparam int KEY_W = TIME_W + AO_SO_INPUT_W;
  localparam int PHASES = 6;
  localparam int DRAIN_LIMIT = 20_000;

  typedef logic [AO_ME_W-1:0] element_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 node_unseed;
  logic     [      1:0] side_valid;
  logic     [      1:0] side_ready;
  element_t             side_elem       [2];
  logic     [      1:0] side_quiet;
  logic     [      1:0] side_mark;
  logic     [      1:0] side_wait;
  logic     [      1:0] side_late;
  logic                 floor_in_valid;
  logic     [KEY_W-1:0] floor_in_key;
  logic                 floor_out_valid;
  logic     [KEY_W-1:0] floor_out_key;
  logic                 out_valid;
  logic                 out_ready;
  element_t             out_elem;
  logic                 out_quiet;
  logic                 out_wait;
  logic                 node_idle;

  always #1 clk = ~clk;

  ao_sorter_merge_node #(
      .LEAF  (LEAF),
      .DEPTH (DEPTH),
      .SETTLE(SETTLE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_unseed    (node_unseed),
      .side_valid     (side_valid),
      .side_ready     (side_ready),
      .side_elem      ({side_elem[1], side_elem[0]}),
      .side_quiet     (side_quiet),
      .side_mark      (side_mark),
      .side_wait      (side_wait),
      .side_late      (side_late),
      .floor_in_valid (floor_in_valid),
      .floor_in_key   (floor_in_key),
      .floor_out_valid(floor_out_valid),
      .floor_out_key  (floor_out_key),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_elem       (out_elem),
      .out_quiet      (out_quiet),
      .out_wait       (out_wait),
      .node_idle      (node_idle)
  );

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  element_t        feed      [2] [$];
  element_t        expected  [$];
  int unsigned     gap_pct   [2];
  int unsigned     stall_pct;
  longint unsigned emitted;

  `include "ao_unit_tb.svh"

  function automatic string where();
    return "tb_sorter_merge_node";
  endfunction

  // ===========================================================================
  // Reference from the specification
  // ===========================================================================
  function automatic logic [TIME_W-1:0] time_of(element_t e);
    return e[AO_EL_TIME_LSB+:TIME_W];
  endfunction

  function automatic int input_of(element_t e);
    return int'(e[AO_ME_INPUT_LSB+:AO_SO_INPUT_W]);
  endfunction

  // Key order: time modulo 2^27 by the signed difference, then input index
  function automatic bit key_less(element_t a, element_t b);
    logic [TIME_W-1:0] d;
    d = time_of(a) - time_of(b);
    if (d != '0) return d[TIME_W-1];
    return input_of(a) < input_of(b);
  endfunction

  // Stable merge of two key-ordered lists
  function automatic void merge(element_t a[$], element_t b[$], ref element_t merged[$]);
    int i;
    int j;
    i = 0;
    j = 0;
    merged.delete();
    while (i < a.size() || j < b.size()) begin
      if (j >= b.size() || (i < a.size() && !key_less(b[j], a[i]))) merged.push_back(a[i++]);
      else merged.push_back(b[j++]);
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic element_t make_element(int input_index, logic [TIME_W-1:0] time_value,
                                            bit time_word);
    element_t e;
    e = '0;
    for (int k = 0; k < AO_EL_KIND_LSB; k += 32) e[k+:32] = $urandom;
    e[AO_EL_TIME_LSB+:TIME_W]         = time_value;
    e[AO_EL_KIND_LSB+:2]              = time_word ? AO_EL_KIND_TIME : AO_EL_KIND_SINGLE;
    e[AO_ME_INPUT_LSB+:AO_SO_INPUT_W] = AO_SO_INPUT_W'(input_index);
    return e;
  endfunction

  // One input's stream: times never go back, equal times now and then
  function automatic void input_stream(int input_index, logic [TIME_W-1:0] start, int count,
                                       int step_max, ref element_t stream[$]);
    logic [TIME_W-1:0] t;
    t = start;
    stream.delete();
    for (int k = 0; k < count; k++) begin
      t = t + TIME_W'($urandom_range(step_max, 0));
      stream.push_back(make_element(input_index, t, $urandom_range(9, 0) == 0));
    end
  endfunction

  // A leaf side carries one input; an inner side carries two, already merged
  task automatic make_phase(int count);
    element_t              streams  [4] [$];
    element_t              sides    [2] [$];
    element_t              merged   [$];
    logic     [TIME_W-1:0] start;
    int                    step_max;

    start    = TIME_W'($urandom);
    step_max = $urandom_range(1, 0) != 0 ? 2 : 40;
    for (int s = 0; s < 2; s++) begin
      if (LEAF != 0) begin
        input_stream(s, start, count, step_max, sides[s]);
      end else begin
        input_stream(2 * s, start, count / 2, 2 * step_max, streams[2*s]);
        input_stream(2 * s + 1, start, count / 2, 2 * step_max, streams[2*s+1]);
        merge(streams[2*s], streams[2*s+1], sides[s]);
      end
    end
    merge(sides[0], sides[1], merged);
    foreach (merged[k]) expected.push_back(merged[k]);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < sides[s].size(); k++) feed[s].push_back(sides[s][k]);
  endtask

  // ===========================================================================
  // Ports
  // ===========================================================================
  task automatic drive(int s);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        side_valid[s] <= 1'b0;
        continue;
      end
      if (side_valid[s] && side_ready[s]) void'(feed[s].pop_front());
      else if (side_valid[s]) continue;
      if (feed[s].size() != 0 && $urandom_range(99, 0) >= gap_pct[s]) begin
        side_valid[s] <= 1'b1;
        side_elem[s]  <= feed[s][0];
      end else begin
        side_valid[s] <= 1'b0;
      end
    end
  endtask

  task automatic collect();
    element_t want;
    forever begin
      out_ready <= $urandom_range(99, 0) >= stall_pct;
      out_wait  <= $urandom_range(1, 0);
      @(posedge clk);
      if (!rst_n || !(out_valid && out_ready)) continue;
      emitted++;
      if (expected.size() == 0) begin
        fail($sformatf("element %h not expected", out_elem));
        continue;
      end
      want = expected.pop_front();
      check(out_elem === want, $sformatf(
            "element %0d\n    got      input %0d time %07h kind %0d\n    expected input %0d time %07h kind %0d",
            emitted,
            input_of(
                out_elem
            ),
            time_of(
                out_elem
            ),
            out_elem[AO_EL_KIND_LSB+:2],
            input_of(
                want
            ),
            time_of(
                want
            ),
            want[AO_EL_KIND_LSB+:2]
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_elem
  ))
  else fail("element withdrawn or changed before out_ready");

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {side_ready, out_valid, out_quiet, side_late, node_idle}
  ))
  else fail("handshake or status output unknown");

  no_late_a :
  assert property (@(posedge clk) disable iff (!rst_n) side_mark == '0 |-> side_late == '0)
  else fail("late drop without a quiet mark");

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int waited;

    void'($urandom(SEED));
    node_unseed    = 1'b0;
    side_valid     = '0;
    side_elem[0]   = '0;
    side_elem[1]   = '0;
    side_quiet     = '0;
    side_mark      = '0;
    floor_in_valid = 1'b0;
    floor_in_key   = '0;
    out_ready      = 1'b0;
    out_wait       = 1'b0;
    emitted        = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive(0);
      drive(1);
      collect();
    join_none

    for (int phase = 0; phase < PHASES; phase++) begin
      gap_pct[0] = $urandom_range(70, 0);
      gap_pct[1] = $urandom_range(70, 0);
      stall_pct  = $urandom_range(70, 0);
      $display("phase %0d: gaps %0d%% and %0d%%, stalls %0d%%", phase, gap_pct[0], gap_pct[1],
               stall_pct);
      make_phase(ELEMENTS / PHASES);

      // Each side goes quiet once its own stream is taken, as an input that
      // timed out would, which lets the other side's last heads pass. The
      // next phase starts from an unseeded node.
      waited = 0;
      while (expected.size() != 0 && waited < DRAIN_LIMIT) begin
        @(posedge clk);
        for (int s = 0; s < 2; s++)
        if (feed[s].size() == 0 && !side_valid[s]) side_quiet[s] <= 1'b1;
        waited++;
      end
      check(expected.size() == 0, $sformatf(
            "phase %0d: %0d elements never came out, %0d and %0d left to feed",
            phase,
            expected.size(),
            feed[0].size(),
            feed[1].size()
            ));
      repeat (8) @(posedge clk);
      check(node_idle && out_quiet, $sformatf(
            "phase %0d: node idle %b quiet %b after both sides went quiet",
            phase,
            node_idle,
            out_quiet
            ));
      expected.delete();
      node_unseed <= 1'b1;
      @(posedge clk);
      node_unseed <= 1'b0;
      side_quiet  <= 2'b00;
      @(posedge clk);
    end

    $display("%0d elements merged", emitted);
    finish_test("tb_sorter_merge_node");
  end

endmodule
