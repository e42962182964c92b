// =============================================================================
// ao_sorter_pair_checker.sv : pair former flow and outcome assertions
// =============================================================================

module ao_sorter_pair_checker #(
    parameter integer GI_W        = 271,
    parameter integer PI_W        = 94,
    parameter integer PP_W        = 7,
    parameter integer OUT_DEPTH   = 6,
    parameter integer OUT_COUNT_W = 3
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   grp_valid,
    input wire                   grp_ready,
    input wire [       GI_W-1:0] grp_item,
    input wire                   pr_valid,
    input wire                   pr_ready,
    input wire [       PI_W-1:0] pr_item,
    input wire [       PP_W-1:0] pr_count,
    input wire                   pr_idle,
    input wire                   g_valid,
    input wire                   g_group,
    input wire                   g_pairs,
    input wire                   g_done,
    input wire                   g_issue,
    input wire                   p1_valid,
    input wire                   p2_valid,
    input wire                   p3_valid,
    input wire                   p3_push,
    input wire [OUT_COUNT_W-1:0] out_count
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  wire take = grp_valid && grp_ready;
  wire pop = pr_valid && pr_ready;
  wire [1:0] take_kind = grp_item[AO_GI_KIND_LSB+:2];
  wire [1:0] pop_kind = pr_item[AO_PI_KIND_LSB+:2];

  // ---------------------------------------------------------------------------
  // Handshakes and buffer
  // ---------------------------------------------------------------------------
  a_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      pr_valid && !pr_ready |=> pr_valid && $stable(
      pr_item
  ));

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      int'(out_count) + int'(p1_valid) + int'(p2_valid) + int'(p3_valid) <= OUT_DEPTH);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      p3_push |-> int'(out_count) < OUT_DEPTH || pop);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) pr_idle |-> !pr_valid && !g_valid);

  // A group with no pair leaves in the cycle it is looked at
  a_lone_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      g_valid && g_group && !g_pairs |-> g_done);

  a_issue_from_group :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) g_issue |-> g_valid);

  // ---------------------------------------------------------------------------
  // Outcome pulses
  // ---------------------------------------------------------------------------
  a_group_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) $onehot0(
      {
        pr_count[AO_PP_LONE],
        pr_count[AO_PP_MULT_DISCARD],
        pr_count[AO_PP_MULT_PAIRED],
        pr_count[AO_PP_OVERFLOWS]
      }
  ));

  a_outcome_with_group :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      (pr_count[AO_PP_LONE] || pr_count[AO_PP_MULT_DISCARD] || pr_count[AO_PP_MULT_PAIRED] ||
       pr_count[AO_PP_OVERFLOWS]) |-> pr_count[AO_PP_GROUPS]);

  a_group_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      pr_count[AO_PP_GROUPS] == (g_done && g_group));

  a_one_reject :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      !(pr_count[AO_PP_GEOMETRY] && pr_count[AO_PP_TOF]));

  a_reject_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      (pr_count[AO_PP_GEOMETRY] || pr_count[AO_PP_TOF]) |-> !p3_push);

  // ---------------------------------------------------------------------------
  // Marks and END pass in order
  // ---------------------------------------------------------------------------
  // Every mark and END taken leaves once, in its place: each END leaves
  // after exactly the marks taken ahead of it.
  int   marks_in;
  int   marks_out;
  int   ends_in;
  int   ends_out;
  int   marks_before_end[$];
  logic end_order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_in  <= 0;
      marks_out <= 0;
      ends_in   <= 0;
      ends_out  <= 0;
      marks_before_end.delete();
      end_order_ok <= 1'b1;
    end else begin
      if (take && take_kind == AO_GI_KIND_MARK) marks_in <= marks_in + 1;
      if (take && take_kind == AO_GI_KIND_END) begin
        ends_in <= ends_in + 1;
        marks_before_end.push_back(marks_in);
      end
      if (pop && pop_kind == AO_PI_KIND_MARK) marks_out <= marks_out + 1;
      end_order_ok <= 1'b1;
      if (pop && pop_kind == AO_PI_KIND_END) begin
        ends_out <= ends_out + 1;
        end_order_ok <= (marks_before_end.size() != 0) && (marks_before_end[0] == marks_out);
        if (marks_before_end.size() != 0) void'(marks_before_end.pop_front());
      end
    end
  end

  a_marks_kept :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) marks_out <= marks_in);

  a_ends_kept :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) ends_out <= ends_in);

  a_end_after_marks :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) end_order_ok);

  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) pr_valid |-> pop_kind != 2'b11);

endmodule

bind ao_sorter_pair ao_sorter_pair_checker #(
    .GI_W       (GI_W),
    .PI_W       (AO_PI_W),
    .PP_W       (AO_PP_W),
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_pair_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .grp_valid(grp_valid),
    .grp_ready(grp_ready),
    .grp_item (grp_item),
    .pr_valid (pr_valid),
    .pr_ready (pr_ready),
    .pr_item  (pr_item),
    .pr_count (pr_count),
    .pr_idle  (pr_idle),
    .g_valid  (g_valid),
    .g_group  (g_group),
    .g_pairs  (g_pairs),
    .g_done   (g_done),
    .g_issue  (g_issue),
    .p1_valid (p1_valid),
    .p2_valid (p2_valid),
    .p3_valid (p3_valid),
    .p3_push  (p3_push),
    .out_count(p_out_count)
);
