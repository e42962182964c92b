// =============================================================================
// ao_sorter_merge_node.v : two-way merge node with side FIFOs
// =============================================================================
module ao_sorter_merge_node #(
    parameter integer LEAF   = 0,
    parameter integer DEPTH  = 3,
    parameter integer SETTLE = 0
) (
    clk,
    rst_n,
    node_unseed,
    side_valid,
    side_ready,
    side_elem,
    side_quiet,
    side_mark,
    side_wait,
    side_late,
    floor_in_valid,
    floor_in_key,
    floor_out_valid,
    floor_out_key,
    out_valid,
    out_ready,
    out_elem,
    out_quiet,
    out_wait,
    node_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer TIME_W = AO_SO_TIME_W;
  localparam integer KEY_W = TIME_W + AO_SO_INPUT_W;
  localparam integer BODY_DEPTH = DEPTH - 1;
  localparam integer BODY_PTR_W = $clog2(BODY_DEPTH);
  localparam integer BODY_COUNT_W = $clog2(BODY_DEPTH + 1);
  localparam integer SETTLE_W = (SETTLE > 1) ? $clog2(SETTLE + 1) : 1;
  localparam [BODY_COUNT_W-1:0] BODY_FULL = BODY_DEPTH[BODY_COUNT_W-1:0];
  localparam [SETTLE_W-1:0] SETTLE_LOAD = SETTLE[SETTLE_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire node_unseed;

  input wire [1:0] side_valid;
  output wire [1:0] side_ready;
  input wire [2*AO_ME_W-1:0] side_elem;
  input wire [1:0] side_quiet;
  input wire [1:0] side_mark;
  output wire [1:0] side_wait;
  output wire [1:0] side_late;

  input wire floor_in_valid;
  input wire [KEY_W-1:0] floor_in_key;
  output reg floor_out_valid;
  output reg [KEY_W-1:0] floor_out_key;

  output wire out_valid;
  input wire out_ready;
  output wire [AO_ME_W-1:0] out_elem;
  output wire out_quiet;
  input wire out_wait;
  output wire node_idle;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    // The body behind the head holds a power of two entries
    if ((DEPTH != 3) && (DEPTH != 5) && (DEPTH != 9)) begin : g_bad_depth
      ao_sorter_merge_node_depth_must_be_3_5_or_9 u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Key order
  // ---------------------------------------------------------------------------
  function [KEY_W-1:0] key_of;
    input [AO_ME_W-1:0] elem;
    begin
      key_of = {elem[AO_EL_TIME_LSB+:TIME_W], elem[AO_ME_INPUT_LSB+:AO_SO_INPUT_W]};
    end
  endfunction

  // Time a strictly earlier than time b, modulo 2^27
  function earlier;
    input [TIME_W-1:0] time_a;
    input [TIME_W-1:0] time_b;
    reg [TIME_W-1:0] difference;
    begin
      difference = time_a - time_b;
      earlier = difference[TIME_W-1];
    end
  endfunction

  // Key a strictly below key b. Times lie within 2^26 of each other, so the
  // key difference fits 30 bits and one subtraction gives the order, tie of
  // times included.
  function below;
    input [KEY_W-1:0] key_a;
    input [KEY_W-1:0] key_b;
    reg [KEY_W-1:0] difference;
    begin
      difference = key_a - key_b;
      below = difference[KEY_W-1];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Side FIFOs: registered head and a body behind it
  // ---------------------------------------------------------------------------
  reg [1:0] nd_head_valid;
  reg [AO_ME_W-1:0] nd_head[0:1];
  reg [BODY_COUNT_W-1:0] nd_body_count[0:1];

  wire [1:0] nd_push;
  wire [1:0] nd_pop;
  wire [TIME_W-1:0] nd_head_time[0:1];
  wire [KEY_W-1:0] nd_head_key[0:1];
  wire [1:0] nd_head_single;

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      reg [AO_ME_W-1:0] body_mem[0:BODY_DEPTH-1];
      reg [BODY_PTR_W-1:0] body_wr_ptr;
      reg [BODY_PTR_W-1:0] body_rd_ptr;

      wire [AO_ME_W-1:0] push_elem = side_elem[side*AO_ME_W+:AO_ME_W];
      wire body_empty = nd_body_count[side] == {BODY_COUNT_W{1'b0}};
      wire to_head = nd_push[side] & (~nd_head_valid[side] | (nd_pop[side] & body_empty));
      wire to_body = nd_push[side] & ~to_head;
      wire from_body = nd_pop[side] & ~body_empty;

      assign side_ready[side] = ~nd_head_valid[side] | (nd_body_count[side] != BODY_FULL);
      assign nd_push[side] = side_valid[side] & side_ready[side];
      assign nd_head_time[side] = nd_head[side][AO_EL_TIME_LSB+:TIME_W];
      assign nd_head_key[side] = key_of(nd_head[side]);
      assign nd_head_single[side] = nd_head[side][AO_EL_KIND_LSB+:2] == AO_EL_KIND_SINGLE;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nd_head_valid[side] <= 1'b0;
          nd_body_count[side] <= {BODY_COUNT_W{1'b0}};
          body_wr_ptr <= {BODY_PTR_W{1'b0}};
          body_rd_ptr <= {BODY_PTR_W{1'b0}};
        end else begin
          if (to_head) begin
            nd_head_valid[side] <= 1'b1;
          end else if (nd_pop[side] && body_empty) begin
            nd_head_valid[side] <= 1'b0;
          end
          if (to_body) begin
            body_wr_ptr <= body_wr_ptr + 1'b1;
          end
          if (from_body) begin
            body_rd_ptr <= body_rd_ptr + 1'b1;
          end
          if (to_body && !from_body) begin
            nd_body_count[side] <= nd_body_count[side] + 1'b1;
          end else if (from_body && !to_body) begin
            nd_body_count[side] <= nd_body_count[side] - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (to_head) begin
          nd_head[side] <= push_elem;
        end else if (from_body) begin
          nd_head[side] <= body_mem[body_rd_ptr];
        end
        if (to_body) begin
          body_mem[body_wr_ptr] <= push_elem;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Node state: last time taken per side, last key emitted, floor
  // ---------------------------------------------------------------------------
  reg [1:0] nd_taken_valid;
  reg [TIME_W-1:0] nd_taken_time[0:1];
  reg nd_own_valid;
  reg [KEY_W-1:0] nd_own_key;

  // ---------------------------------------------------------------------------
  // Late check at the leaf
  // ---------------------------------------------------------------------------
  // A leaf side holds its head for SETTLE cycles after its input was quiet,
  // so that the floor of every node above has taken in the last quiet pass
  // before the head is judged.
  wire [1:0] nd_settled;
  wire [1:0] nd_late;

  generate
    if (LEAF != 0) begin : g_leaf
      for (side = 0; side < 2; side = side + 1) begin : g_check
        if (SETTLE > 0) begin : g_settle
          reg [SETTLE_W-1:0] settle_count;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              settle_count <= {SETTLE_W{1'b0}};
            end else if (side_mark[side]) begin
              settle_count <= SETTLE_LOAD;
            end else if (settle_count != {SETTLE_W{1'b0}}) begin
              settle_count <= settle_count - 1'b1;
            end
          end

          assign nd_settled[side] = settle_count == {SETTLE_W{1'b0}};
        end else begin : g_no_settle
          assign nd_settled[side] = 1'b1;
        end

        assign nd_late[side] = nd_head_valid[side] & nd_settled[side] & ((nd_own_valid & below(
            nd_head_key[side], nd_own_key
        )) | (floor_in_valid & below(
            nd_head_key[side], floor_in_key
        )));
      end
    end else begin : g_inner
      assign nd_settled = 2'b11;
      assign nd_late = 2'b00;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  wire [1:0] nd_eligible;
  wire [1:0] nd_quiet_empty;
  wire nd_right_earlier;
  wire nd_left_passes;
  wire nd_right_passes;
  wire [1:0] nd_pick;
  wire nd_emit;
  wire [AO_ME_W-1:0] nd_emit_elem;

  assign nd_eligible = nd_head_valid & nd_settled & ~nd_late;
  assign nd_quiet_empty = ~nd_head_valid & side_quiet;

  // Equal times go to the left side, whose inputs have the lower indices
  assign nd_right_earlier = earlier(nd_head_time[1], nd_head_time[0]);

  // The left head passes an empty right side up to its last time, and the
  // right head passes an empty left side only when strictly earlier
  assign nd_left_passes = nd_quiet_empty[1] | (nd_taken_valid[1] & ~earlier(
      nd_taken_time[1], nd_head_time[0]
  ));
  assign nd_right_passes = nd_quiet_empty[0] | (nd_taken_valid[0] & earlier(
      nd_head_time[1], nd_taken_time[0]
  ));

  assign nd_pick[0] = nd_eligible[0] & (nd_eligible[1] ? ~nd_right_earlier : nd_left_passes);
  assign nd_pick[1] = nd_eligible[1] & (nd_eligible[0] ? nd_right_earlier : nd_right_passes);
  assign nd_emit = (nd_pick[0] | nd_pick[1]) & out_ready;
  assign nd_emit_elem = nd_pick[1] ? nd_head[1] : nd_head[0];

  assign nd_pop[0] = (nd_emit & nd_pick[0]) | nd_late[0];
  assign nd_pop[1] = (nd_emit & nd_pick[1]) | nd_late[1];

  assign out_valid = nd_emit;
  assign out_elem = nd_emit_elem;
  assign out_quiet = &nd_quiet_empty;
  assign node_idle = ~|nd_head_valid;
  assign side_late = nd_late & nd_head_single;

  // ---------------------------------------------------------------------------
  // Last time taken from each side
  // ---------------------------------------------------------------------------
  // A head passed over a quiet side also counts as taken from it, because
  // anything that side sends below it later is dropped as late. This keeps
  // the time of a long quiet side close to the merged stream.
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_taken
      wire take_own = nd_emit & nd_pick[side];
      wire take_quiet = nd_emit & nd_quiet_empty[side];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nd_taken_valid[side] <= 1'b0;
          nd_taken_time[side]  <= {TIME_W{1'b0}};
        end else if (node_unseed) begin
          nd_taken_valid[side] <= 1'b0;
        end else if (take_own || take_quiet) begin
          nd_taken_valid[side] <= 1'b1;
          nd_taken_time[side]  <= nd_emit_elem[AO_EL_TIME_LSB+:TIME_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Last key emitted and floor for the nodes below
  // ---------------------------------------------------------------------------
  // The own key follows the floor between emissions, so it never falls
  // behind the merged stream by more than the tree depth.
  wire nd_floor_ahead;
  wire nd_parent_ahead;

  assign nd_floor_ahead  = floor_out_valid & (~nd_own_valid | below(nd_own_key, floor_out_key));
  assign nd_parent_ahead = floor_in_valid & (~nd_own_valid | below(nd_own_key, floor_in_key));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nd_own_valid <= 1'b0;
      nd_own_key   <= {KEY_W{1'b0}};
    end else if (node_unseed) begin
      nd_own_valid <= 1'b0;
    end else if (nd_emit) begin
      nd_own_valid <= 1'b1;
      nd_own_key   <= key_of(nd_emit_elem);
    end else if (nd_floor_ahead) begin
      nd_own_valid <= 1'b1;
      nd_own_key   <= floor_out_key;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_out_valid <= 1'b0;
      floor_out_key   <= {KEY_W{1'b0}};
    end else if (node_unseed) begin
      floor_out_valid <= 1'b0;
    end else begin
      floor_out_valid <= nd_own_valid | floor_in_valid;
      floor_out_key   <= nd_parent_ahead ? floor_in_key : nd_own_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Waits on empty sides
  // ---------------------------------------------------------------------------
  // A side is waited on when it is empty and not quiet and either the other
  // head cannot pass it, or the node is waited on and holds nothing else.
  wire [1:0] nd_blocked_by;

  assign nd_blocked_by[0] = nd_eligible[1] & ~nd_head_valid[0] & ~nd_right_passes;
  assign nd_blocked_by[1] = nd_eligible[0] & ~nd_head_valid[1] & ~nd_left_passes;

  assign side_wait[0] = ~nd_head_valid[0] & ~side_quiet[0] &
      (nd_blocked_by[0] | (out_wait & ~nd_head_valid[1]));
  assign side_wait[1] = ~nd_head_valid[1] & ~side_quiet[1] &
      (nd_blocked_by[1] | (out_wait & ~nd_head_valid[0]));

endmodule
