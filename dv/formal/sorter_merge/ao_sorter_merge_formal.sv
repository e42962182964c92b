// =============================================================================
// ao_sorter_merge_formal.sv : merge order and element balance proof
// =============================================================================
module ao_sorter_merge_formal #(
    parameter int MONOTONE = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_flush,
    input logic [  1:0] in_valid,
    input logic [111:0] in_elem,
    input logic [  1:0] in_quiet,
    input logic [  1:0] in_idle,
    input logic         mg_ready,
    input logic         track_pick,
    input logic         track_side,
    input logic [ 26:0] base_select
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int INPUTS = 2;
  localparam int TIME_W = AO_SO_TIME_W;
  localparam int KEY_W = TIME_W + AO_SO_INPUT_W;
  localparam int SPAN_W = TIME_W - 2;
  localparam int COUNT_W = 5;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [ INPUTS-1:0] in_ready;
  logic [ INPUTS-1:0] mg_wait;
  logic [ INPUTS-1:0] mg_late;
  logic               mg_valid;
  logic [AO_ME_W-1:0] mg_elem;
  logic               mg_idle;

  ao_sorter_merge #(
      .INPUTS(INPUTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_flush  (cfg_flush),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_elem    (in_elem),
      .in_quiet   (in_quiet),
      .in_idle    (in_idle),
      .mg_wait    (mg_wait),
      .mg_late    (mg_late),
      .mg_valid   (mg_valid),
      .mg_ready   (mg_ready),
      .mg_elem    (mg_elem),
      .mg_idle    (mg_idle)
  );

  // Node and output buffer state
  wire [1:0] head_valid = u_dut.g_node[1].u_node.nd_head_valid;
  wire [AO_ME_W-1:0] head_left = u_dut.g_node[1].u_node.nd_head[0];
  wire [AO_ME_W-1:0] head_right = u_dut.g_node[1].u_node.nd_head[1];
  wire [1:0] body_left = u_dut.g_node[1].u_node.nd_body_count[0];
  wire [1:0] body_right = u_dut.g_node[1].u_node.nd_body_count[1];
  wire [1:0] node_pop = u_dut.g_node[1].u_node.nd_pop;
  wire [1:0] node_late = u_dut.g_node[1].u_node.nd_late;
  wire node_emit = u_dut.g_node[1].u_node.nd_emit;
  wire [AO_ME_W-1:0] node_elem = u_dut.g_node[1].u_node.nd_emit_elem;
  wire own_valid = u_dut.g_node[1].u_node.nd_own_valid;
  wire [KEY_W-1:0] own_key = u_dut.g_node[1].u_node.nd_own_key;
  wire [1:0] out_valid = u_dut.mg_out_valid;
  wire [AO_ME_W-1:0] out_head = u_dut.mg_out_elem[0];
  wire [AO_ME_W-1:0] out_next = u_dut.mg_out_elem[1];
  wire end_push = u_dut.mg_end_push;
  wire end_sent = u_dut.mg_end_sent;
  wire [AO_ME_W-1:0] out_newest = out_valid[1] ? out_next : out_head;
  wire end_held = (out_valid[0] && is_end(out_head)) || (out_valid[1] && is_end(out_next));
  wire [AO_ME_W-1:0] body_mem_left[2];
  wire [AO_ME_W-1:0] body_mem_right[2];
  wire [1:0] body_rd_ptr = {
    u_dut.g_node[1].u_node.g_side[1].body_rd_ptr, u_dut.g_node[1].u_node.g_side[0].body_rd_ptr
  };
  wire [1:0] body_wr_ptr = {
    u_dut.g_node[1].u_node.g_side[1].body_wr_ptr, u_dut.g_node[1].u_node.g_side[0].body_wr_ptr
  };
  assign body_mem_left[0]  = u_dut.g_node[1].u_node.g_side[0].body_mem[0];
  assign body_mem_left[1]  = u_dut.g_node[1].u_node.g_side[0].body_mem[1];
  assign body_mem_right[0] = u_dut.g_node[1].u_node.g_side[1].body_mem[0];
  assign body_mem_right[1] = u_dut.g_node[1].u_node.g_side[1].body_mem[1];

  // ---------------------------------------------------------------------------
  // Key order
  // ---------------------------------------------------------------------------
  function automatic logic [KEY_W-1:0] key_of(input logic [AO_ME_W-1:0] elem);
    return {elem[AO_EL_TIME_LSB+:TIME_W], elem[AO_ME_INPUT_LSB+:AO_SO_INPUT_W]};
  endfunction

  function automatic logic below(input logic [KEY_W-1:0] key_a, input logic [KEY_W-1:0] key_b);
    logic [TIME_W-1:0] step;
    step = key_a[KEY_W-1-:TIME_W] - key_b[KEY_W-1-:TIME_W];
    return step[TIME_W-1] ||
        ((step == '0) && (key_a[AO_SO_INPUT_W-1:0] < key_b[AO_SO_INPUT_W-1:0]));
  endfunction

  function automatic logic is_end(input logic [AO_ME_W-1:0] elem);
    return elem[AO_EL_KIND_LSB+:2] == AO_EL_KIND_END;
  endfunction

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  // ---------------------------------------------------------------------------
  // Input screens: held offers, kinds, times inside a span of 2^25
  // ---------------------------------------------------------------------------
  // The base of the span is taken from a free input in the first cycle and
  // held, because this front end does not read the anyconst attribute.
  logic [TIME_W-1:0] time_base;

  always_ff @(posedge clk) begin
    if (!started) time_base <= base_select;
  end

  logic [  1:0] held_valid;
  logic [111:0] held_elem;

  always_ff @(posedge clk) begin
    held_valid <= in_valid & ~in_ready;
    held_elem  <= in_elem;
  end

  wire [AO_EL_W-1:0] offer_left = in_elem[0+:AO_EL_W];
  wire [AO_EL_W-1:0] offer_right = in_elem[AO_EL_W+:AO_EL_W];
  wire [ TIME_W-1:0] offer_span_left = offer_left[AO_EL_TIME_LSB+:TIME_W] - time_base;
  wire [ TIME_W-1:0] offer_span_right = offer_right[AO_EL_TIME_LSB+:TIME_W] - time_base;

  always_comb begin
    if (started && rst_n && held_valid[0]) begin
      assume (in_valid[0]);
      assume (offer_left == held_elem[0+:AO_EL_W]);
    end
    if (started && rst_n && held_valid[1]) begin
      assume (in_valid[1]);
      assume (offer_right == held_elem[AO_EL_W+:AO_EL_W]);
    end
    if (in_valid[0]) begin
      assume (offer_left[AO_EL_KIND_LSB+1] == 1'b0);
      assume (offer_span_left[TIME_W-1:SPAN_W] == '0);
    end
    if (in_valid[1]) begin
      assume (offer_right[AO_EL_KIND_LSB+1] == 1'b0);
      assume (offer_span_right[TIME_W-1:SPAN_W] == '0);
    end
    assume ((in_idle & in_valid) == 2'b00);
  end

  genvar side;

  // FLUSH stays until END has been taken, as the registers keep it
  logic flush_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_held <= 1'b0;
    end else begin
      flush_held <= cfg_flush && !(mg_valid && mg_ready && is_end(mg_elem));
    end
  end

  // The inputs are not ready under FLUSH, so an empty input stays empty
  logic [1:0] flush_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_idle <= 2'b00;
    end else begin
      flush_idle <= cfg_flush ? in_idle : 2'b00;
    end
  end

  always_comb begin
    if (checking && flush_held) assume (cfg_flush);
    if (checking && cfg_flush) assume ((in_idle & flush_idle) == flush_idle);
    if (checking && end_sent) assume (in_valid == 2'b00);
  end

  // ---------------------------------------------------------------------------
  // Monotone inputs for the no-late task
  // ---------------------------------------------------------------------------
  logic [1:0] sent_valid;
  logic [2*TIME_W-1:0] sent_times;

  generate
    for (side = 0; side < INPUTS; side++) begin : g_sent
      wire [TIME_W-1:0] offer_time = in_elem[side*AO_EL_W+AO_EL_TIME_LSB+:TIME_W];
      logic valid_q;
      logic [TIME_W-1:0] time_q;
      wire [TIME_W-1:0] offer_step = offer_time - time_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          time_q  <= '0;
        end else if (end_push) begin
          valid_q <= 1'b0;
        end else if (in_valid[side] && in_ready[side]) begin
          valid_q <= 1'b1;
          time_q  <= offer_time;
        end
      end

      assign sent_valid[side] = valid_q;
      assign sent_times[side*TIME_W+:TIME_W] = time_q;

      if (MONOTONE != 0) begin : g_monotone
        always_comb begin
          assume (!in_quiet[side]);
          if (in_valid[side] && sent_valid[side]) assume (!offer_step[TIME_W-1]);
        end
      end
    end
  endgenerate

  // After a flush has begun to drain, no input sends until END
  always_comb begin
    if (MONOTONE != 0 && cfg_flush) assume (in_valid == 2'b00);
  end

  wire pop = mg_valid && mg_ready;
  logic last_valid;
  logic [KEY_W-1:0] last_key;

  // Induction: every time held inside the block lies in the span
  function automatic logic in_span(input logic [TIME_W-1:0] value);
    logic [TIME_W-1:0] offset;
    offset = value - time_base;
    return offset[TIME_W-1:SPAN_W] == '0;
  endfunction

  // An element of a side: its kind, its input index and its time
  function automatic logic good(input logic [AO_ME_W-1:0] elem, input logic side_bit);
    return in_span(elem[AO_EL_TIME_LSB+:TIME_W]) && (elem[AO_EL_KIND_LSB+1] == 1'b0) &&
        (elem[AO_ME_INPUT_LSB+:AO_SO_INPUT_W] == {2'b00, side_bit});
  endfunction

  function automatic logic good_any(input logic [AO_ME_W-1:0] elem);
    return good(elem, elem[AO_ME_INPUT_LSB]);
  endfunction

  wire [AO_ME_W-1:0] end_elem = {{AO_SO_INPUT_W{1'b0}}, AO_EL_KIND_END, {AO_MEMBER_W{1'b0}}};

  wire [1:0] taken_valid = u_dut.g_node[1].u_node.nd_taken_valid;
  wire [TIME_W-1:0] taken_left = u_dut.g_node[1].u_node.nd_taken_time[0];
  wire [TIME_W-1:0] taken_right = u_dut.g_node[1].u_node.nd_taken_time[1];

  always_comb begin
    if (checking) begin
      if (head_valid[0]) assert (good(head_left, 1'b0));
      if (head_valid[1]) assert (good(head_right, 1'b1));
      if (body_left != 0) assert (good(body_mem_left[body_rd_ptr[0]], 1'b0));
      if (body_left == 2) assert (good(body_mem_left[~body_rd_ptr[0]], 1'b0));
      if (body_right != 0) assert (good(body_mem_right[body_rd_ptr[1]], 1'b1));
      if (body_right == 2) assert (good(body_mem_right[~body_rd_ptr[1]], 1'b1));
      if (out_valid[0]) assert (is_end(out_head) ? out_head == end_elem : good_any(out_head));
      if (out_valid[1]) assert (is_end(out_next) ? out_next == end_elem : good_any(out_next));
      if (own_valid) assert (in_span(own_key[KEY_W-1-:TIME_W]));
      if (last_valid) assert (in_span(last_key[KEY_W-1-:TIME_W]));
      if (taken_valid[0]) assert (in_span(taken_left));
      if (taken_valid[1]) assert (in_span(taken_right));
      if (sent_valid[0]) assert (in_span(sent_times[0+:TIME_W]));
      if (sent_valid[1]) assert (in_span(sent_times[TIME_W+:TIME_W]));
      if (own_valid) assert (own_key[AO_SO_INPUT_W-1:0] < 3'd2);
      if (last_valid) assert (last_key[AO_SO_INPUT_W-1:0] < 3'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Merged order by {time, input index}
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_key   <= '0;
    end else if (pop && is_end(mg_elem)) begin
      last_valid <= 1'b0;
    end else if (pop) begin
      last_valid <= 1'b1;
      last_key   <= key_of(mg_elem);
    end
  end

  always_comb begin
    if (checking) begin
      if (pop && !is_end(mg_elem) && last_valid) assert (!below(key_of(mg_elem), last_key));
    end
  end

  // Induction: the buffer and the last key emitted are in order behind it
  always_comb begin
    if (checking) begin
      assert (!out_valid[1] || out_valid[0]);
      if (out_valid[1]) assert (!is_end(out_head));
      if (end_held)
        assert (end_sent && flush_held && head_valid == 2'b00 && !own_valid &&
            taken_valid == 2'b00 && sent_valid == 2'b00);
      if (last_valid && out_valid[0] && !is_end(out_head))
        assert (!below(key_of(out_head), last_key));
      if (out_valid[1] && !is_end(out_next)) begin
        assert (!is_end(out_head));
        assert (!below(key_of(out_next), key_of(out_head)));
      end
      if (out_valid[0] && !is_end(out_newest)) begin
        assert (own_valid);
        assert (!below(own_key, key_of(out_newest)));
      end
      if (last_valid && !end_held) assert (own_valid && !below(own_key, last_key));
    end
  end

  // ---------------------------------------------------------------------------
  // Every element taken is emitted once or dropped as late
  // ---------------------------------------------------------------------------
  logic [2*COUNT_W-1:0] delivered_all;
  logic [2*COUNT_W-1:0] emitted_all;
  logic [2*COUNT_W-1:0] dropped_all;

  generate
    for (side = 0; side < INPUTS; side++) begin : g_balance
      wire out_head_side = out_valid[0] && !is_end(
          out_head
      ) && (out_head[AO_ME_INPUT_LSB+:AO_SO_INPUT_W] == side);
      wire out_next_side = out_valid[1] && !is_end(
          out_next
      ) && (out_next[AO_ME_INPUT_LSB+:AO_SO_INPUT_W] == side);
      wire pop_side = pop && !is_end(mg_elem) && (mg_elem[AO_ME_INPUT_LSB+:AO_SO_INPUT_W] == side);

      logic [COUNT_W-1:0] delivered;
      logic [COUNT_W-1:0] emitted;
      logic [COUNT_W-1:0] dropped;
      wire [COUNT_W-1:0] buffered = COUNT_W'(head_valid[side]) +
          COUNT_W'(side ? body_right : body_left) + COUNT_W'(out_head_side) +
          COUNT_W'(out_next_side);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delivered <= '0;
          emitted   <= '0;
          dropped   <= '0;
        end else begin
          delivered <= delivered + COUNT_W'(in_valid[side] && in_ready[side]);
          emitted   <= emitted + COUNT_W'(pop_side);
          dropped   <= dropped + COUNT_W'(node_late[side]);
        end
      end

      assign delivered_all[side*COUNT_W+:COUNT_W] = delivered;
      assign emitted_all[side*COUNT_W+:COUNT_W]   = emitted;
      assign dropped_all[side*COUNT_W+:COUNT_W]   = dropped;

      always_comb begin
        if (checking) begin
          assert (delivered == emitted + dropped + buffered);
          if (mg_idle) assert (delivered == emitted + dropped);
          if (node_late[side]) assert (node_pop[side]);
        end
      end
    end
  endgenerate

  // The late pulse of a single leaves one cycle after its drop
  logic [1:0] late_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_single <= 2'b00;
    else
      late_single <= node_late & {
        head_right[AO_EL_KIND_LSB+:2] == AO_EL_KIND_SINGLE,
        head_left[AO_EL_KIND_LSB+:2] == AO_EL_KIND_SINGLE
      };
  end

  always_comb begin
    if (checking) assert (mg_late == late_single);
  end

  // ---------------------------------------------------------------------------
  // One element followed from delivery to the merged stream
  // ---------------------------------------------------------------------------
  // The solver picks the element. It must leave its side in its place, keep
  // its fields, and then leave the merged stream in its place.
  logic tracked;
  logic tracked_emitted;
  logic tracked_side;
  logic [AO_EL_W-1:0] tracked_elem;
  logic [COUNT_W-1:0] tracked_place;
  logic [2*COUNT_W-1:0] left_sides;
  logic [COUNT_W-1:0] pushed_out;
  logic [COUNT_W-1:0] popped_out;
  logic [COUNT_W-1:0] tracked_out_place;

  wire pick_now = !tracked && track_pick && in_valid[track_side] && in_ready[track_side];
  wire track_leaves = tracked && !tracked_emitted && node_pop[tracked_side] &&
      (left_sides[tracked_side*COUNT_W+:COUNT_W] == tracked_place);
  wire out_push = node_emit || end_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked           <= 1'b0;
      tracked_emitted   <= 1'b0;
      tracked_side      <= 1'b0;
      tracked_elem      <= '0;
      tracked_place     <= '0;
      left_sides        <= '0;
      pushed_out        <= '0;
      popped_out        <= '0;
      tracked_out_place <= '0;
    end else begin
      if (pick_now) begin
        tracked       <= 1'b1;
        tracked_side  <= track_side;
        tracked_elem  <= in_elem[track_side*AO_EL_W+:AO_EL_W];
        tracked_place <= delivered_all[track_side*COUNT_W+:COUNT_W];
      end
      if (track_leaves) begin
        if (node_late[tracked_side]) begin
          tracked <= 1'b0;
        end else begin
          tracked_emitted   <= 1'b1;
          tracked_out_place <= pushed_out;
        end
      end
      if (tracked_emitted && pop && (popped_out == tracked_out_place)) begin
        tracked         <= 1'b0;
        tracked_emitted <= 1'b0;
      end
      left_sides <= {
        left_sides[COUNT_W+:COUNT_W] + COUNT_W'(node_pop[1]),
        left_sides[0+:COUNT_W] + COUNT_W'(node_pop[0])
      };
      pushed_out <= pushed_out + out_push;
      popped_out <= popped_out + pop;
    end
  end

  always_comb begin
    if (checking) begin
      if (track_leaves) begin
        assert ((tracked_side ? head_right : head_left) == {tracked_side == 1'b1 ?
            3'd1 : 3'd0, tracked_elem});
        if (!node_late[tracked_side])
          assert (node_emit && (node_elem == (tracked_side ? head_right : head_left)));
      end
      if (tracked_emitted && pop && (popped_out == tracked_out_place))
        assert (mg_elem == {2'b0, tracked_side, tracked_elem});
      // Induction: the sides and the buffer hold what has not yet left
      assert (left_sides[0+:COUNT_W] + COUNT_W'(head_valid[0]) + COUNT_W'(body_left) == delivered_all[0+:COUNT_W]);
      assert (left_sides[COUNT_W+:COUNT_W] + COUNT_W'(head_valid[1]) + COUNT_W'(body_right) == delivered_all[COUNT_W+:COUNT_W]);
      assert (pushed_out - popped_out == COUNT_W'(out_valid[0]) + COUNT_W'(out_valid[1]));
      if (tracked && !tracked_emitted)
        assert ((delivered_all[tracked_side*COUNT_W+:COUNT_W] - tracked_place) != '0 &&
            (tracked_place - left_sides[tracked_side*COUNT_W+:COUNT_W]) < (delivered_all[tracked_side*COUNT_W+:COUNT_W] -
            left_sides[tracked_side*COUNT_W+:COUNT_W]));
      if (tracked_emitted) assert ((tracked_out_place - popped_out) < (pushed_out - popped_out));
      if (tracked_emitted) assert (tracked);
      if (tracked_emitted && (tracked_out_place == popped_out))
        assert (out_head == {2'b0, tracked_side, tracked_elem});
      if (tracked_emitted && (tracked_out_place == popped_out + 1'b1))
        assert (out_next == {2'b0, tracked_side, tracked_elem});
      // Body pointers and the place of the tracked element in its side
      assert (body_left <= 2'd2 && body_right <= 2'd2);
      assert ((body_left == 2'd0 || head_valid[0]) && (body_right == 2'd0 || head_valid[1]));
      assert ((body_wr_ptr[0] ^ body_rd_ptr[0]) == body_left[0]);
      assert ((body_wr_ptr[1] ^ body_rd_ptr[1]) == body_right[0]);
      if (tracked && !tracked_emitted) begin
        if (tracked_place == left_sides[tracked_side*COUNT_W+:COUNT_W])
          assert (head_valid[tracked_side] && (tracked_side ? head_right : head_left) ==
              {2'b0, tracked_side, tracked_elem});
        if (tracked_place == left_sides[tracked_side*COUNT_W+:COUNT_W] + 1'b1)
          assert ((tracked_side ? body_mem_right[body_rd_ptr[1]] :
              body_mem_left[body_rd_ptr[0]]) == {2'b0, tracked_side, tracked_elem});
        if (tracked_place == left_sides[tracked_side*COUNT_W+:COUNT_W] + 2'd2)
          assert ((tracked_side ? body_mem_right[~body_rd_ptr[1]] :
              body_mem_left[~body_rd_ptr[0]]) == {2'b0, tracked_side, tracked_elem});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // END once a flush, with the tree empty; no late drop for monotone inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      if (end_push) assert (cfg_flush && (&in_idle) && head_valid == 2'b00 && !end_sent);
      if (MONOTONE != 0) assert (node_late == 2'b00);
    end
  end

  // Induction for monotone inputs: each side holds its elements in order,
  // between the last key emitted and the last time sent, and the last time
  // taken from a side is not past its last time sent
  function automatic logic not_earlier(input logic [TIME_W-1:0] time_a,
                                       input logic [TIME_W-1:0] time_b);
    logic [TIME_W-1:0] step;
    step = time_a - time_b;
    return !step[TIME_W-1];
  endfunction

  wire [AO_ME_W-1:0] body_first_left = body_mem_left[body_rd_ptr[0]];
  wire [AO_ME_W-1:0] body_second_left = body_mem_left[~body_rd_ptr[0]];
  wire [AO_ME_W-1:0] body_first_right = body_mem_right[body_rd_ptr[1]];
  wire [AO_ME_W-1:0] body_second_right = body_mem_right[~body_rd_ptr[1]];
  wire [AO_ME_W-1:0] newest_left = (body_left == 2'd2) ? body_second_left :
      (body_left == 2'd1) ? body_first_left : head_left;
  wire [AO_ME_W-1:0] newest_right = (body_right == 2'd2) ? body_second_right :
      (body_right == 2'd1) ? body_first_right : head_right;

  always_comb begin
    if (checking && MONOTONE != 0) begin
      if (head_valid[0] && own_valid) assert (!below(key_of(head_left), own_key));
      if (head_valid[1] && own_valid) assert (!below(key_of(head_right), own_key));
      if (body_left != 0) assert (not_earlier(body_first_left[TIME_W-1:0], head_left[TIME_W-1:0]));
      if (body_left == 2)
        assert (not_earlier(body_second_left[TIME_W-1:0], body_first_left[TIME_W-1:0]));
      if (body_right != 0)
        assert (not_earlier(body_first_right[TIME_W-1:0], head_right[TIME_W-1:0]));
      if (body_right == 2)
        assert (not_earlier(body_second_right[TIME_W-1:0], body_first_right[TIME_W-1:0]));
      if (head_valid[0]) assert (sent_valid[0] && newest_left[TIME_W-1:0] == sent_times[0+:TIME_W]);
      if (head_valid[1])
        assert (sent_valid[1] && newest_right[TIME_W-1:0] == sent_times[TIME_W+:TIME_W]);
      if (own_valid) begin
        assert (sent_valid[own_key[0]]);
        assert (!below(
            {
              own_key[0] ? sent_times[TIME_W+:TIME_W] : sent_times[0+:TIME_W], 2'b00, own_key[0]
            },
            own_key
        ));
      end
      if (!cfg_flush) begin
        if (own_valid) assert (sent_valid == 2'b11);
        if (sent_valid[0] && own_valid) assert (!below({sent_times[0+:TIME_W], 3'd0}, own_key));
        if (sent_valid[1] && own_valid)
          assert (!below({sent_times[TIME_W+:TIME_W], 3'd1}, own_key));
        if (taken_valid[0])
          assert (sent_valid[0] && not_earlier(sent_times[0+:TIME_W], taken_left));
        if (taken_valid[1])
          assert (sent_valid[1] && not_earlier(sent_times[TIME_W+:TIME_W], taken_right));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (pop && is_end(
          mg_elem
      ) && emitted_all[0+:COUNT_W] != '0 && emitted_all[COUNT_W+:COUNT_W] != '0);
      cover (tracked_emitted && pop && (popped_out == tracked_out_place) && tracked_side);
      cover (node_late[1] && MONOTONE == 0);
      cover (pop && last_valid && (key_of(mg_elem) == last_key));
    end
  end

endmodule
