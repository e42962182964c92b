// =============================================================================
// ao_sorter_window.v : prompt coincidence window and time marks
// =============================================================================

module ao_sorter_window #(
    parameter integer MULT_MAX = 4,
    parameter integer GROUP_DEPTH = 12
) (
    clk,
    rst_n,
    cfg_window,
    cfg_mark_shift,
    win_valid,
    win_ready,
    win_elem,
    op_valid,
    op_ready,
    op_elem,
    grp_valid,
    grp_ready,
    grp_item,
    win_single,
    win_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer GI_W = AO_GI_MEMBER_LSB + MULT_MAX * AO_MEMBER_W;
  localparam integer TIME_W = AO_SO_TIME_W;
  localparam integer T48_W = AO_SO_TIME48_W;
  localparam integer WRAP_W = AO_SO_WRAP_W;
  localparam integer COUNT_W = AO_GI_COUNT_W;
  localparam integer SHIFT_W = AO_SO_SHIFT_W;

  // Group buffer: every element pushes at most two items (a group and a mark,
  // or a group and END). Its depth rides out the pair former's multiples.
  localparam integer OUT_DEPTH = GROUP_DEPTH;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] PUSH_TWO = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_SO_WINDOW_W-1:0] cfg_window;
  input wire [SHIFT_W-1:0] cfg_mark_shift;

  input wire win_valid;
  output wire win_ready;
  input wire [AO_ME_W-1:0] win_elem;

  output wire op_valid;
  input wire op_ready;
  output wire [AO_ME_W-1:0] op_elem;

  output wire grp_valid;
  input wire grp_ready;
  output wire [GI_W-1:0] grp_item;

  output wire win_single;
  output wire win_idle;

  // ---------------------------------------------------------------------------
  // Stage 0: element register, wrap count and end time
  // ---------------------------------------------------------------------------
  reg win_valid_s0;
  reg [AO_ME_W-1:0] win_elem_s0;
  reg [TIME_W-1:0] win_end_s0;
  reg [WRAP_W-1:0] win_wrap_s0;

  reg [TIME_W-1:0] win_prev_time;
  reg [WRAP_W-1:0] win_wrap;
  reg [WRAP_W-1:0] win_wrap_next;

  wire win_take;
  wire win_advance_s0;
  wire [1:0] win_in_kind;
  wire [TIME_W-1:0] win_in_time;
  wire win_in_end;
  wire win_in_wraps;

  assign win_ready = ~win_valid_s0 | win_advance_s0;
  assign win_take = win_valid & win_ready;

  assign win_in_kind = win_elem[AO_EL_KIND_LSB+:2];
  assign win_in_time = win_elem[AO_EL_TIME_LSB+:TIME_W];
  assign win_in_end = win_in_kind == AO_EL_KIND_END;
  assign win_in_wraps = win_in_time < win_prev_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s0 <= 1'b0;
    end else if (win_ready) begin
      win_valid_s0 <= win_valid;
    end
  end

  always @(posedge clk) begin
    if (win_take) begin
      win_elem_s0 <= win_elem;
      win_end_s0  <= win_in_time + {{(TIME_W - AO_SO_WINDOW_W) {1'b0}}, cfg_window};
      win_wrap_s0 <= win_in_wraps ? win_wrap_next : win_wrap;
    end
  end

  // The wrap count and its successor are both held, so the incrementer stays
  // off the path from the merged element.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_prev_time <= {TIME_W{1'b0}};
      win_wrap      <= {WRAP_W{1'b0}};
      win_wrap_next <= {{(WRAP_W - 1) {1'b0}}, 1'b1};
    end else if (win_take) begin
      if (win_in_end) begin
        win_prev_time <= {TIME_W{1'b0}};
        win_wrap      <= {WRAP_W{1'b0}};
        win_wrap_next <= {{(WRAP_W - 1) {1'b0}}, 1'b1};
      end else begin
        win_prev_time <= win_in_time;
        if (win_in_wraps) begin
          win_wrap      <= win_wrap_next;
          win_wrap_next <= win_wrap_next + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: window decision
  // ---------------------------------------------------------------------------
  reg win_open;
  reg [TIME_W-1:0] win_end;
  reg [COUNT_W-1:0] win_count;
  reg win_overflow;
  reg [MULT_MAX*AO_MEMBER_W-1:0] win_members;

  wire [1:0] win_kind_s0;
  wire [TIME_W-1:0] win_time_s0;
  wire [AO_MEMBER_W-1:0] win_member_s0;
  wire win_single_s0;
  wire win_end_elem_s0;
  wire [TIME_W-1:0] win_left_s0;
  wire win_past_s0;
  wire win_closes_s0;
  wire win_opens_s0;
  wire win_joins_s0;
  wire win_marks_s0;
  wire [1:0] win_items_s0;
  wire win_room_s0;

  assign win_kind_s0 = win_elem_s0[AO_EL_KIND_LSB+:2];
  assign win_time_s0 = win_elem_s0[AO_EL_TIME_LSB+:TIME_W];
  assign win_member_s0 = win_elem_s0[AO_MEMBER_W-1:0];
  assign win_single_s0 = win_kind_s0 == AO_EL_KIND_SINGLE;
  assign win_end_elem_s0 = win_kind_s0 == AO_EL_KIND_END;

  // One signed subtraction against the end time held since the group opened
  assign win_left_s0 = win_end - win_time_s0;
  assign win_past_s0 = win_left_s0[TIME_W-1];

  assign win_closes_s0 = win_open & (win_past_s0 | win_end_elem_s0);
  assign win_opens_s0 = win_single_s0 & (~win_open | win_past_s0);
  assign win_joins_s0 = win_single_s0 & win_open & ~win_past_s0;

  // Items pushed by this element, a group first
  reg [OUT_COUNT_W-1:0] win_out_count;

  assign win_items_s0 = {1'b0, win_closes_s0} + {1'b0, win_marks_s0 | win_end_elem_s0};
  assign win_room_s0 = ({{(OUT_COUNT_W - 1) {1'b0}}, win_items_s0} + {1'b0, win_out_count}) <=
      OUT_DEPTH[OUT_COUNT_W:0];

  // The opener is offered to the delayed window only when the element can
  // otherwise advance, so a queue write is never repeated.
  assign op_valid = win_valid_s0 & win_opens_s0 & win_room_s0;
  assign op_elem = win_elem_s0;
  assign win_advance_s0 = win_valid_s0 & win_room_s0 & (~win_opens_s0 | op_ready);

  assign win_single = win_advance_s0 & win_single_s0;

  // Group capture
  integer member;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open     <= 1'b0;
      win_count    <= {COUNT_W{1'b0}};
      win_overflow <= 1'b0;
    end else if (win_advance_s0) begin
      if (win_opens_s0) begin
        win_open     <= 1'b1;
        win_count    <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        win_overflow <= 1'b0;
      end else if (win_closes_s0) begin
        win_open <= 1'b0;
      end else if (win_joins_s0) begin
        if (win_count == MULT_MAX[COUNT_W-1:0]) begin
          win_overflow <= 1'b1;
        end else begin
          win_count <= win_count + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (win_advance_s0 && win_opens_s0) begin
      win_end <= win_end_s0;
    end
  end

  always @(posedge clk) begin
    for (member = 0; member < MULT_MAX; member = member + 1) begin
      if (win_advance_s0 && win_opens_s0 && (member == 0)) begin
        win_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= win_member_s0;
      end else if (win_advance_s0 && win_joins_s0 && (win_count == member[COUNT_W-1:0])) begin
        win_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= win_member_s0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time marks
  // ---------------------------------------------------------------------------
  // The mark period is compared as the opener's 48-bit time with the bits
  // below MARK_SHIFT cleared, which equals the index times 2^MARK_SHIFT.
  reg win_mark_seeded;
  reg [SHIFT_W-1:0] win_mark_shift_seed;
  reg [T48_W-1:0] win_mark_base;

  wire [T48_W-1:0] win_mark_mask;
  wire [T48_W-1:0] win_mark_time_s0;
  wire win_mark_on;
  wire win_mark_known;

  assign win_mark_mask = {T48_W{1'b1}} << cfg_mark_shift;
  assign win_mark_time_s0 = {win_wrap_s0, win_time_s0} & win_mark_mask;
  assign win_mark_on = cfg_mark_shift != {SHIFT_W{1'b0}};
  assign win_mark_known = win_mark_seeded & (win_mark_shift_seed == cfg_mark_shift);
  assign win_marks_s0 = win_opens_s0 & win_mark_on & win_mark_known &
      (win_mark_time_s0 != win_mark_base);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_mark_seeded     <= 1'b0;
      win_mark_shift_seed <= {SHIFT_W{1'b0}};
      win_mark_base       <= {T48_W{1'b0}};
    end else if (win_advance_s0) begin
      if (win_end_elem_s0) begin
        win_mark_seeded <= 1'b0;
      end else if (win_opens_s0 && win_mark_on) begin
        win_mark_seeded     <= 1'b1;
        win_mark_shift_seed <= cfg_mark_shift;
        win_mark_base       <= win_mark_time_s0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group items
  // ---------------------------------------------------------------------------
  wire [GI_W-1:0] win_group_item;
  wire [GI_W-1:0] win_mark_item;
  wire [GI_W-1:0] win_end_item;
  wire [GI_W-1:0] win_first_item;
  wire [GI_W-1:0] win_second_item;

  assign win_group_item = {win_members, {T48_W{1'b0}}, win_count, win_overflow, AO_GI_KIND_GROUP};
  assign win_mark_item = {
    {(MULT_MAX * AO_MEMBER_W) {1'b0}}, win_mark_time_s0, {COUNT_W{1'b0}}, 1'b0, AO_GI_KIND_MARK
  };
  assign win_end_item = {{(GI_W - 2) {1'b0}}, AO_GI_KIND_END};

  assign win_first_item = win_closes_s0 ? win_group_item :
      win_end_elem_s0 ? win_end_item : win_mark_item;
  assign win_second_item = win_end_elem_s0 ? win_end_item : win_mark_item;

  // ---------------------------------------------------------------------------
  // Group buffer
  // ---------------------------------------------------------------------------
  reg [GI_W-1:0] win_out_item[0:OUT_DEPTH-1];

  wire win_pop;
  wire [OUT_COUNT_W-1:0] win_push_count;
  wire [OUT_COUNT_W-1:0] win_out_kept;

  assign grp_valid = win_out_count != {OUT_COUNT_W{1'b0}};
  assign grp_item = win_out_item[0];
  assign win_pop = grp_valid & grp_ready;
  assign win_push_count = win_advance_s0 ? {{(OUT_COUNT_W - 2) {1'b0}}, win_items_s0} :
      {OUT_COUNT_W{1'b0}};
  assign win_out_kept = win_out_count - {{(OUT_COUNT_W - 1) {1'b0}}, win_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_out_count <= {OUT_COUNT_W{1'b0}};
    end else begin
      win_out_count <= win_out_kept + win_push_count;
    end
  end

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (slot[OUT_COUNT_W-1:0] < win_out_kept) begin
        if (win_pop) begin
          win_out_item[slot] <= win_out_item[(slot+1)%OUT_DEPTH];
        end
      end else if (slot[OUT_COUNT_W-1:0] == win_out_kept) begin
        if (win_push_count != {OUT_COUNT_W{1'b0}}) begin
          win_out_item[slot] <= win_first_item;
        end
      end else if (slot[OUT_COUNT_W-1:0] == win_out_kept + 1'b1) begin
        if (win_push_count == PUSH_TWO) begin
          win_out_item[slot] <= win_second_item;
        end
      end
    end
  end

  assign win_idle = ~win_valid_s0 & ~win_open & (win_out_count == {OUT_COUNT_W{1'b0}});

endmodule
