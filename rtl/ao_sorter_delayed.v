// =============================================================================
// ao_sorter_delayed.v : delayed coincidence window and opener queue
// =============================================================================

module ao_sorter_delayed #(
    parameter integer MULT_MAX     = 4,
    parameter integer OPENER_DEPTH = 32,
    parameter integer ELEM_DEPTH   = 16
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

  // Group buffer, at most one item a cycle
  localparam integer OUT_DEPTH = 2;
  localparam integer OUT_COUNT_W = 2;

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
      .clk        (clk),
      .rst_n      (rst_n),
      .q_push     (op_valid & op_ready),
      .q_push_data(dly_op_entry),
      .q_full     (dly_oq_full),
      .q_pop      (dly_oq_pop),
      .q_valid    (dly_oq_valid),
      .q_head     (dly_oq_head),
      .q_empty    (dly_oq_empty)
  );

  // ---------------------------------------------------------------------------
  // Element FIFO
  // ---------------------------------------------------------------------------
  wire dly_eq_full;
  wire dly_eq_pop;
  wire dly_eq_valid;
  wire [AO_EL_W-1:0] dly_eq_head;
  wire dly_eq_empty;

  assign dly_ready = ~dly_eq_full;

  ao_sorter_queue #(
      .WIDTH(AO_EL_W),
      .DEPTH(ELEM_DEPTH)
  ) u_elem_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .q_push     (dly_valid),
      .q_push_data(dly_elem[AO_EL_W-1:0]),
      .q_full     (dly_eq_full),
      .q_pop      (dly_eq_pop),
      .q_valid    (dly_eq_valid),
      .q_head     (dly_eq_head),
      .q_empty    (dly_eq_empty)
  );

  // ---------------------------------------------------------------------------
  // Interval tests
  // ---------------------------------------------------------------------------
  // The open interval is held in registers, and the queue head is tested in
  // the same cycle, so an element that closes one interval can join the next.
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

  wire [TIME_W-1:0] dly_open_left;
  wire [TIME_W-1:0] dly_open_into;
  wire dly_open_past;
  wire dly_open_in;

  assign dly_open_left = dly_end - dly_time;
  assign dly_open_into = dly_time - dly_start;
  assign dly_open_past = dly_end_elem | dly_open_left[TIME_W-1];
  assign dly_open_in   = dly_single & ~dly_open_past & ~dly_open_into[TIME_W-1];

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

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  reg [OUT_COUNT_W-1:0] dly_out_count;

  wire dly_room;
  wire dly_close;
  wire dly_load;
  wire dly_consume;
  wire dly_end_out;
  wire dly_partner;
  wire dly_vacant;

  assign dly_room = dly_out_count < OUT_DEPTH[OUT_COUNT_W-1:0];

  // The open interval closes on an element past its end. The next opener is
  // loaded when the interval register is vacant, so pending intervals close
  // one a cycle ahead of END.
  assign dly_close = dly_eq_valid & dly_open & dly_open_past & dly_room;
  assign dly_vacant = ~dly_open | dly_close;
  assign dly_load = dly_eq_valid & dly_vacant & dly_oq_valid;
  assign dly_end_out = dly_eq_valid & dly_end_elem & ~dly_open & dly_oq_empty & dly_room;

  // An element is taken once no interval it can fall in remains untested
  assign dly_consume = dly_eq_valid & (
      (dly_open & ~dly_open_past) |
      (dly_load & ~dly_next_past) |
      (dly_vacant & dly_oq_empty & ~dly_end_elem) |
      dly_end_out);

  assign dly_partner = dly_load ? dly_next_in : (dly_open & dly_open_in);

  assign dly_oq_pop = dly_load;
  assign dly_eq_pop = dly_consume;
  assign dly_end_taken = dly_end_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_open     <= 1'b0;
      dly_count    <= {COUNT_W{1'b0}};
      dly_overflow <= 1'b0;
    end else if (dly_load) begin
      dly_open     <= 1'b1;
      dly_count    <= dly_next_in ? COUNT_TWO : COUNT_ONE;
      dly_overflow <= 1'b0;
    end else if (dly_close) begin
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
      dly_start <= dly_next_start;
      dly_end   <= dly_next_end;
    end
  end

  integer member;

  always @(posedge clk) begin
    for (member = 0; member < MULT_MAX; member = member + 1) begin
      if (dly_load) begin
        if (member == 0) begin
          dly_members[member*AO_MEMBER_W+:AO_MEMBER_W] <= dly_next_member;
        end else if ((member == 1) && dly_next_in) begin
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
  reg [GI_W-1:0] dly_out_item[0:OUT_DEPTH-1];

  wire dly_push;
  wire dly_pop;
  wire [OUT_COUNT_W-1:0] dly_out_kept;
  wire [GI_W-1:0] dly_group_item;
  wire [GI_W-1:0] dly_push_item;

  assign dly_group_item = {dly_members, {T48_W{1'b0}}, dly_count, dly_overflow, AO_GI_KIND_GROUP};
  assign dly_push_item = dly_close ? dly_group_item : {{(GI_W - 2) {1'b0}}, AO_GI_KIND_END};

  assign dly_push = dly_close | dly_end_out;
  assign grp_valid = dly_out_count != {OUT_COUNT_W{1'b0}};
  assign grp_item = dly_out_item[0];
  assign dly_pop = grp_valid & grp_ready;
  assign dly_out_kept = dly_out_count - {{(OUT_COUNT_W - 1) {1'b0}}, dly_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_out_count <= {OUT_COUNT_W{1'b0}};
    end else begin
      dly_out_count <= dly_out_kept + {{(OUT_COUNT_W - 1) {1'b0}}, dly_push};
    end
  end

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (dly_push && (slot[OUT_COUNT_W-1:0] == dly_out_kept)) begin
        dly_out_item[slot] <= dly_push_item;
      end else if (dly_pop && (slot + 1 < OUT_DEPTH)) begin
        dly_out_item[slot] <= dly_out_item[(slot+1)%OUT_DEPTH];
      end
    end
  end

  assign dly_idle = dly_eq_empty & dly_oq_empty & ~dly_open &
      (dly_out_count == {OUT_COUNT_W{1'b0}});

endmodule
