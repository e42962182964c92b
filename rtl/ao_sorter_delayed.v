// =============================================================================
// ao_sorter_delayed.v : delayed coincidence window and opener queue
// =============================================================================

module ao_sorter_delayed #(
    parameter integer MULT_MAX     = 4,
    parameter integer OPENER_DEPTH = 32,
    parameter integer ELEM_DEPTH   = 16,
    parameter integer GROUP_DEPTH  = 12
) (
    clk,
    rst_n,
    cfg_window,
    cfg_delay,
    op_valid,
    op_ready,
    op_elem,
    dly_valid,
    dly_ready,
    dly_elem,
    grp_valid,
    grp_ready,
    grp_item,
    dly_idle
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
  localparam integer COUNT_W = AO_GI_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;

  // An opener entry holds the opener and its interval ends
  localparam integer OQ_START_LSB = AO_MEMBER_W;
  localparam integer OQ_END_LSB = OQ_START_LSB + TIME_W;
  localparam integer OQ_W = OQ_END_LSB + TIME_W;

  localparam integer END_COUNT_W = $clog2(ELEM_DEPTH + 1);

  // Group buffer, at most one item a cycle. Its depth rides out the pair
  // former's multiples.
  localparam integer OUT_DEPTH = GROUP_DEPTH;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] PUSH_TWO = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_SO_WINDOW_W-1:0] cfg_window;
  input wire [AO_SO_DELAY_W-1:0] cfg_delay;

  input wire op_valid;
  output wire op_ready;
  // The input index is not needed past the merge
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AO_ME_W-1:0] op_elem;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire dly_valid;
  output wire dly_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AO_ME_W-1:0] dly_elem;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire grp_valid;
  input wire grp_ready;
  output wire [GI_W-1:0] grp_item;

  output wire dly_idle;

  // ---------------------------------------------------------------------------
  // Opener queue
  // ---------------------------------------------------------------------------
  wire [TIME_W-1:0] dly_op_time;
  wire [OQ_W-1:0] dly_op_entry;
  wire dly_oq_full;
  wire dly_oq_pop;
  wire dly_oq_valid;
  wire [OQ_W-1:0] dly_oq_head;
  wire dly_oq_pop_second;
  wire dly_oq_valid_second;
  wire [OQ_W-1:0] dly_oq_head_second;
  wire dly_oq_two;
  wire dly_oq_empty;

  assign dly_op_time = op_elem[AO_EL_TIME_LSB+:TIME_W];
  assign dly_op_entry = {
    dly_op_time + {{(TIME_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay} +
        {{(TIME_W - AO_SO_WINDOW_W) {1'b0}}, cfg_window},
    dly_op_time + {{(TIME_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay},
    op_elem[AO_MEMBER_W-1:0]
  };
  // Openers that follow an END wait until the delayed side has taken it, so
  // END closes only the intervals of its own acquisition.
  reg [END_COUNT_W-1:0] dly_ends;

  wire dly_end_in;
  wire dly_end_taken;

  assign dly_end_in = dly_valid & dly_ready & (dly_elem[AO_EL_KIND_LSB+:2] == AO_EL_KIND_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_ends <= {END_COUNT_W{1'b0}};
    end else begin
      dly_ends <= dly_ends + {{(END_COUNT_W - 1) {1'b0}}, dly_end_in} -
          {{(END_COUNT_W - 1) {1'b0}}, dly_end_taken};
    end
  end

  assign op_ready = ~dly_oq_full & (dly_ends == {END_COUNT_W{1'b0}});

  ao_sorter_queue #(
      .WIDTH(OQ_W),
      .DEPTH(OPENER_DEPTH)
  ) u_opener_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_push        (op_valid & op_ready),
      .q_push_data   (dly_op_entry),
      .q_full        (dly_oq_full),
      .q_pop         (dly_oq_pop),
      .q_valid       (dly_oq_valid),
      .q_head        (dly_oq_head),
      .q_pop_second  (dly_oq_pop_second),
      .q_valid_second(dly_oq_valid_second),
      .q_head_second (dly_oq_head_second),
      .q_two         (dly_oq_two),
      .q_empty       (dly_oq_empty)
  );

  // ---------------------------------------------------------------------------
  // Element FIFO
  // ---------------------------------------------------------------------------
  wire dly_eq_full;
  wire dly_eq_pop;
  wire dly_eq_valid;
  wire [AO_EL_W-1:0] dly_eq_head;

  // The element FIFO is read one word at a time
  /* verilator lint_off UNUSEDSIGNAL */
  wire dly_eq_valid_second;
  wire [AO_EL_W-1:0] dly_eq_head_second;
  wire dly_eq_two;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dly_eq_empty;

  assign dly_ready = ~dly_eq_full;

  ao_sorter_queue #(
      .WIDTH(AO_EL_W),
      .DEPTH(ELEM_DEPTH)
  ) u_elem_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_push        (dly_valid),
      .q_push_data   (dly_elem[AO_EL_W-1:0]),
      .q_full        (dly_eq_full),
      .q_pop         (dly_eq_pop),
      .q_valid       (dly_eq_valid),
      .q_head        (dly_eq_head),
      .q_pop_second  (1'b0),
      .q_valid_second(dly_eq_valid_second),
      .q_head_second (dly_eq_head_second),
      .q_two         (dly_eq_two),
      .q_empty       (dly_eq_empty)
  );

  // ---------------------------------------------------------------------------
  // Interval tests
  // ---------------------------------------------------------------------------
  // The open interval is held in registers, and the two oldest queue entries
  // are tested in the same cycle. An element can so close the open interval
  // and the next one (which then holds no partner) and still join the third.
  reg dly_open;
  reg [TIME_W-1:0] dly_start;
  reg [TIME_W-1:0] dly_end;
  reg [COUNT_W-1:0] dly_count;
  reg dly_overflow;
  reg [MULT_MAX*AO_MEMBER_W-1:0] dly_members;

  wire [1:0] dly_kind;
  wire [TIME_W-1:0] dly_time;
  wire [AO_MEMBER_W-1:0] dly_member;
  wire dly_single;
  wire dly_end_elem;

  assign dly_kind = dly_eq_head[AO_EL_KIND_LSB+:2];
  assign dly_time = dly_eq_head[AO_EL_TIME_LSB+:TIME_W];
  assign dly_member = dly_eq_head[AO_MEMBER_W-1:0];
  assign dly_single = dly_kind == AO_EL_KIND_SINGLE;
  assign dly_end_elem = dly_kind == AO_EL_KIND_END;

  // Open interval
  wire [TIME_W-1:0] dly_open_left;
  wire [TIME_W-1:0] dly_open_into;
  wire dly_open_past;
  wire dly_open_in;

  assign dly_open_left = dly_end - dly_time;
  assign dly_open_into = dly_time - dly_start;
  assign dly_open_past = dly_end_elem | dly_open_left[TIME_W-1];
  assign dly_open_in   = dly_single & ~dly_open_past & ~dly_open_into[TIME_W-1];

  // Queue head
  wire [AO_MEMBER_W-1:0] dly_next_member;
  wire [TIME_W-1:0] dly_next_start;
  wire [TIME_W-1:0] dly_next_end;
  wire [TIME_W-1:0] dly_next_left;
  wire [TIME_W-1:0] dly_next_into;
  wire dly_next_past;
  wire dly_next_in;

  assign dly_next_member = dly_oq_head[AO_MEMBER_W-1:0];
  assign dly_next_start = dly_oq_head[OQ_START_LSB+:TIME_W];
  assign dly_next_end = dly_oq_head[OQ_END_LSB+:TIME_W];
  assign dly_next_left = dly_next_end - dly_time;
  assign dly_next_into = dly_time - dly_next_start;
  assign dly_next_past = dly_end_elem | dly_next_left[TIME_W-1];
  assign dly_next_in = dly_single & ~dly_next_past & ~dly_next_into[TIME_W-1];

  // Entry behind the head
  wire [AO_MEMBER_W-1:0] dly_after_member;
  wire [TIME_W-1:0] dly_after_start;
  wire [TIME_W-1:0] dly_after_end;
  wire [TIME_W-1:0] dly_after_left;
  wire [TIME_W-1:0] dly_after_into;
  wire dly_after_past;
  wire dly_after_in;

  assign dly_after_member = dly_oq_head_second[AO_MEMBER_W-1:0];
  assign dly_after_start = dly_oq_head_second[OQ_START_LSB+:TIME_W];
  assign dly_after_end = dly_oq_head_second[OQ_END_LSB+:TIME_W];
  assign dly_after_left = dly_after_end - dly_time;
  assign dly_after_into = dly_time - dly_after_start;
  assign dly_after_past = dly_end_elem | dly_after_left[TIME_W-1];
  assign dly_after_in = dly_single & ~dly_after_past & ~dly_after_into[TIME_W-1];

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  // An entry that is in the queue but not yet offered (a RAM read on its way)
  // holds the step, because the element may fall in its interval.
  reg [OUT_COUNT_W-1:0] dly_out_count;

  reg dly_close;
  reg dly_lone;
  reg dly_load_next;
  reg dly_load_after;
  reg dly_end_out;
  reg dly_take;
  reg dly_partner;
  reg [1:0] dly_items;

  wire dly_room;

  always @(*) begin
    dly_close      = 1'b0;
    dly_lone       = 1'b0;
    dly_load_next  = 1'b0;
    dly_load_after = 1'b0;
    dly_end_out    = 1'b0;
    dly_take       = 1'b0;
    dly_partner    = 1'b0;
    if (dly_open && !dly_open_past) begin
      dly_take    = 1'b1;
      dly_partner = dly_open_in;
    end else begin
      dly_close = dly_open;
      if (dly_oq_empty) begin
        dly_take    = 1'b1;
        dly_end_out = dly_end_elem;
      end else if (dly_oq_valid && !dly_next_past) begin
        dly_load_next = 1'b1;
        dly_take      = 1'b1;
        dly_partner   = dly_next_in;
      end else if (dly_oq_valid) begin
        // The head's interval passed with no element in it
        dly_lone = 1'b1;
        if (!dly_oq_two) begin
          dly_take = ~dly_end_elem;
        end else if (dly_oq_valid_second) begin
          dly_load_after = 1'b1;
          dly_take       = ~dly_after_past;
          dly_partner    = dly_after_in;
        end
      end
    end
    dly_items = {1'b0, dly_close} + {1'b0, dly_lone | dly_end_out};
  end

  assign dly_room = ({{(OUT_COUNT_W - 1) {1'b0}}, dly_items} + {1'b0, dly_out_count}) <=
      OUT_DEPTH[OUT_COUNT_W:0];

  wire dly_step;
  wire dly_load;
  wire dly_consume;
  wire [AO_MEMBER_W-1:0] dly_new_member;
  wire [TIME_W-1:0] dly_new_start;
  wire [TIME_W-1:0] dly_new_end;
  wire dly_new_in;

  assign dly_step = dly_eq_valid & dly_room;
  assign dly_load = dly_step & (dly_load_next | dly_load_after);
  assign dly_consume = dly_step & dly_take;

  assign dly_new_member = dly_load_after ? dly_after_member : dly_next_member;
  assign dly_new_start = dly_load_after ? dly_after_start : dly_next_start;
  assign dly_new_end = dly_load_after ? dly_after_end : dly_next_end;
  assign dly_new_in = dly_load_after ? dly_after_in : dly_next_in;

  assign dly_oq_pop = dly_step & (dly_load_next | dly_lone);
  assign dly_oq_pop_second = dly_step & dly_load_after;
  assign dly_eq_pop = dly_consume;
  assign dly_end_taken = dly_step & dly_end_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_open     <= 1'b0;
      dly_count    <= {COUNT_W{1'b0}};
      dly_overflow <= 1'b0;
    end else if (dly_load) begin
      dly_open     <= 1'b1;
      dly_count    <= dly_new_in ? COUNT_TWO : COUNT_ONE;
      dly_overflow <= 1'b0;
    end else if (dly_step && dly_close) begin
      dly_open <= 1'b0;
    end else if (dly_consume && dly_partner) begin
      if (dly_count == MULT_MAX[COUNT_W-1:0]) begin
        dly_overflow <= 1'b1;
      end else begin
        dly_count <= dly_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dly_load) begin
      dly_start <= dly_new_start;
      dly_end   <= dly_new_end;
    end
  end

  integer member;

  always @(posedge clk) begin
    for (member = 0; member < MULT_MAX; member = member + 1) begin
      if (dly_load) begin
        if (member == 0) begin
          dly_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= dly_new_member;
        end else if ((member == 1) && dly_new_in) begin
          dly_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= dly_member;
        end
      end else if (dly_consume && dly_partner && (dly_count == member[COUNT_W-1:0])) begin
        dly_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= dly_member;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group buffer
  // ---------------------------------------------------------------------------
  // Up to two items a cycle, the open group first
  reg [GI_W-1:0] dly_out_item[0:OUT_DEPTH-1];

  wire dly_pop;
  wire [OUT_COUNT_W-1:0] dly_push_count;
  wire [OUT_COUNT_W-1:0] dly_out_kept;
  wire [GI_W-1:0] dly_group_item;
  wire [GI_W-1:0] dly_lone_item;
  wire [GI_W-1:0] dly_end_item;
  wire [GI_W-1:0] dly_first_item;
  wire [GI_W-1:0] dly_second_item;

  assign dly_group_item = {dly_members, {T48_W{1'b0}}, dly_count, dly_overflow, AO_GI_KIND_GROUP};
  assign dly_lone_item = {
    {((MULT_MAX - 1) * AO_MEMBER_W) {1'b0}},
    dly_next_member,
    {T48_W{1'b0}},
    COUNT_ONE,
    1'b0,
    AO_GI_KIND_GROUP
  };
  assign dly_end_item = {{(GI_W - 2) {1'b0}}, AO_GI_KIND_END};
  assign dly_first_item = dly_close ? dly_group_item : dly_lone ? dly_lone_item : dly_end_item;
  assign dly_second_item = dly_lone ? dly_lone_item : dly_end_item;

  assign dly_push_count = dly_step ? {{(OUT_COUNT_W - 2) {1'b0}}, dly_items} : {OUT_COUNT_W{1'b0}};
  assign grp_valid = dly_out_count != {OUT_COUNT_W{1'b0}};
  assign grp_item = dly_out_item[0];
  assign dly_pop = grp_valid & grp_ready;
  assign dly_out_kept = dly_out_count - {{(OUT_COUNT_W - 1) {1'b0}}, dly_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_out_count <= {OUT_COUNT_W{1'b0}};
    end else begin
      dly_out_count <= dly_out_kept + dly_push_count;
    end
  end

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (slot[OUT_COUNT_W-1:0] < dly_out_kept) begin
        if (dly_pop) begin
          dly_out_item[slot] <= dly_out_item[(slot+1)%OUT_DEPTH];
        end
      end else if (slot[OUT_COUNT_W-1:0] == dly_out_kept) begin
        if (dly_push_count != {OUT_COUNT_W{1'b0}}) begin
          dly_out_item[slot] <= dly_first_item;
        end
      end else if (slot[OUT_COUNT_W-1:0] == dly_out_kept + 1'b1) begin
        if (dly_push_count == PUSH_TWO) begin
          dly_out_item[slot] <= dly_second_item;
        end
      end
    end
  end

  assign dly_idle = dly_eq_empty & dly_oq_empty & ~dly_open &
      (dly_out_count == {OUT_COUNT_W{1'b0}});

endmodule
