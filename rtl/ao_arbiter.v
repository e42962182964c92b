// =============================================================================
// ao_arbiter.v : per-lane bank queues and iterative matching
// =============================================================================
module ao_arbiter #(
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer MATCH_ITER  = 2,
    parameter integer PAYLOAD_W   = 37,
    // The payload is opaque here, the address width is kept for the instances
    /* verilator lint_off UNUSEDPARAM */
    parameter integer BANK_AW     = 10,
    /* verilator lint_on UNUSEDPARAM */
    // Derived, keep the defaults
    parameter integer PORTS       = 4,
    parameter integer LANE_W      = (LANES > 1) ? $clog2(LANES) : 1,
    parameter integer BANK_W      = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    clk,
    rst_n,
    push_valid,
    push_bank,
    push_payload,
    arb_full,
    arb_bank_valid,
    arb_bank_lane,
    arb_bank_payload,
    arb_idle
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [LANES*PORTS-1:0] push_valid;
  input wire [LANES*PORTS*BANK_W-1:0] push_bank;
  input wire [LANES*PORTS*PAYLOAD_W-1:0] push_payload;
  output reg [LANES*BANKS-1:0] arb_full;
  output reg [BANKS-1:0] arb_bank_valid;
  output reg [BANKS*LANE_W-1:0] arb_bank_lane;
  output reg [BANKS*PAYLOAD_W-1:0] arb_bank_payload;
  output reg arb_idle;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer QUEUES = LANES * BANKS;
  localparam integer CLASS_BANKS = BANKS / PORTS;
  localparam integer CLASS_W = (CLASS_BANKS > 1) ? $clog2(CLASS_BANKS) : 1;
  localparam integer PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam integer COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer PORT_COUNT = LANES * PORTS;

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = QUEUE_DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_LAST = QUEUE_DEPTH[PTR_W-1:0] - PTR_ONE;
  localparam [LANES-1:0] LANE_ONE = 1;
  localparam [CLASS_BANKS-1:0] CLASS_ONE = 1;

  // ---------------------------------------------------------------------------
  // Rotating pick and pointer helpers
  // ---------------------------------------------------------------------------
  function [LANES-1:0] pick_lane;
    input [LANES-1:0] request;
    input [LANE_W-1:0] pointer;
    reg [LANES-1:0] upper;
    begin
      upper = request & ~((LANE_ONE << pointer) - LANE_ONE);
      if (|upper) pick_lane = upper & (~upper + LANE_ONE);
      else pick_lane = request & (~request + LANE_ONE);
    end
  endfunction

  function [CLASS_BANKS-1:0] pick_bank;
    input [CLASS_BANKS-1:0] request;
    input [CLASS_W-1:0] pointer;
    reg [CLASS_BANKS-1:0] upper;
    begin
      upper = request & ~((CLASS_ONE << pointer) - CLASS_ONE);
      if (|upper) pick_bank = upper & (~upper + CLASS_ONE);
      else pick_bank = request & (~request + CLASS_ONE);
    end
  endfunction

  function [LANE_W-1:0] lane_after;
    input [LANES-1:0] onehot;
    integer i;
    begin
      lane_after = {LANE_W{1'b0}};
      for (i = 0; i < LANES - 1; i = i + 1) begin
        if (onehot[i]) lane_after = lane_after | (i[LANE_W-1:0] + 1'b1);
      end
    end
  endfunction

  function [CLASS_W-1:0] bank_after;
    input [CLASS_BANKS-1:0] onehot;
    integer i;
    begin
      bank_after = {CLASS_W{1'b0}};
      for (i = 0; i < CLASS_BANKS - 1; i = i + 1) begin
        if (onehot[i]) bank_after = bank_after | (i[CLASS_W-1:0] + 1'b1);
      end
    end
  endfunction

  function [LANE_W-1:0] lane_index;
    input [LANES-1:0] onehot;
    integer i;
    begin
      lane_index = {LANE_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        if (onehot[i]) lane_index = lane_index | i[LANE_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  reg  [  QUEUES*COUNT_W-1:0] arb_count;
  reg  [    QUEUES*PTR_W-1:0] arb_rd_ptr;
  reg  [    QUEUES*PTR_W-1:0] arb_wr_ptr;
  reg  [          QUEUES-1:0] arb_request;
  wire [          QUEUES-1:0] arb_push;
  wire [          QUEUES-1:0] arb_match;
  wire [          QUEUES-1:0] arb_request_next;
  wire [          QUEUES-1:0] arb_full_next;
  wire [QUEUES*PAYLOAD_W-1:0] arb_head;

  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      localparam integer LANE = q / BANKS;
      localparam integer BANK = q % BANKS;
      localparam [BANK_W-1:0] BANK_ID = BANK[BANK_W-1:0];

      wire [    PORTS-1:0] push_hit;
      reg  [PAYLOAD_W-1:0] push_data;
      reg  [PAYLOAD_W-1:0] store                                 [0:QUEUE_DEPTH-1];
      reg  [  COUNT_W-1:0] count_next;
      wire [  COUNT_W-1:0] count = arb_count[q*COUNT_W+:COUNT_W];
      wire [    PTR_W-1:0] rd_ptr = arb_rd_ptr[q*PTR_W+:PTR_W];
      wire [    PTR_W-1:0] wr_ptr = arb_wr_ptr[q*PTR_W+:PTR_W];

      // Push select
      genvar k;
      for (k = 0; k < PORTS; k = k + 1) begin : g_hit
        assign push_hit[k] = push_valid[LANE*PORTS+k]
            & (push_bank[(LANE*PORTS+k)*BANK_W+:BANK_W] == BANK_ID);
      end

      integer s;
      always @* begin
        push_data = {PAYLOAD_W{1'b0}};
        for (s = 0; s < PORTS; s = s + 1) begin
          push_data = push_data
              | ({PAYLOAD_W{push_hit[s]}} & push_payload[(LANE*PORTS+s)*PAYLOAD_W+:PAYLOAD_W]);
        end
      end

      assign arb_push[q] = |push_hit;

      // Storage
      always @(posedge clk) begin
        if (arb_push[q]) store[wr_ptr] <= push_data;
      end

      assign arb_head[q*PAYLOAD_W+:PAYLOAD_W] = store[rd_ptr];

      // Occupancy
      always @* begin
        case ({
          arb_push[q], arb_match[q]
        })
          2'b10:   count_next = count + COUNT_ONE;
          2'b01:   count_next = count - COUNT_ONE;
          default: count_next = count;
        endcase
      end

      assign arb_request_next[q] = (count_next != {COUNT_W{1'b0}});
      assign arb_full_next[q]    = (count_next == COUNT_FULL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_count[q*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          arb_rd_ptr[q*PTR_W+:PTR_W]    <= {PTR_W{1'b0}};
          arb_wr_ptr[q*PTR_W+:PTR_W]    <= {PTR_W{1'b0}};
          arb_request[q]                <= 1'b0;
          arb_full[q]                   <= 1'b0;
        end else begin
          arb_count[q*COUNT_W+:COUNT_W] <= count_next;
          arb_request[q]                <= arb_request_next[q];
          arb_full[q]                   <= arb_full_next[q];
          if (arb_match[q]) begin
            arb_rd_ptr[q*PTR_W+:PTR_W] <= (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + PTR_ONE;
          end
          if (arb_push[q]) begin
            arb_wr_ptr[q*PTR_W+:PTR_W] <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + PTR_ONE;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Request-grant-accept iterations
  // ---------------------------------------------------------------------------
  // Bank b belongs to class b mod PORTS and is entry b / PORTS of its class.
  reg  [                     BANKS*LANE_W-1:0] arb_grant_ptr;
  reg  [               PORT_COUNT*CLASS_W-1:0] arb_accept_ptr;
  // Split for the simulator, which otherwise sees the iterations as a loop
  wire [             (MATCH_ITER+1)*BANKS-1:0] arb_bank_free  /* verilator split_var */;
  wire [        (MATCH_ITER+1)*PORT_COUNT-1:0] arb_port_free  /* verilator split_var */;
  wire [           MATCH_ITER*BANKS*LANES-1:0] arb_grant  /* verilator split_var */;
  wire [MATCH_ITER*PORT_COUNT*CLASS_BANKS-1:0] arb_accept  /* verilator split_var */;
  wire [                MATCH_ITER*QUEUES-1:0] arb_iter_match  /* verilator split_var */;

  assign arb_bank_free[BANKS-1:0]      = {BANKS{1'b1}};
  assign arb_port_free[PORT_COUNT-1:0] = {PORT_COUNT{1'b1}};

  genvar it;
  genvar b;
  genvar p;
  genvar l;
  genvar j;
  generate
    for (it = 0; it < MATCH_ITER; it = it + 1) begin : g_iter

      // Grant
      for (b = 0; b < BANKS; b = b + 1) begin : g_grant
        wire [LANES-1:0] request;
        for (l = 0; l < LANES; l = l + 1) begin : g_request
          assign request[l] = arb_request[l*BANKS+b] & arb_bank_free[it*BANKS+b]
              & arb_port_free[it*PORT_COUNT+l*PORTS+(b%PORTS)];
        end
        assign arb_grant[(it*BANKS+b)*LANES+:LANES] = pick_lane(
            request, arb_grant_ptr[b*LANE_W+:LANE_W]
        );
      end

      // Accept
      for (p = 0; p < PORT_COUNT; p = p + 1) begin : g_accept
        wire [CLASS_BANKS-1:0] offer;
        for (j = 0; j < CLASS_BANKS; j = j + 1) begin : g_offer
          assign offer[j] = arb_grant[(it*BANKS+(p%PORTS)+PORTS*j)*LANES+(p/PORTS)];
          assign arb_iter_match[it*QUEUES+(p/PORTS)*BANKS+(p%PORTS)+PORTS*j] =
              arb_accept[(it*PORT_COUNT+p)*CLASS_BANKS+j];
        end
        assign arb_accept[(it*PORT_COUNT+p)*CLASS_BANKS+:CLASS_BANKS] = pick_bank(
            offer, arb_accept_ptr[p*CLASS_W+:CLASS_W]
        );
        assign arb_port_free[(it+1)*PORT_COUNT+p] = arb_port_free[it*PORT_COUNT+p]
            & ~|arb_accept[(it*PORT_COUNT+p)*CLASS_BANKS+:CLASS_BANKS];
      end

      // Drop matched banks
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank_free
        wire [LANES-1:0] taken;
        for (l = 0; l < LANES; l = l + 1) begin : g_taken
          assign taken[l] = arb_iter_match[it*QUEUES+l*BANKS+b];
        end
        assign arb_bank_free[(it+1)*BANKS+b] = arb_bank_free[it*BANKS+b] & ~|taken;
      end
    end
  endgenerate

  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_match
      wire [MATCH_ITER-1:0] hits;
      for (it = 0; it < MATCH_ITER; it = it + 1) begin : g_hits
        assign hits[it] = arb_iter_match[it*QUEUES+q];
      end
      assign arb_match[q] = |hits;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pointer update on first-iteration accepts
  // ---------------------------------------------------------------------------
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_grant_ptr
      wire [LANES-1:0] first;
      for (l = 0; l < LANES; l = l + 1) begin : g_first
        assign first[l] = arb_iter_match[l*BANKS+b];
      end

      // Called outside the clocked block, where function locals would become flops
      wire [LANE_W-1:0] pointer_next = lane_after(first);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_grant_ptr[b*LANE_W+:LANE_W] <= {LANE_W{1'b0}};
        end else if (|first) begin
          arb_grant_ptr[b*LANE_W+:LANE_W] <= pointer_next;
        end
      end
    end

    for (p = 0; p < PORT_COUNT; p = p + 1) begin : g_accept_ptr
      wire [CLASS_BANKS-1:0] first = arb_accept[p*CLASS_BANKS+:CLASS_BANKS];
      wire [    CLASS_W-1:0] pointer_next = bank_after(first);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_accept_ptr[p*CLASS_W+:CLASS_W] <= {CLASS_W{1'b0}};
        end else if (|first) begin
          arb_accept_ptr[p*CLASS_W+:CLASS_W] <= pointer_next;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  reg     [          BANKS-1:0] arb_valid_next;
  reg     [   BANKS*LANE_W-1:0] arb_lane_next;
  reg     [BANKS*PAYLOAD_W-1:0] arb_payload_next;
  reg     [          LANES-1:0] arb_winner;
  integer                       ob;
  integer                       ol;

  always @* begin
    arb_valid_next   = {BANKS{1'b0}};
    arb_lane_next    = {(BANKS * LANE_W) {1'b0}};
    arb_payload_next = {(BANKS * PAYLOAD_W) {1'b0}};
    for (ob = 0; ob < BANKS; ob = ob + 1) begin
      for (ol = 0; ol < LANES; ol = ol + 1) begin
        arb_winner[ol] = arb_match[ol*BANKS+ob];
        arb_payload_next[ob*PAYLOAD_W+:PAYLOAD_W] = arb_payload_next[ob*PAYLOAD_W+:PAYLOAD_W]
            | ({PAYLOAD_W{arb_winner[ol]}} & arb_head[(ol*BANKS+ob)*PAYLOAD_W+:PAYLOAD_W]);
      end
      arb_valid_next[ob] = |arb_winner;
      arb_lane_next[ob*LANE_W+:LANE_W] = lane_index(arb_winner);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_bank_valid <= {BANKS{1'b0}};
      arb_bank_lane  <= {(BANKS * LANE_W) {1'b0}};
      arb_idle       <= 1'b1;
    end else begin
      arb_bank_valid <= arb_valid_next;
      arb_bank_lane  <= arb_lane_next;
      arb_idle       <= ~|arb_request_next & ~|arb_valid_next;
    end
  end

  // Loaded every cycle, so it is zero where no bank is matched
  always @(posedge clk) begin
    arb_bank_payload <= arb_payload_next;
  end

endmodule
