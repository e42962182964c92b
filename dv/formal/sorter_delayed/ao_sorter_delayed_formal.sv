// =============================================================================
// ao_sorter_delayed_formal.sv : delayed intervals, opener queue and stall proof
// =============================================================================
module ao_sorter_delayed_formal #(
    parameter int MULT_MAX     = 2,
    parameter int OPENER_DEPTH = 4,
    parameter int ELEM_DEPTH   = 4,
    parameter int GROUP_DEPTH  = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_window_in,
    input logic [19:0] cfg_delay_in,
    input logic        elem_valid,
    input logic [58:0] elem_in,
    input logic        opener_pick,
    input logic        opener_offer,
    input logic        grp_ready
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GI_W = AO_GI_MEMBER_LSB + MULT_MAX * AO_MEMBER_W;
  localparam int TIME_W = AO_SO_TIME_W;
  localparam int OQ_START_LSB = AO_MEMBER_W;
  localparam int OQ_END_LSB = OQ_START_LSB + TIME_W;
  localparam int STALL_BOUND = ELEM_DEPTH + 3;
  localparam int WINDOW_LIMIT = 16;
  localparam int SPAN_LIMIT = 1 << 10;
  localparam int LEVEL_W = 4;

  // Registers hold one value for the whole run. They are taken from free
  // inputs in the first cycle, because this front end does not read the
  // anyconst attribute.
  logic [AO_SO_WINDOW_W-1:0] cfg_window;
  logic [ AO_SO_DELAY_W-1:0] cfg_delay;
  logic                      started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) begin
    if (!started) begin
      cfg_window <= cfg_window_in;
      cfg_delay  <= cfg_delay_in;
    end
  end

  // Register limits, WINDOW < DELAY <= (OPENER_DEPTH - 2) x WINDOW. Small
  // windows keep the search short and change none of the arithmetic.
  always_comb begin
    assume (cfg_window != 0);
    assume (cfg_window < WINDOW_LIMIT);
    assume ({4'd0, cfg_window} < cfg_delay);
    assume (cfg_delay <= (OPENER_DEPTH - 2) * cfg_window);
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire checking = started && rst_n;

  function automatic logic signed [TIME_W-1:0] time_diff(input logic [TIME_W-1:0] a,
                                                         input logic [TIME_W-1:0] b);
    time_diff = a - b;
  endfunction

  // ---------------------------------------------------------------------------
  // Prompt window, as the delayed window sees it
  // ---------------------------------------------------------------------------
  // Every element enters the element FIFO. A single picked as an opener, more
  // than WINDOW after the last opener, is offered on the opener port one or
  // more cycles later, and no element enters behind it until it is queued,
  // as the prompt window's stage register holds it.
  logic pending;
  logic [AO_ME_W-1:0] pending_elem;
  logic [TIME_W-1:0] last_opener;
  logic last_opener_known;

  logic op_ready;
  logic dly_ready;
  logic grp_valid;
  logic [GI_W-1:0] grp_item;
  logic dly_idle;

  // An element follows END only once the delayed side has taken it, because
  // FLUSH keeps RUN low until both formatters have taken END.
  wire dly_valid = elem_valid && !pending && u_dut.dly_ends == 0;
  wire push_elem = dly_valid && dly_ready;
  wire [1:0] in_kind = elem_in[AO_EL_KIND_LSB+:2];
  wire [TIME_W-1:0] in_time = elem_in[AO_EL_TIME_LSB+:TIME_W];
  wire in_end = in_kind == AO_EL_KIND_END;
  wire                in_opener = push_elem && in_kind == AO_EL_KIND_SINGLE && opener_pick &&
      (!last_opener_known || time_diff(
      in_time, last_opener
  ) > $signed(
      {11'd0, cfg_window}
  ));
  wire op_valid = pending && opener_offer;
  wire push_opener = op_valid && op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending           <= 1'b0;
      last_opener_known <= 1'b0;
      last_opener       <= '0;
    end else begin
      if (in_opener) begin
        pending           <= 1'b1;
        pending_elem      <= elem_in;
        last_opener_known <= 1'b1;
        last_opener       <= in_time;
      end else if (push_opener) begin
        pending <= 1'b0;
      end
      if (push_elem && in_end) last_opener_known <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  ao_sorter_delayed #(
      .MULT_MAX    (MULT_MAX),
      .OPENER_DEPTH(OPENER_DEPTH),
      .ELEM_DEPTH  (ELEM_DEPTH),
      .GROUP_DEPTH (GROUP_DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_window(cfg_window),
      .cfg_delay (cfg_delay),
      .op_valid  (op_valid),
      .op_ready  (op_ready),
      .op_elem   (pending_elem),
      .dly_valid (dly_valid),
      .dly_ready (dly_ready),
      .dly_elem  (elem_in),
      .grp_valid (grp_valid),
      .grp_ready (grp_ready),
      .grp_item  (grp_item),
      .dly_idle  (dly_idle)
  );

  // ---------------------------------------------------------------------------
  // Merged stream rules
  // ---------------------------------------------------------------------------
  logic [TIME_W-1:0] last_time;
  logic              last_known;
  logic [TIME_W-1:0] first_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_known <= 1'b0;
      last_time  <= '0;
      first_time <= '0;
    end else if (push_elem) begin
      last_known <= !in_end;
      last_time  <= in_time;
      if (!last_known) first_time <= in_time;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assume (in_kind != 2'b11);
      // crystal, energy and input fields play no part here
      assume (elem_in[AO_ME_W-1:AO_ME_INPUT_LSB] == '0);
      assume (elem_in[AO_MEMBER_W-1:AO_EL_ENERGY_LSB] == '0);
      if (elem_valid && last_known && !in_end) begin
        assume (time_diff(in_time, last_time) >= 0);
        assume (time_diff(in_time, first_time) >= 0);
        assume (time_diff(in_time, first_time) < SPAN_LIMIT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Views of the design
  // ---------------------------------------------------------------------------
  wire               load = u_dut.dly_load;
  wire               close = u_dut.dly_step && u_dut.dly_close;
  wire               lone = u_dut.dly_step && u_dut.dly_lone;
  wire               end_out = u_dut.dly_step && u_dut.dly_end_out;
  wire               room_two = int'(u_dut.dly_out_count) + 2 <= GROUP_DEPTH;
  wire               consume = u_dut.dly_consume;
  wire               queue_full = u_dut.dly_oq_full;
  wire [LEVEL_W-1:0] queue_level = LEVEL_W'(u_dut.u_opener_queue.q_level);
  wire [LEVEL_W-1:0] elem_level = LEVEL_W'(u_dut.u_elem_fifo.q_level);
  wire [LEVEL_W-1:0] queue_rd = LEVEL_W'(u_dut.u_opener_queue.g_flops.q_rd_ptr);
  wire [LEVEL_W-1:0] queue_wr = LEVEL_W'(u_dut.u_opener_queue.g_flops.q_wr_ptr);
  wire [LEVEL_W-1:0] elem_rd = LEVEL_W'(u_dut.u_elem_fifo.g_flops.q_rd_ptr);
  wire [LEVEL_W-1:0] elem_wr = LEVEL_W'(u_dut.u_elem_fifo.g_flops.q_wr_ptr);
  wire [ TIME_W-1:0] open_opener = u_dut.dly_members[AO_EL_TIME_LSB+:TIME_W];

  function automatic logic [TIME_W-1:0] entry_time(input int k);
    entry_time = u_dut.u_opener_queue.g_flops.q_array[k][AO_EL_TIME_LSB+:TIME_W];
  endfunction
  function automatic logic [TIME_W-1:0] entry_start(input int k);
    entry_start = u_dut.u_opener_queue.g_flops.q_array[k][OQ_START_LSB+:TIME_W];
  endfunction
  function automatic logic [TIME_W-1:0] entry_end(input int k);
    entry_end = u_dut.u_opener_queue.g_flops.q_array[k][OQ_END_LSB+:TIME_W];
  endfunction
  function automatic int slot(input logic [LEVEL_W-1:0] base, input int k);
    slot = (int'(base) + k) % OPENER_DEPTH;
  endfunction
  function automatic int elem_slot(input logic [LEVEL_W-1:0] base, input int k);
    elem_slot = (int'(base) + k) % ELEM_DEPTH;
  endfunction

  function automatic logic [TIME_W-1:0] elem_time_at(input int k);
    elem_time_at = u_dut.u_elem_fifo.g_flops.q_array[elem_slot(elem_rd, k)][AO_EL_TIME_LSB+:TIME_W];
  endfunction

  function automatic logic [1:0] elem_kind_at(input int k);
    elem_kind_at = u_dut.u_elem_fifo.g_flops.q_array[elem_slot(elem_rd, k)][AO_EL_KIND_LSB+:2];
  endfunction

  // END elements held in the element FIFO, and whether the newest is one
  int   ends_held;
  logic last_end_in_fifo;

  always_comb begin
    ends_held = 0;
    for (int k = 0; k < ELEM_DEPTH; k++) begin
      if (k < elem_level && elem_kind_at(k) == AO_EL_KIND_END) ends_held++;
    end
    last_end_in_fifo = elem_level != 0 && elem_kind_at(int'(elem_level) - 1) == AO_EL_KIND_END;
  end

  wire [TIME_W-1:0] head_time = entry_time(int'(queue_rd));
  wire [TIME_W-1:0] head_end = entry_end(int'(queue_rd));
  wire [TIME_W-1:0] tail_time = entry_time(slot(queue_wr, OPENER_DEPTH - 1));
  wire [TIME_W-1:0] pending_time = pending_elem[AO_EL_TIME_LSB+:TIME_W];
  wire [AO_EL_W-1:0] elem_tail = u_dut.u_elem_fifo.g_flops.q_array[elem_slot(
      elem_wr, ELEM_DEPTH-1
  )];

  // ---------------------------------------------------------------------------
  // Helper state
  // ---------------------------------------------------------------------------
  logic [TIME_W-1:0] last_end;
  logic last_end_known;
  logic [7:0] stall_cycles;
  wire stalled = op_valid && queue_full && u_dut.dly_ends == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end_known <= 1'b0;
      last_end       <= '0;
      stall_cycles   <= '0;
    end else begin
      if (end_out) last_end_known <= 1'b0;
      else if (load) begin
        last_end_known <= 1'b1;
        last_end       <= u_dut.dly_new_end;
      end else if (lone) begin
        last_end_known <= 1'b1;
        last_end       <= u_dut.dly_next_end;
      end
      if (!stalled) stall_cycles <= '0;
      else if (room_two && stall_cycles != '1) stall_cycles <= stall_cycles + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      // the opener queue is never overwritten
      if (push_opener) assert (!queue_full);
      assert (queue_level <= OPENER_DEPTH);
      assert (elem_level <= ELEM_DEPTH);

      // delayed intervals never overlap, and at most one is open
      if (lone && last_end_known) assert (time_diff(u_dut.dly_next_start, last_end) > 0);
      if (load && lone) assert (time_diff(u_dut.dly_new_start, u_dut.dly_next_end) > 0);
      if (load && !lone && last_end_known) assert (time_diff(u_dut.dly_new_start, last_end) > 0);
      if (load) assert (!u_dut.dly_open || close);

      // partners lie in their interval, ends included
      if (consume && u_dut.dly_partner) begin
        if (load) begin
          assert (time_diff(u_dut.dly_time, u_dut.dly_new_start) >= 0);
          assert (time_diff(u_dut.dly_time, u_dut.dly_new_end) <= 0);
        end else begin
          assert (u_dut.dly_open);
          assert (time_diff(u_dut.dly_time, u_dut.dly_start) >= 0);
          assert (time_diff(u_dut.dly_time, u_dut.dly_end) <= 0);
        end
      end

      // a full queue stalls the prompt window for a bounded time
      assert (stall_cycles <= STALL_BOUND);
      if (stalled) assert (int'(stall_cycles) + int'(elem_level) <= ELEM_DEPTH + 2);

      // nothing lost under back-pressure: one step a cycle while there is room
      if (stalled && room_two) assert (consume || load || lone);
    end
  end

  // Invariants that let induction close
  always_comb begin
    if (checking) begin
      assert (queue_wr == 4'(slot(queue_rd, int'(queue_level))));
      assert (elem_wr == 4'(elem_slot(elem_rd, int'(elem_level))));
      assert (u_dut.dly_eq_valid == (elem_level != 0));
      for (int k = 0; k < OPENER_DEPTH; k++) begin
        if (k < queue_level) begin
          assert (entry_start(slot(queue_rd, k)) == entry_time(slot(queue_rd, k)) + cfg_delay);
          assert (entry_end(
              slot(queue_rd, k)
          ) == entry_time(
              slot(queue_rd, k)
          ) + 27'(cfg_delay + cfg_window));
          if (u_dut.dly_ends == 0) begin
            assert (time_diff(entry_time(slot(queue_rd, k)), first_time) >= 0);
            assert (time_diff(entry_time(slot(queue_rd, k)), first_time) < SPAN_LIMIT);
          end
        end
        if (k + 1 < queue_level) begin
          assert (time_diff(entry_time(slot(queue_rd, k + 1)), entry_time(slot(queue_rd, k))) >
                  $signed({11'd0, cfg_window}));
        end
      end
      // after END has been taken and before the next element, nothing is held
      if (!last_known && u_dut.dly_ends == 0) begin
        assert (queue_level == 0 && !u_dut.dly_open && !pending && elem_level == 0);
        assert (!last_end_known && !last_opener_known);
      end
      assert (int'(u_dut.dly_ends) == ends_held);
      if (u_dut.dly_ends != 0) assert (!last_opener_known && !pending && !last_known);
      if (u_dut.dly_open && u_dut.dly_ends == 0) begin
        assert (last_opener_known);
        assert (time_diff(last_opener, open_opener) >= 0);
        if (queue_level == 0 && !pending) assert (last_opener == open_opener);
      end
      if (queue_level != 0 && !pending && u_dut.dly_ends == 0) assert (last_opener == tail_time);
      if (last_known) begin
        assert (time_diff(last_time, first_time) >= 0);
        assert (time_diff(last_time, first_time) < SPAN_LIMIT);
      end
      if (last_end_in_fifo) assert (!last_known);
      if (pending) assert (last_known);
      if (!last_known && u_dut.dly_ends != 0) assert (last_end_in_fifo);
      if (u_dut.dly_ends == 0) begin
        for (int k = 0; k < ELEM_DEPTH; k++) begin
          if (k < elem_level) begin
            assert (time_diff(elem_time_at(k), first_time) >= 0);
            assert (time_diff(elem_time_at(k), first_time) < SPAN_LIMIT);
            assert (time_diff(last_time, elem_time_at(k)) >= 0);
          end
        end
        for (int k = 0; k < OPENER_DEPTH; k++) begin
          if (k < queue_level) assert (time_diff(last_time, entry_time(slot(queue_rd, k))) >= 0);
        end
      end
      if (queue_level != 0 && last_opener_known && u_dut.dly_ends == 0) begin
        assert (time_diff(last_opener, tail_time) >= 0);
      end
      if (queue_level != 0 && last_end_known) begin
        assert (time_diff(entry_start(int'(queue_rd)), last_end) > 0);
      end
      if (pending && last_end_known && u_dut.dly_ends == 0) begin
        assert (time_diff(pending_time + cfg_delay, last_end) > 0);
      end
      if (u_dut.dly_ends == 0 && (last_end_known || queue_level != 0 || u_dut.dly_open)) begin
        assert (last_opener_known);
      end
      if (last_opener_known && u_dut.dly_ends == 0) begin
        assert (time_diff(last_opener, first_time) >= 0);
        assert (time_diff(last_opener, first_time) < SPAN_LIMIT);
        assert (time_diff(last_time, last_opener) >= 0);
      end
      if (last_end_known && u_dut.dly_ends == 0) begin
        assert (time_diff(last_end, first_time) > 0);
        assert (time_diff(last_end, first_time) < SPAN_LIMIT + 64);
      end
      if (last_end_known && last_opener_known && u_dut.dly_ends == 0) begin
        assert (time_diff(last_opener + 27'(cfg_delay + cfg_window), last_end) >= 0);
      end
      if (u_dut.dly_open) begin
        assert (u_dut.dly_count != 0 && u_dut.dly_count <= MULT_MAX);
        if (u_dut.dly_overflow) assert (u_dut.dly_count == MULT_MAX);
        assert (u_dut.dly_start == open_opener + cfg_delay);
        assert (u_dut.dly_end == open_opener + 27'(cfg_delay + cfg_window));
        if (u_dut.dly_ends == 0) begin
          assert (time_diff(open_opener, first_time) >= 0);
          assert (time_diff(open_opener, first_time) < SPAN_LIMIT);
        end
        if (queue_level != 0) begin
          assert (time_diff(head_time, open_opener) > $signed({11'd0, cfg_window}));
        end
        if (last_end_known) assert (last_end == u_dut.dly_end);
      end
      for (int k = 0; k < ELEM_DEPTH; k++) begin
        if (k < elem_level) assert (elem_kind_at(k) != 2'b11);
      end
      if (pending) begin
        assert (last_opener_known && last_opener == pending_time);
        assert (last_time == pending_time);
        if (u_dut.dly_ends == 0) begin
          assert (time_diff(pending_time, first_time) >= 0);
          assert (time_diff(pending_time, first_time) < SPAN_LIMIT);
        end
        if (queue_level != 0 && u_dut.dly_ends == 0) begin
          assert (time_diff(pending_time, tail_time) > $signed({11'd0, cfg_window}));
        end
        if (u_dut.dly_open && u_dut.dly_ends == 0) begin
          assert (time_diff(pending_time, open_opener) > $signed({11'd0, cfg_window}));
        end
        // the pending opener sits at the tail of the element FIFO until it is
        // taken, and it cannot be taken while the queue is full
        if (u_dut.dly_ends == 0 && elem_level != 0) begin
          assert (elem_tail == pending_elem[AO_EL_W-1:0]);
        end
        if (u_dut.dly_ends == 0 && queue_full) assert (elem_level != 0);
      end
      if (stalled) begin
        assert (time_diff(pending_time, head_end) > 0);
        if (u_dut.dly_open) assert (time_diff(pending_time, u_dut.dly_end) > 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (consume && u_dut.dly_partner && load);
      cover (close && u_dut.dly_overflow);
      cover (close && lone && load && consume);
    end
  end

endmodule
