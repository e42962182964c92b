// =============================================================================
// ao_sorter_window_formal.sv : prompt window grouping and order proof
// =============================================================================
module ao_sorter_window_formal #(
    parameter int MULT_MAX    = 3,
    parameter int GROUP_DEPTH = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_window_in,
    input logic [ 4:0] cfg_mark_shift_in,
    input logic        win_valid,
    input logic [58:0] win_elem,
    input logic        op_ready,
    input logic        grp_ready
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GI_W = AO_GI_MEMBER_LSB + MULT_MAX * AO_MEMBER_W;
  localparam int TIME_W = AO_SO_TIME_W;
  localparam int T48_W = AO_SO_TIME48_W;
  localparam int WRAP_W = AO_SO_WRAP_W;
  localparam int COUNT_W = AO_GI_COUNT_W;
  localparam int TALLY_W = 8;
  localparam int SHADOW = GROUP_DEPTH;


  logic [AO_SO_WINDOW_W-1:0] cfg_window;
  logic [AO_SO_SHIFT_W-1:0] cfg_mark_shift;

  // Registers hold one value for the whole run. They are taken from free
  // inputs in the first cycle, because this front end does not read the
  // anyconst attribute.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) begin
    if (!started) begin
      cfg_window <= cfg_window_in;
      cfg_mark_shift <= cfg_mark_shift_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic               win_ready;
  logic               op_valid;
  logic [AO_ME_W-1:0] op_elem;
  logic               grp_valid;
  logic [   GI_W-1:0] grp_item;
  logic               win_single;
  logic               win_idle;

  ao_sorter_window #(
      .MULT_MAX   (MULT_MAX),
      .GROUP_DEPTH(GROUP_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_window    (cfg_window),
      .cfg_mark_shift(cfg_mark_shift),
      .win_valid     (win_valid),
      .win_ready     (win_ready),
      .win_elem      (win_elem),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_elem       (op_elem),
      .grp_valid     (grp_valid),
      .grp_ready     (grp_ready),
      .grp_item      (grp_item),
      .win_single    (win_single),
      .win_idle      (win_idle)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire checking = started && rst_n;

  function automatic logic signed [TIME_W-1:0] time_diff(input logic [TIME_W-1:0] a,
                                                         input logic [TIME_W-1:0] b);
    time_diff = a - b;
  endfunction

  // ---------------------------------------------------------------------------
  // Merged stream rules
  // ---------------------------------------------------------------------------
  // Elements are time-ordered and close enough that every compare is exact.
  // The harness checks the stage register against the element it took.
  wire                take = win_valid && win_ready;
  wire  [        1:0] in_kind = win_elem[AO_EL_KIND_LSB+:2];
  wire  [ TIME_W-1:0] in_time = win_elem[AO_EL_TIME_LSB+:TIME_W];

  logic [ TIME_W-1:0] last_time;
  logic               last_known;
  logic [ TIME_W-1:0] first_time;
  logic [AO_ME_W-1:0] stage_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_known <= 1'b0;
      last_time  <= '0;
      first_time <= '0;
    end else if (take) begin
      last_known <= in_kind != AO_EL_KIND_END;
      last_time  <= in_time;
      if (!last_known) first_time <= in_time;
    end
  end

  always_ff @(posedge clk) begin
    if (take) stage_copy <= win_elem;
  end

  // Model state, updated as the design decides each element
  logic                   model_open;
  logic [     TIME_W-1:0] model_t0;
  logic [    TALLY_W-1:0] model_size;
  logic [    COUNT_W-1:0] model_held;
  logic                   model_over;
  logic [AO_MEMBER_W-1:0] model_member    [MULT_MAX];
  logic [     TIME_W-1:0] model_prev;
  logic [     WRAP_W-1:0] model_wrap;
  logic                   model_seeded;
  logic [      T48_W-1:0] model_index;
  logic [    TALLY_W-1:0] singles_taken;
  logic [    TALLY_W-1:0] singles_grouped;

  always_comb begin
    if (started && rst_n) begin
      assume (in_kind != 2'b11);
      if (win_valid && last_known && in_kind != AO_EL_KIND_END) begin
        assume (time_diff(in_time, last_time) >= 0);
        assume (time_diff(in_time, last_time) < (1 << 22));
      end
      if (win_valid && last_known && in_kind != AO_EL_KIND_END) begin
        assume (time_diff(in_time, first_time) >= 0);
        assume (time_diff(in_time, first_time) < (1 << 22));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference window on the rule d(time, t0) <= WINDOW
  // ---------------------------------------------------------------------------
  wire advance = u_dut.win_advance_s0;
  wire [AO_ME_W-1:0] elem = u_dut.win_elem_s0;
  wire [1:0] kind = elem[AO_EL_KIND_LSB+:2];
  wire [TIME_W-1:0] time_now = elem[AO_EL_TIME_LSB+:TIME_W];
  wire single = kind == AO_EL_KIND_SINGLE;
  wire is_end = kind == AO_EL_KIND_END;
  wire past = model_open && !is_end && (time_diff(
      time_now, model_t0
  ) > $signed(
      {1'b0, cfg_window}
  ));
  wire model_closes = model_open && (past || is_end);
  wire model_opens = single && (!model_open || past);
  wire model_joins = single && model_open && !past;
  wire [WRAP_W-1:0] wrap_now = (!is_end && time_now < model_prev) ? model_wrap + 1'b1 : model_wrap;
  wire [T48_W-1:0] time48 = {wrap_now, time_now};
  wire [T48_W-1:0] index_now = time48 >> cfg_mark_shift;
  wire model_marks = model_opens && cfg_mark_shift != 0 && model_seeded && index_now != model_index;

  // Expected items, a group first
  logic [GI_W-1:0] group_expected;
  logic [GI_W-1:0] mark_expected;
  logic [GI_W-1:0] end_expected;

  always_comb begin
    group_expected = '0;
    group_expected[AO_GI_KIND_LSB+:2] = AO_GI_KIND_GROUP;
    group_expected[AO_GI_OVERFLOW] = model_over;
    group_expected[AO_GI_COUNT_LSB+:COUNT_W] = model_held;
    for (int k = 0; k < MULT_MAX; k++) begin
      if (k < model_held) begin
        group_expected[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+:AO_MEMBER_W] = model_member[k];
      end
    end
    mark_expected = '0;
    mark_expected[AO_GI_KIND_LSB+:2] = AO_GI_KIND_MARK;
    mark_expected[AO_GI_MARK_LSB+:T48_W] = index_now << cfg_mark_shift;
    end_expected = '0;
    end_expected[AO_GI_KIND_LSB+:2] = AO_GI_KIND_END;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open      <= 1'b0;
      model_size      <= '0;
      model_held      <= '0;
      model_over      <= 1'b0;
      model_prev      <= '0;
      model_wrap      <= '0;
      model_seeded    <= 1'b0;
      model_index     <= '0;
      singles_taken   <= '0;
      singles_grouped <= '0;
    end else if (advance) begin
      if (is_end) begin
        model_prev   <= '0;
        model_wrap   <= '0;
        model_seeded <= 1'b0;
      end else begin
        model_prev <= time_now;
        model_wrap <= wrap_now;
      end
      if (model_closes) singles_grouped <= singles_grouped + model_size;
      if (single) singles_taken <= singles_taken + 1'b1;
      if (model_opens) begin
        model_open <= 1'b1;
        model_t0 <= time_now;
        model_size <= 1;
        model_held <= 1;
        model_over <= 1'b0;
        model_member[0] <= elem[AO_MEMBER_W-1:0];
        if (cfg_mark_shift != 0) begin
          model_seeded <= 1'b1;
          model_index  <= index_now;
        end
      end else if (model_joins) begin
        model_size <= model_size + 1'b1;
        if (model_held == MULT_MAX) model_over <= 1'b1;
        else model_held <= model_held + 1'b1;
        for (int k = 1; k < MULT_MAX; k++) begin
          if (k == model_held) model_member[k] <= elem[AO_MEMBER_W-1:0];
        end
      end else if (model_closes) begin
        model_open <= 1'b0;
        model_size <= '0;
      end
    end
  end

  // Member slots past the count carry no meaning and are left out of compares
  function automatic logic [GI_W-1:0] held_part(input logic [GI_W-1:0] item);
    held_part = item;
    for (int k = 0; k < MULT_MAX; k++) begin
      if (k >= item[AO_GI_COUNT_LSB+:COUNT_W])
        held_part[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+:AO_MEMBER_W] = '0;
    end
  endfunction

  // Shadow of the group buffer
  logic [GI_W-1:0] shadow_item[SHADOW];
  logic [2:0] shadow_count;

  wire pop = grp_valid && grp_ready;
  wire [1:0] push_count = !advance ? 2'd0 : 2'(model_closes) + 2'(model_marks || is_end);
  wire [GI_W-1:0]  first_expected = model_closes ? group_expected :
      is_end ? end_expected : mark_expected;
  wire [GI_W-1:0] second_expected = is_end ? end_expected : mark_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      logic [2:0] kept;
      kept = shadow_count - 3'(pop);
      for (int k = 0; k < SHADOW; k++) begin
        if (pop && k + 1 < SHADOW) shadow_item[k] <= shadow_item[k+1];
      end
      if (push_count != 0 && kept < SHADOW) shadow_item[kept] <= first_expected;
      if (push_count == 2 && kept + 1 < SHADOW) shadow_item[kept+1] <= second_expected;
      shadow_count <= kept + 3'(push_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      // the design's decision is the rule's
      if (advance) begin
        assert (u_dut.win_opens_s0 == model_opens);
        assert (u_dut.win_joins_s0 == model_joins);
        assert (u_dut.win_closes_s0 == model_closes);
        assert (u_dut.win_marks_s0 == model_marks);
      end

      // every single lies in exactly one group
      assert (singles_taken == singles_grouped + (model_open ? model_size : '0));
      assert (u_dut.win_open == model_open);
      if (model_open) begin
        assert (model_held != 0 && model_held <= MULT_MAX);
        if (model_over)
          assert (model_held == MULT_MAX);
          else assert (model_size == TALLY_W'(model_held));
        assert (u_dut.win_count == group_expected[AO_GI_COUNT_LSB+:COUNT_W]);
        assert (u_dut.win_overflow == group_expected[AO_GI_OVERFLOW]);
        assert (u_dut.win_end == model_t0 + cfg_window);
        for (int k = 0; k < MULT_MAX; k++) begin
          if (k < model_held) begin
            assert (u_dut.win_members[k*AO_MEMBER_W+:AO_MEMBER_W] == model_member[k]);
          end
        end
      end
      assert (win_single == (advance && single));

      // the opener goes to the delayed window in the cycle its group opens
      assert ((op_valid && op_ready) == (advance && model_opens));
      if (op_valid) assert (op_elem == elem);

      // nothing lost or reordered under back-pressure
      assert (shadow_count == 3'(u_dut.win_out_count));
      assert (shadow_count <= GROUP_DEPTH);
      if (grp_valid) assert (held_part(grp_item) == shadow_item[0]);
      for (int k = 1; k < GROUP_DEPTH; k++) begin
        if (k < shadow_count) assert (held_part(u_dut.win_out_item[k]) == shadow_item[k]);
      end

      // stage register and wrap count
      if (u_dut.win_valid_s0) begin
        assert (elem == stage_copy);
        assert (u_dut.win_end_s0 == time_now + cfg_window);
        if (!is_end) assert (u_dut.win_wrap_s0 == wrap_now);
        if (is_end) begin
          assert (u_dut.win_prev_time == '0);
          assert (u_dut.win_wrap == '0);
        end else begin
          assert (u_dut.win_prev_time == time_now);
          assert (u_dut.win_wrap == wrap_now);
        end
      end else begin
        assert (u_dut.win_prev_time == model_prev);
        assert (u_dut.win_wrap == model_wrap);
      end
      assert (u_dut.win_wrap_next == u_dut.win_wrap + 1'b1);
      if (u_dut.win_valid_s0 && last_known) assert (last_time == time_now);
      if (!u_dut.win_valid_s0 && last_known) assert (model_prev == last_time);
      if (u_dut.win_valid_s0) assert (last_known == !is_end);
      if (!u_dut.win_valid_s0 && !last_known) assert (model_prev == '0 && model_wrap == '0);

      // stream span, which keeps every compare exact
      if (last_known) begin
        assert (time_diff(last_time, first_time) >= 0);
        assert (time_diff(last_time, first_time) < (1 << 22));
      end
      if (model_open && last_known) begin
        assert (time_diff(model_t0, first_time) >= 0);
        assert (time_diff(last_time, model_t0) >= 0);
      end
      if (!last_known && !u_dut.win_valid_s0) assert (!model_open);

      // mark period index
      if (cfg_mark_shift != 0) begin
        assert (u_dut.win_mark_seeded == model_seeded);
        if (model_seeded) begin
          assert (u_dut.win_mark_shift_seed == cfg_mark_shift);
          assert (u_dut.win_mark_base == (model_index << cfg_mark_shift));
          assert (((model_index << cfg_mark_shift) >> cfg_mark_shift) == model_index);
        end
      end
      assert (win_idle == (!u_dut.win_valid_s0 && !model_open && shadow_count == 0));
    end
  end

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (advance && model_closes && model_over);
      cover (advance && model_marks && model_closes);
      cover (advance && is_end && model_open && shadow_count == 0);
      cover (op_valid && !op_ready);
    end
  end

endmodule
