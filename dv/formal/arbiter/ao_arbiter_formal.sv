// =============================================================================
// ao_arbiter_formal.sv : bank arbiter matching and wait-bound proof
// =============================================================================
`include "ao_size_formal.vh"

module ao_arbiter_formal #(
    parameter int LANES          = CFG_LANES,
    parameter int BANKS          = CFG_BANKS,
    parameter int QUEUE_DEPTH    = CFG_QUEUE_DEPTH,
    parameter int MATCH_ITER     = CFG_MATCH_ITER,
    parameter int PAYLOAD_W      = 3,
    parameter int PORTS          = 4,
    parameter int LANE_W         = (LANES > 1) ? $clog2(LANES) : 1,
    parameter int BANK_W         = (BANKS > 1) ? $clog2(BANKS) : 1,
    parameter int QUEUE_SELECT_W = $clog2(LANES * BANKS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [          LANES*PORTS-1:0] push_valid,
    input logic [   LANES*PORTS*BANK_W-1:0] push_bank,
    input logic [LANES*PORTS*PAYLOAD_W-1:0] push_payload,
    input logic                             tag_pick,
    input logic [       QUEUE_SELECT_W-1:0] tag_select
);

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  // A head that keeps requesting is popped within HEAD_BOUND cycles, its pop
  // included, with N lanes and M banks per class (Design of a Scheduling
  // Mechanism for an ATM Switch, section 4.6.3, adapted to the bank classes).
  // An entry waits behind at most QUEUE_DEPTH - 1 heads.
  localparam int QUEUES = LANES * BANKS;
  localparam int CLASS_BANKS = BANKS / PORTS;
  localparam int HEAD_BOUND = LANES + CLASS_BANKS - 1
      + (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2;
  localparam int ENTRY_BOUND = QUEUE_DEPTH * HEAD_BOUND;
  localparam int WAIT_W = $clog2(ENTRY_BOUND + 2);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [    LANES*BANKS-1:0] arb_full;
  logic [          BANKS-1:0] arb_bank_valid;
  logic [   BANKS*LANE_W-1:0] arb_bank_lane;
  logic [BANKS*PAYLOAD_W-1:0] arb_bank_payload;
  logic                       arb_idle;

  ao_arbiter #(
      .LANES      (LANES),
      .BANKS      (BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MATCH_ITER (MATCH_ITER),
      .PAYLOAD_W  (PAYLOAD_W),
      .BANK_AW    (1)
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

  wire  [        QUEUES-1:0] match = u_dut.arb_match;
  wire  [        QUEUES-1:0] request = u_dut.arb_request;
  wire  [QUEUES*COUNT_W-1:0] count = u_dut.arb_count;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic                      started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire                         checking = started && rst_n;

  // ---------------------------------------------------------------------------
  // Pushes per queue
  // ---------------------------------------------------------------------------
  logic [          QUEUES-1:0] push;
  logic [QUEUES*PAYLOAD_W-1:0] push_data;

  always_comb begin
    push      = '0;
    push_data = '0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < PORTS; k++) begin
        if (push_valid[(q/BANKS)*PORTS+k]
            && push_bank[((q/BANKS)*PORTS+k)*BANK_W+:BANK_W] == BANK_W'(q % BANKS)) begin
          push[q] = 1'b1;
          push_data[q*PAYLOAD_W+:PAYLOAD_W] = push_payload[((q/BANKS)*PORTS+k)*PAYLOAD_W+:PAYLOAD_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane rules
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      automatic int hits = 0;
      for (int k = 0; k < PORTS; k++) begin
        hits += int'(push_valid[(q/BANKS)*PORTS+k]
            && push_bank[((q/BANKS)*PORTS+k)*BANK_W+:BANK_W] == BANK_W'(q % BANKS));
      end
      assume (hits <= 1);
      assume (!(push[q] && arb_full[q]));
    end
  end

  // ---------------------------------------------------------------------------
  // Matching
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      for (int b = 0; b < BANKS; b++) begin
        automatic int lanes_taken = 0;
        for (int l = 0; l < LANES; l++) lanes_taken += int'(match[l*BANKS+b]);
        assert (lanes_taken <= 1);
      end
      for (int p = 0; p < LANES * PORTS; p++) begin
        automatic int banks_taken = 0;
        for (int j = 0; j < CLASS_BANKS; j++) begin
          banks_taken += int'(match[(p/PORTS)*BANKS+(p%PORTS)+PORTS*j]);
        end
        assert (banks_taken <= 1);
      end
      for (int q = 0; q < QUEUES; q++) begin
        if (match[q]) assert (request[q] && count[q*COUNT_W+:COUNT_W] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matches reach the bank outputs
  // ---------------------------------------------------------------------------
  logic [QUEUES-1:0] match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) match_q <= '0;
    else match_q <= match;
  end

  always_comb begin
    if (checking) begin
      for (int b = 0; b < BANKS; b++) begin
        automatic logic taken = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (match_q[l*BANKS+b]) begin
            taken = 1'b1;
            assert (arb_bank_lane[b*LANE_W+:LANE_W] == LANE_W'(l));
          end
        end
        assert (arb_bank_valid[b] == taken);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue occupancy
  // ---------------------------------------------------------------------------
  logic [QUEUES*COUNT_W-1:0] occupancy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        occupancy[q*COUNT_W+:COUNT_W] <= occupancy[q*COUNT_W+:COUNT_W]
            + COUNT_W'(push[q]) - COUNT_W'(match[q]);
      end
    end
  end

  always_comb begin
    if (checking) begin
      for (int q = 0; q < QUEUES; q++) begin
        assert (count[q*COUNT_W+:COUNT_W] == occupancy[q*COUNT_W+:COUNT_W]);
        assert (occupancy[q*COUNT_W+:COUNT_W] <= COUNT_W'(QUEUE_DEPTH));
        assert (request[q] == (occupancy[q*COUNT_W+:COUNT_W] != '0));
        assert (arb_full[q] == (occupancy[q*COUNT_W+:COUNT_W] == COUNT_W'(QUEUE_DEPTH)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head wait
  // ---------------------------------------------------------------------------
  logic [QUEUES*WAIT_W-1:0] head_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (occupancy[q*COUNT_W+:COUNT_W] == '0 || match[q]) head_wait[q*WAIT_W+:WAIT_W] <= '0;
        else if (head_wait[q*WAIT_W+:WAIT_W] != '1)
          head_wait[q*WAIT_W+:WAIT_W] <= head_wait[q*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      for (int q = 0; q < QUEUES; q++) begin
        assert (head_wait[q*WAIT_W+:WAIT_W] < WAIT_W'(HEAD_BOUND));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One tagged entry
  // ---------------------------------------------------------------------------
  // The solver picks the queue and the push. The entry must leave in order,
  // with its own payload, within ENTRY_BOUND cycles. The queue is taken from
  // a free input in the first cycle and held, because this front end does
  // not read the anyconst attribute.
  logic [QUEUE_W-1:0] tag_queue;

  always_ff @(posedge clk) begin
    if (!started) tag_queue <= tag_select;
  end

  logic                 tag_live;
  logic [  COUNT_W-1:0] tag_ahead;
  logic [   WAIT_W-1:0] tag_wait;
  logic [PAYLOAD_W-1:0] tag_payload;
  logic                 tag_out;

  logic                 tag_match;
  logic                 tag_push;
  logic [  COUNT_W-1:0] tag_count;
  logic [   WAIT_W-1:0] tag_head_wait;
  logic [PAYLOAD_W-1:0] tag_push_data;
  logic                 tag_bank_valid;
  logic [   LANE_W-1:0] tag_bank_lane;
  logic [   LANE_W-1:0] tag_lane;
  logic [PAYLOAD_W-1:0] tag_bank_payload;

  // Selected by compare, not by index, to keep undefined bits out of the model
  always_comb begin
    tag_match        = 1'b0;
    tag_push         = 1'b0;
    tag_count        = '0;
    tag_head_wait    = '0;
    tag_push_data    = '0;
    tag_bank_valid   = 1'b0;
    tag_bank_lane    = '0;
    tag_bank_payload = '0;
    tag_lane         = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (tag_queue == QUEUE_W'(q)) begin
        tag_match        = match[q];
        tag_push         = push[q];
        tag_count        = occupancy[q*COUNT_W+:COUNT_W];
        tag_head_wait    = head_wait[q*WAIT_W+:WAIT_W];
        tag_push_data    = push_data[q*PAYLOAD_W+:PAYLOAD_W];
        tag_bank_valid   = arb_bank_valid[q%BANKS];
        tag_bank_lane    = arb_bank_lane[(q%BANKS)*LANE_W+:LANE_W];
        tag_bank_payload = arb_bank_payload[(q%BANKS)*PAYLOAD_W+:PAYLOAD_W];
        tag_lane         = LANE_W'(q / BANKS);
      end
    end
  end

  always_comb begin
    assume (int'(tag_queue) < QUEUES);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live    <= 1'b0;
      tag_ahead   <= '0;
      tag_wait    <= '0;
      tag_payload <= '0;
      tag_out     <= 1'b0;
    end else begin
      tag_out <= tag_live && tag_match && tag_ahead == '0;
      if (!tag_live) begin
        if (tag_pick && tag_push) begin
          tag_live    <= 1'b1;
          tag_ahead   <= tag_count - COUNT_W'(tag_match);
          tag_wait    <= '0;
          tag_payload <= tag_push_data;
        end
      end else if (tag_match && tag_ahead == '0) begin
        tag_live <= 1'b0;
      end else begin
        if (tag_match) tag_ahead <= tag_ahead - 1'b1;
        if (tag_wait != '1) tag_wait <= tag_wait + 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      if (tag_live) begin
        assert (tag_ahead < tag_count);
        assert (tag_wait < WAIT_W'(ENTRY_BOUND));
      end
      if (tag_out) begin
        assert (tag_bank_valid);
        assert (tag_bank_lane == tag_lane);
        assert (tag_bank_payload == tag_payload);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (tag_out && tag_wait >= WAIT_W'(LANES));
      cover (arb_full != '0 && arb_bank_valid == '1);
      cover (tag_head_wait == WAIT_W'(LANES - 1) && tag_match);
    end
  end

  // ---------------------------------------------------------------------------
  // Idle flag
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) assert (arb_idle == (request == '0 && arb_bank_valid == '0));
  end

endmodule
