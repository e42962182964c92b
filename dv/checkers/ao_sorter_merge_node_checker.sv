// =============================================================================
// ao_sorter_merge_node_checker.sv : merge node FIFO and pick assertions
// =============================================================================

module ao_sorter_merge_node_checker #(
    parameter integer LEAF    = 0,
    parameter integer DEPTH   = 3,
    parameter integer ME_W    = 59,
    parameter integer TIME_W  = 27,
    parameter integer KEY_W   = 30,
    parameter integer COUNT_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               node_unseed,
    input wire [        1:0] side_valid,
    input wire [        1:0] side_ready,
    input wire [ 2*ME_W-1:0] side_elem,
    input wire [        1:0] side_quiet,
    input wire               out_valid,
    input wire               out_ready,
    input wire [   ME_W-1:0] out_elem,
    input wire               out_quiet,
    input wire               node_idle,
    input wire [        1:0] head_valid,
    input wire [   ME_W-1:0] head_left,
    input wire [   ME_W-1:0] head_right,
    input wire [COUNT_W-1:0] body_left,
    input wire [COUNT_W-1:0] body_right,
    input wire [        1:0] pop,
    input wire [        1:0] late,
    input wire [        1:0] eligible,
    input wire               own_valid,
    input wire [  KEY_W-1:0] own_key,
    input wire               floor_in_valid,
    input wire [  KEY_W-1:0] floor_in_key
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INPUT_W = AO_SO_INPUT_W;

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  function automatic logic [KEY_W-1:0] key_of(input logic [ME_W-1:0] elem);
    return {elem[AO_EL_TIME_LSB+:TIME_W], elem[AO_ME_INPUT_LSB+:INPUT_W]};
  endfunction

  function automatic logic below(input logic [KEY_W-1:0] key_a, input logic [KEY_W-1:0] key_b);
    logic [TIME_W-1:0] step;
    step = key_a[KEY_W-1-:TIME_W] - key_b[KEY_W-1-:TIME_W];
    return step[TIME_W-1] || ((step == '0) && (key_a[INPUT_W-1:0] < key_b[INPUT_W-1:0]));
  endfunction

  wire [ME_W-1:0] head[2];
  wire [COUNT_W-1:0] body[2];
  assign head[0] = head_left;
  assign head[1] = head_right;
  assign body[0] = body_left;
  assign body[1] = body_right;

  // ---------------------------------------------------------------------------
  // Side FIFOs
  // ---------------------------------------------------------------------------
  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire push = side_valid[side] && side_ready[side];
      int  occupancy;
      assign occupancy = int'(head_valid[side]) + int'(body[side]);

      a_occupancy_bound :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset) occupancy <= DEPTH);

      a_body_behind_head :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          body[side] != '0 |-> head_valid[side]);

      a_ready_exact :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          side_ready[side] == (occupancy < DEPTH));

      a_pop_head :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset) pop[side] |-> head_valid[side]);

      // Elements leave each side in the order they came
      logic [ME_W-1:0] expected[$];
      logic order_ok;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          expected.delete();
          order_ok <= 1'b1;
        end else begin
          if (pop[side]) begin
            order_ok <= (expected.size() != 0) && (expected[0] == head[side]);
            if (expected.size() != 0) void'(expected.pop_front());
          end else begin
            order_ok <= 1'b1;
          end
          if (push) expected.push_back(side_elem[side*ME_W+:ME_W]);
        end
      end

      a_side_order :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset) order_ok);

      a_head_is_oldest :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          head_valid[side] && (expected.size() != 0) |-> expected[0] == head[side]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  a_emit_ready :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) out_valid |-> out_ready);

  a_emit_one_side :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      out_valid |-> (pop & ~late) != 2'b11 && (pop & ~late) != 2'b00);

  a_emit_head :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      out_valid |-> out_elem == (pop[1] && !late[1] ? head[1] : head[0]));

  a_emit_smaller :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      out_valid && (eligible == 2'b11) |->
      !below(
      key_of(pop[0] ? head[1] : head[0]), key_of(out_elem)
  ));

  a_pass_quiet_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      out_quiet |-> !head_valid[0] && !head_valid[1] && (side_quiet == 2'b11));

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) node_idle == (head_valid == 2'b00));

  // Every node emits in key order between unseeds
  reg last_valid;
  reg [KEY_W-1:0] last_key;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_key   <= '0;
    end else if (node_unseed) begin
      last_valid <= 1'b0;
    end else if (out_valid) begin
      last_valid <= 1'b1;
      last_key   <= key_of(out_elem);
    end
  end

  a_node_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      out_valid && last_valid |-> !below(
      key_of(out_elem), last_key
  ));

  a_own_key_follows :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      last_valid |-> own_valid && !below(
      own_key, last_key
  ));

  // ---------------------------------------------------------------------------
  // Late drops
  // ---------------------------------------------------------------------------
  generate
    if (LEAF != 0) begin : g_leaf
      for (side = 0; side < 2; side = side + 1) begin : g_late
        a_late_is_below :
        assert property (@(posedge clk) disable iff (!rst_n || after_reset)
            late[side] |-> head_valid[side] &&
            ((own_valid && below(
            key_of(head[side]), own_key
        )) || (floor_in_valid && below(
            key_of(head[side]), floor_in_key
        ))));

        a_late_not_emitted :
        assert property (@(posedge clk) disable iff (!rst_n || after_reset)
            late[side] |-> !eligible[side]);
      end
    end else begin : g_inner
      a_no_late_inner :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset) late == 2'b00);
    end
  endgenerate

endmodule

bind ao_sorter_merge_node ao_sorter_merge_node_checker #(
    .LEAF   (LEAF),
    .DEPTH  (DEPTH),
    .ME_W   (AO_ME_W),
    .TIME_W (TIME_W),
    .KEY_W  (KEY_W),
    .COUNT_W(BODY_COUNT_W)
) u_node_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .node_unseed   (node_unseed),
    .side_valid    (side_valid),
    .side_ready    (side_ready),
    .side_elem     (side_elem),
    .side_quiet    (side_quiet),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_elem      (out_elem),
    .out_quiet     (out_quiet),
    .node_idle     (node_idle),
    .head_valid    (nd_head_valid),
    .head_left     (nd_head[0]),
    .head_right    (nd_head[1]),
    .body_left     (nd_body_count[0]),
    .body_right    (nd_body_count[1]),
    .pop           (nd_pop),
    .late          (nd_late),
    .eligible      (nd_eligible),
    .own_valid     (nd_own_valid),
    .own_key       (nd_own_key),
    .floor_in_valid(floor_in_valid),
    .floor_in_key  (floor_in_key)
);
