// =============================================================================
// ao_sorter_merge.v : merge tree of the input streams
// =============================================================================
module ao_sorter_merge #(
    parameter integer INPUTS     = 4,
    parameter integer NODE_DEPTH = 3
) (
    clk,
    rst_n,
    cfg_flush,
    in_valid,
    in_ready,
    in_elem,
    in_quiet,
    in_idle,
    mg_wait,
    mg_late,
    mg_valid,
    mg_ready,
    mg_elem,
    mg_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Nodes are numbered as a heap from the root at 1. Child c = 2n + s of node
  // n on side s is node c below INPUTS and input c - INPUTS from there on, so
  // the left side always holds the lower input indices.
  localparam integer LEVELS = $clog2(INPUTS);
  localparam integer NODES = INPUTS - 1;
  localparam integer CHILDREN = 2 * INPUTS;
  localparam integer KEY_W = AO_SO_TIME_W + AO_SO_INPUT_W;
  localparam integer SETTLE = LEVELS - 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire cfg_flush;

  input wire [INPUTS-1:0] in_valid;
  output wire [INPUTS-1:0] in_ready;
  input wire [INPUTS*AO_EL_W-1:0] in_elem;
  input wire [INPUTS-1:0] in_quiet;
  input wire [INPUTS-1:0] in_idle;
  output reg [INPUTS-1:0] mg_wait;
  output reg [INPUTS-1:0] mg_late;

  output wire mg_valid;
  input wire mg_ready;
  output wire [AO_ME_W-1:0] mg_elem;
  output wire mg_idle;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    if ((INPUTS != 2) && (INPUTS != 4) && (INPUTS != 8)) begin : g_bad_inputs
      ao_sorter_merge_inputs_must_be_2_4_or_8 u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Flush drain and END
  // ---------------------------------------------------------------------------
  // Under FLUSH every input that holds nothing is taken as quiet on its own,
  // because an input that runs ahead can only empty once the nodes pass on
  // its elements. The inputs are not ready while FLUSH is pending, so an
  // empty input stays empty. END follows once every input and the tree are
  // empty, once for each flush.
  reg              mg_end_sent;

  wire [INPUTS-1:0] mg_drain;
  wire              mg_inputs_idle;
  wire              mg_tree_idle;
  wire              mg_out_room;
  wire              mg_end_push;

  assign mg_drain       = {INPUTS{cfg_flush}} & in_idle;
  assign mg_inputs_idle = &in_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_end_sent <= 1'b0;
    end else if (!cfg_flush) begin
      mg_end_sent <= 1'b0;
    end else if (mg_end_push) begin
      mg_end_sent <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Child links, indexed by child number
  // ---------------------------------------------------------------------------
  wire [CHILDREN-1:2] ch_valid;
  wire [CHILDREN-1:2] ch_ready;
  wire [CHILDREN*AO_ME_W-1:2*AO_ME_W] ch_elem;
  wire [CHILDREN-1:2] ch_quiet;
  wire [CHILDREN-1:2] ch_mark;
  wire [CHILDREN-1:2] ch_wait;
  wire [CHILDREN-1:2] ch_late;

  // Node outputs, indexed by node number
  wire [INPUTS-1:1] nd_floor_valid;
  wire [INPUTS*KEY_W-1:KEY_W] nd_floor_key;
  wire [INPUTS-1:1] nd_idle;

  // Inputs at links INPUTS and up
  genvar input_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_leaf_link
      localparam integer LINK = INPUTS + input_index;
      localparam [AO_SO_INPUT_W-1:0] INDEX = input_index[AO_SO_INPUT_W-1:0];

      wire mark = in_quiet[input_index] & ~in_valid[input_index];

      assign ch_valid[LINK] = in_valid[input_index];
      assign in_ready[input_index] = ch_ready[LINK];
      assign ch_elem[LINK*AO_ME_W+:AO_ME_W] = {INDEX, in_elem[input_index*AO_EL_W+:AO_EL_W]};
      assign ch_mark[LINK] = mark;
      assign ch_quiet[LINK] = mark | mg_drain[input_index];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mg_wait[input_index] <= 1'b0;
          mg_late[input_index] <= 1'b0;
        end else begin
          mg_wait[input_index] <= ch_wait[LINK];
          mg_late[input_index] <= ch_late[LINK];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nodes
  // ---------------------------------------------------------------------------
  wire root_valid;
  wire root_ready;
  wire [AO_ME_W-1:0] root_elem;

  genvar node;
  generate
    for (node = 1; node <= NODES; node = node + 1) begin : g_node
      localparam integer LEFT = 2 * node;
      localparam integer IS_LEAF = (LEFT >= INPUTS) ? 1 : 0;

      wire out_valid;
      wire out_ready;
      wire [AO_ME_W-1:0] out_elem;
      wire out_quiet;
      wire out_wait;
      wire floor_in_valid;
      wire [KEY_W-1:0] floor_in_key;

      if (node == 1) begin : g_root
        assign root_valid = out_valid;
        assign root_elem = out_elem;
        assign out_ready = root_ready;
        assign out_wait = 1'b0;
        assign floor_in_valid = 1'b0;
        assign floor_in_key = {KEY_W{1'b0}};
      end else begin : g_inner
        assign ch_valid[node] = out_valid;
        assign ch_elem[node*AO_ME_W+:AO_ME_W] = out_elem;
        assign out_ready = ch_ready[node];
        assign ch_quiet[node] = out_quiet;
        assign ch_mark[node] = 1'b0;
        assign out_wait = ch_wait[node];
        assign floor_in_valid = nd_floor_valid[node/2];
        assign floor_in_key = nd_floor_key[(node/2)*KEY_W+:KEY_W];
      end

      ao_sorter_merge_node #(
          .LEAF  (IS_LEAF),
          .DEPTH (NODE_DEPTH),
          .SETTLE(SETTLE)
      ) u_node (
          .clk            (clk),
          .rst_n          (rst_n),
          .node_unseed    (mg_end_push),
          .side_valid     (ch_valid[LEFT+:2]),
          .side_ready     (ch_ready[LEFT+:2]),
          .side_elem      (ch_elem[LEFT*AO_ME_W+:2*AO_ME_W]),
          .side_quiet     (ch_quiet[LEFT+:2]),
          .side_mark      (ch_mark[LEFT+:2]),
          .side_wait      (ch_wait[LEFT+:2]),
          .side_late      (ch_late[LEFT+:2]),
          .floor_in_valid (floor_in_valid),
          .floor_in_key   (floor_in_key),
          .floor_out_valid(nd_floor_valid[node]),
          .floor_out_key  (nd_floor_key[node*KEY_W+:KEY_W]),
          .out_valid      (out_valid),
          .out_ready      (out_ready),
          .out_elem       (out_elem),
          .out_quiet      (out_quiet),
          .out_wait       (out_wait),
          .node_idle      (nd_idle[node])
      );
    end
  endgenerate

  assign mg_tree_idle = &nd_idle;

  // Leaf floors have no node below them, the root's quiet flag has no
  // reader, and only leaves drop late elements.
  wire unused_links;
  generate
    if (INPUTS > 2) begin : g_unused_inner
      assign unused_links = ^{nd_floor_valid[INPUTS-1:INPUTS/2],
          nd_floor_key[INPUTS*KEY_W-1:(INPUTS/2)*KEY_W], g_node[1].out_quiet,
          ch_late[INPUTS-1:2]};
    end else begin : g_unused_root
      assign unused_links = ^{nd_floor_valid, nd_floor_key, g_node[1].out_quiet};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  reg [1:0] mg_out_valid;
  reg [AO_ME_W-1:0] mg_out_elem[0:1];

  wire mg_push;
  wire mg_pop;
  wire [AO_ME_W-1:0] mg_push_elem;
  wire [AO_ME_W-1:0] mg_end_elem;
  wire mg_push_to_head;

  assign mg_out_room = ~mg_out_valid[1];
  assign root_ready = mg_out_room;
  assign mg_end_push = cfg_flush & mg_inputs_idle & mg_tree_idle & mg_out_room & ~mg_end_sent;

  assign mg_end_elem = {{AO_SO_INPUT_W{1'b0}}, AO_EL_KIND_END, {AO_MEMBER_W{1'b0}}};
  assign mg_push = root_valid | mg_end_push;
  assign mg_push_elem = root_valid ? root_elem : mg_end_elem;

  assign mg_valid = mg_out_valid[0];
  assign mg_elem = mg_out_elem[0];
  assign mg_pop = mg_valid & mg_ready;
  assign mg_push_to_head = ~mg_out_valid[0] | (mg_pop & ~mg_out_valid[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_out_valid <= 2'b00;
    end else begin
      case ({
        mg_push, mg_pop
      })
        2'b10:   mg_out_valid <= {mg_out_valid[0], 1'b1};
        2'b01:   mg_out_valid <= {1'b0, mg_out_valid[1]};
        default: mg_out_valid <= mg_out_valid;
      endcase
    end
  end

  always @(posedge clk) begin
    if (mg_pop && mg_out_valid[1]) begin
      mg_out_elem[0] <= mg_out_elem[1];
    end else if (mg_push && mg_push_to_head) begin
      mg_out_elem[0] <= mg_push_elem;
    end
    if (mg_push && !mg_push_to_head) begin
      mg_out_elem[1] <= mg_push_elem;
    end
  end

  // A LATE pulse still on its way to the counters keeps the merge busy
  assign mg_idle = mg_tree_idle & ~mg_out_valid[0] & ~|mg_late;

endmodule
