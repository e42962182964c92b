// =============================================================================
// ao_arbiter_checker.sv : bank arbiter queue and matching assertions
// =============================================================================
module ao_arbiter_checker #(
    parameter int LANES       = 4,
    parameter int BANKS       = 16,
    parameter int QUEUE_DEPTH = 4,
    parameter int PAYLOAD_W   = 37,
    parameter int PORTS       = 4,
    parameter int LANE_W      = (LANES > 1) ? $clog2(LANES) : 1,
    parameter int BANK_W      = (BANKS > 1) ? $clog2(BANKS) : 1,
    parameter int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [          LANES*PORTS-1:0] push_valid,
    input logic [   LANES*PORTS*BANK_W-1:0] push_bank,
    input logic [LANES*PORTS*PAYLOAD_W-1:0] push_payload,
    input logic [          LANES*BANKS-1:0] arb_full,
    input logic [                BANKS-1:0] arb_bank_valid,
    input logic [         BANKS*LANE_W-1:0] arb_bank_lane,
    input logic [      BANKS*PAYLOAD_W-1:0] arb_bank_payload,
    input logic                             arb_idle,
    input logic [  LANES*BANKS*COUNT_W-1:0] arb_count,
    input logic [          LANES*BANKS-1:0] arb_request,
    input logic [          LANES*BANKS-1:0] arb_match
);

  // ---------------------------------------------------------------------------
  // Wait bound
  // ---------------------------------------------------------------------------
  // A queue head that keeps requesting is popped within HEAD_BOUND matching
  // cycles, counting the cycle of its pop. With N lanes and M banks in a
  // class, N + M - 1 + (M - 1)(N - 1)(N + 2) / 2.
  localparam int CLASS_BANKS = BANKS / PORTS;
  localparam int HEAD_BOUND = (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2
      + LANES + CLASS_BANKS - 1;
  localparam int WAIT_W = $clog2(HEAD_BOUND + 2);

  // An entry waits behind at most QUEUE_DEPTH - 1 heads
  localparam int ENTRY_BOUND = QUEUE_DEPTH * HEAD_BOUND;
  localparam int AGE_W = $clog2(ENTRY_BOUND + 2);

  // ---------------------------------------------------------------------------
  // Registered view
  // ---------------------------------------------------------------------------
  // Every property reads flops only. Combinational inputs are registered here
  // first, because the simulators disagree on the sampled value of a net that
  // the clock edge changes.
  logic [LANES*BANKS-1:0] match_q;
  logic [LANES*BANKS-1:0] full_q;
  logic [LANES*BANKS-1:0] request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q   <= '0;
      full_q    <= '0;
      request_q <= '0;
    end else begin
      match_q   <= arb_match;
      full_q    <= arb_full;
      request_q <= arb_request;
    end
  end

  // ---------------------------------------------------------------------------
  // Per queue
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < LANES * BANKS; q++) begin : g_queue
    localparam int LANE = q / BANKS;
    localparam int BANK = q % BANKS;

    logic [  PORTS-1:0] hit;
    logic [  PORTS-1:0] hit_q;
    logic [COUNT_W-1:0] count_expected;
    logic [ WAIT_W-1:0] head_wait;

    for (genvar k = 0; k < PORTS; k++) begin : g_hit
      assign hit[k] = push_valid[LANE*PORTS+k]
          && (push_bank[(LANE*PORTS+k)*BANK_W+:BANK_W] == BANK_W'(BANK));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_q          <= '0;
        count_expected <= '0;
        head_wait      <= '0;
      end else begin
        hit_q          <= hit;
        count_expected <= arb_count[q*COUNT_W+:COUNT_W] + COUNT_W'(|hit) - COUNT_W'(arb_match[q]);
        if (!arb_request[q] || arb_match[q]) head_wait <= '0;
        else if (head_wait != '1) head_wait <= head_wait + 1'b1;
      end
    end

    a_one_push_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_q));

    a_push_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) |hit_q |-> !full_q[q]);

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_count[q*COUNT_W+:COUNT_W] <= COUNT_W'(QUEUE_DEPTH));

    a_full_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_full[q] == (arb_count[q*COUNT_W+:COUNT_W] == COUNT_W'(QUEUE_DEPTH)));

    a_request_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_request[q] == (arb_count[q*COUNT_W+:COUNT_W] != '0));

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_count[q*COUNT_W+:COUNT_W] == count_expected);

    a_pop_requested :
    assert property (@(posedge clk) disable iff (!rst_n) match_q[q] |-> request_q[q]);

    a_pop_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        match_q[q] |-> arb_bank_valid[BANK]
        && (arb_bank_lane[BANK*LANE_W+:LANE_W] == LANE_W'(LANE)));

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_request[q] |-> head_wait < WAIT_W'(HEAD_BOUND));
  end

  // ---------------------------------------------------------------------------
  // Matching
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [LANES-1:0] taken;
    for (genvar l = 0; l < LANES; l++) begin : g_taken
      assign taken[l] = match_q[l*BANKS+b];
    end

    a_bank_one_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

    a_bank_output :
    assert property (@(posedge clk) disable iff (!rst_n) arb_bank_valid[b] == (|taken));
  end

  for (genvar p = 0; p < LANES * PORTS; p++) begin : g_port
    localparam int LANE = p / PORTS;
    localparam int CLASS = p % PORTS;

    logic [CLASS_BANKS-1:0] taken;
    for (genvar j = 0; j < CLASS_BANKS; j++) begin : g_taken
      assign taken[j] = match_q[LANE*BANKS+CLASS+PORTS*j];
    end

    a_port_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));
  end

  // ---------------------------------------------------------------------------
  // Entry model per queue
  // ---------------------------------------------------------------------------
  // Each queue is mirrored with the age and payload of every entry, head at
  // index 0. The head must leave with its own payload, and no entry may wait
  // ENTRY_BOUND cycles.
  for (genvar q = 0; q < LANES * BANKS; q++) begin : g_entry
    localparam int LANE = q / BANKS;
    localparam int BANK = q % BANKS;

    logic                 push;
    logic [PAYLOAD_W-1:0] push_data;
    logic [  COUNT_W-1:0] fill;
    logic [    AGE_W-1:0] age           [QUEUE_DEPTH];
    logic [PAYLOAD_W-1:0] payload       [QUEUE_DEPTH];
    logic [PAYLOAD_W-1:0] popped_payload;

    always_comb begin
      push      = 1'b0;
      push_data = '0;
      for (int k = 0; k < PORTS; k++) begin
        if (push_valid[LANE*PORTS+k]
            && push_bank[(LANE*PORTS+k)*BANK_W+:BANK_W] == BANK_W'(BANK)) begin
          push      = 1'b1;
          push_data = push_data | push_payload[(LANE*PORTS+k)*PAYLOAD_W+:PAYLOAD_W];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill <= '0;
        for (int i = 0; i < QUEUE_DEPTH; i++) age[i] <= '0;
      end else begin
        automatic logic pop = arb_match[q] && fill != '0;
        automatic int slot = int'(fill) - int'(pop);

        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          automatic int from = i + int'(pop);
          if (from < QUEUE_DEPTH) begin
            age[i] <= (age[from] == '1) ? age[from] : age[from] + 1'b1;
          end
        end
        if (push && slot < QUEUE_DEPTH) age[slot] <= '0;
        fill <= fill + COUNT_W'(push) - COUNT_W'(pop);
      end
    end

    always_ff @(posedge clk) begin
      automatic logic pop = arb_match[q] && fill != '0;
      automatic int slot = int'(fill) - int'(pop);

      if (arb_match[q]) popped_payload <= payload[0];
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (pop && i + 1 < QUEUE_DEPTH) payload[i] <= payload[i+1];
      end
      if (push && slot < QUEUE_DEPTH) payload[slot] <= push_data;
    end

    a_entry_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill != '0 |-> age[0] < AGE_W'(ENTRY_BOUND));

    a_entry_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        match_q[q] |-> arb_bank_payload[BANK*PAYLOAD_W+:PAYLOAD_W] == popped_payload);
  end

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_idle == (!(|arb_request) && !(|arb_bank_valid)));

endmodule

bind ao_arbiter ao_arbiter_checker #(
    .LANES      (LANES),
    .BANKS      (BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .PAYLOAD_W  (PAYLOAD_W),
    .PORTS      (PORTS),
    .LANE_W     (LANE_W),
    .BANK_W     (BANK_W)
) u_arbiter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .push_valid      (push_valid),
    .push_bank       (push_bank),
    .push_payload    (push_payload),
    .arb_full        (arb_full),
    .arb_bank_valid  (arb_bank_valid),
    .arb_bank_lane   (arb_bank_lane),
    .arb_bank_payload(arb_bank_payload),
    .arb_idle        (arb_idle),
    .arb_count       (arb_count),
    .arb_request     (arb_request),
    .arb_match       (arb_match)
);
