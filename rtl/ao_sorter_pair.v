// =============================================================================
// ao_sorter_pair.v : multiple policy, pair checks and TOF bin
// =============================================================================

module ao_sorter_pair #(
    parameter integer MULT_MAX = 4,
    parameter integer DELAYED  = 0
) (
    clk,
    rst_n,
    cfg_policy,
    cfg_near_min,
    cfg_ring_diff_max,
    cfg_crystals,
    cfg_tof_recip,
    cfg_delay,
    grp_valid,
    grp_ready,
    grp_item,
    pr_valid,
    pr_ready,
    pr_item,
    pr_count,
    pr_idle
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
  localparam integer RING_W = AO_SO_RING_W;
  localparam integer INDEX_W = AO_SO_INDEX_W;
  localparam integer KEY_W = RING_W + INDEX_W;
  localparam integer TOF_W = AO_SO_TOF_W;
  localparam integer RECIP_W = AO_SO_RECIP_W;
  localparam integer RECIP_HALF_W = RECIP_W / 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;

  // Members of a group lie within WINDOW of each other, so their time
  // difference fits 17 signed bits.
  localparam integer DT_W = AO_SO_WINDOW_W + 1;
  localparam integer PART_W = DT_W + RECIP_HALF_W + 1;
  localparam integer SUM_W = DT_W + RECIP_W + 2;

  // Output FIFO holds every pair in flight, so the pipeline never stalls
  // The read of the FIFO is split for a depth of six, 0 to 3 and 4 to 5
  localparam integer OUT_DEPTH = 6;
  localparam integer OUT_COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_SO_POLICY_W-1:0] cfg_policy;
  input wire [INDEX_W-1:0] cfg_near_min;
  input wire [RING_W-1:0] cfg_ring_diff_max;
  input wire [AO_SO_CCOUNT_W-1:0] cfg_crystals;
  input wire [RECIP_W-1:0] cfg_tof_recip;
  // The prompt former has no use for DELAY
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AO_SO_DELAY_W-1:0] cfg_delay;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire grp_valid;
  output wire grp_ready;
  input wire [GI_W-1:0] grp_item;

  output wire pr_valid;
  input wire pr_ready;
  output wire [AO_PI_W-1:0] pr_item;

  output wire [AO_PP_W-1:0] pr_count;
  output wire pr_idle;

  // ---------------------------------------------------------------------------
  // Group stage
  // ---------------------------------------------------------------------------
  reg g_valid;
  reg [GI_W-1:0] g_item;
  reg [COUNT_W-1:0] g_first;
  reg [COUNT_W-1:0] g_second;

  wire [1:0] g_kind;
  wire g_group;
  wire g_overflow;
  wire [COUNT_W-1:0] g_count;
  wire [T48_W-1:0] g_mark;

  assign g_kind = g_item[AO_GI_KIND_LSB+:2];
  assign g_group = g_kind == AO_GI_KIND_GROUP;
  assign g_overflow = g_item[AO_GI_OVERFLOW];
  assign g_count = g_item[AO_GI_COUNT_LSB+:COUNT_W];
  assign g_mark = g_item[AO_GI_MARK_LSB+:T48_W];

  function [AO_MEMBER_W-1:0] member_of;
    input [GI_W-1:0] item;
    input [COUNT_W-1:0] index;
    integer k;
    begin
      member_of = {AO_MEMBER_W{1'b0}};
      for (k = 0; k < MULT_MAX; k = k + 1) begin
        if (index == k[COUNT_W-1:0]) begin
          member_of = item[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+:AO_MEMBER_W];
        end
      end
    end
  endfunction

  // Energy ranks. Member k beats member m on a higher energy, or on an equal
  // one when it is earlier. A delayed group ranks its partners only.
  localparam integer RANK_FIRST = (DELAYED != 0) ? 1 : 0;

  reg [MULT_MAX-1:0] g_ranked;
  reg [MULT_MAX-1:0] g_top;
  reg [MULT_MAX-1:0] g_runner;
  reg [ COUNT_W-1:0] g_top_index;
  reg [ COUNT_W-1:0] g_runner_index;

  always @(*) begin : energy_rank
    integer k;
    integer m;
    reg [AO_SO_ENERGY_W-1:0] energy_k;
    reg [AO_SO_ENERGY_W-1:0] energy_m;
    reg [MULT_MAX-1:0] beaten_once;
    reg [MULT_MAX-1:0] beaten_more;
    reg beats;
    for (k = 0; k < MULT_MAX; k = k + 1) begin
      g_ranked[k] = (k >= RANK_FIRST) && (k < g_count);
    end
    beaten_once = {MULT_MAX{1'b0}};
    beaten_more = {MULT_MAX{1'b0}};
    for (k = 0; k < MULT_MAX; k = k + 1) begin
      for (m = 0; m < MULT_MAX; m = m + 1) begin
        energy_k = g_item[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+AO_EL_ENERGY_LSB+:AO_SO_ENERGY_W];
        energy_m = g_item[AO_GI_MEMBER_LSB+m*AO_MEMBER_W+AO_EL_ENERGY_LSB+:AO_SO_ENERGY_W];
        beats = (energy_m > energy_k) || ((energy_m == energy_k) && (m < k));
        if ((m != k) && g_ranked[m] && beats) begin
          beaten_more[k] = beaten_more[k] | beaten_once[k];
          beaten_once[k] = 1'b1;
        end
      end
    end
    g_top = g_ranked & ~beaten_once;
    g_runner = g_ranked & beaten_once & ~beaten_more;
    g_top_index = {COUNT_W{1'b0}};
    g_runner_index = {COUNT_W{1'b0}};
    for (k = 0; k < MULT_MAX; k = k + 1) begin
      if (g_top[k]) g_top_index = k[COUNT_W-1:0];
      if (g_runner[k]) g_runner_index = k[COUNT_W-1:0];
    end
  end

  // Outcome of the group
  wire g_many;
  wire g_lone;
  wire g_pairs_all;
  wire g_pairs_energy;
  wire g_discard;
  wire g_pairs;

  assign g_many = g_count > COUNT_TWO;
  assign g_lone = ~g_overflow & (g_count <= COUNT_ONE);
  assign g_pairs_all = ~g_overflow & ((g_count == COUNT_TWO) | (g_many & (cfg_policy == AO_POLICY_ALL)));
  assign g_pairs_energy = ~g_overflow & g_many & (cfg_policy == AO_POLICY_ENERGY);
  assign g_discard = ~g_overflow & g_many & ~g_pairs_all & ~g_pairs_energy;
  assign g_pairs = g_pairs_all | g_pairs_energy;

  // Pair enumeration, (0,1), (0,2), ... then (1,2), ...; a delayed group
  // pairs the opener with each partner.
  wire [COUNT_W-1:0] g_last;
  wire g_row_end;
  wire g_final;
  wire [COUNT_W-1:0] g_pick_first;
  wire [COUNT_W-1:0] g_pick_second;

  assign g_last = g_count - 1'b1;
  assign g_row_end = g_second == g_last;
  assign g_final = g_pairs_energy | (g_row_end & ((DELAYED != 0) | (g_first == g_last - 1'b1)));

  assign g_pick_first = g_pairs_energy ?
      ((DELAYED != 0) ? {COUNT_W{1'b0}} :
       (g_top_index < g_runner_index) ? g_top_index : g_runner_index) : g_first;
  assign g_pick_second = g_pairs_energy ?
      ((DELAYED != 0) ? g_top_index :
       (g_top_index < g_runner_index) ? g_runner_index : g_top_index) : g_second;

  // Issue: a slot enters the pipeline only when the output FIFO has room for
  // it and everything ahead of it.
  reg [OUT_COUNT_W-1:0] p_out_count;
  reg p1_valid;
  reg p2_valid;
  reg p3_valid;

  wire p_credit;
  wire g_issue;
  wire g_done;
  wire g_take;

  assign p_credit = ({1'b0, p_out_count} + {3'd0, p1_valid} + {3'd0, p2_valid} +
      {3'd0, p3_valid}) < OUT_DEPTH[OUT_COUNT_W:0];
  assign g_issue = g_valid & p_credit & (~g_group | g_pairs);
  assign g_done = g_valid & (g_group ? (~g_pairs | (p_credit & g_final)) : p_credit);
  assign grp_ready = ~g_valid | g_done;
  assign g_take = grp_valid & grp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid  <= 1'b0;
      g_first  <= {COUNT_W{1'b0}};
      g_second <= {COUNT_W{1'b0}};
    end else begin
      if (grp_ready) begin
        g_valid <= grp_valid;
      end
      if (g_take) begin
        g_first  <= {COUNT_W{1'b0}};
        g_second <= COUNT_ONE;
      end else if (g_issue && g_pairs_all) begin
        if (g_row_end) begin
          g_first  <= g_first + 1'b1;
          g_second <= g_first + COUNT_TWO;
        end else begin
          g_second <= g_second + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (g_take) begin
      g_item <= grp_item;
    end
  end

  // Group counters, once per group as it leaves
  wire g_counted;

  assign g_counted = g_done & g_group;

  // ---------------------------------------------------------------------------
  // Stage 1: crystal order and time difference
  // ---------------------------------------------------------------------------
  reg [1:0] p1_kind;
  // Energies are not needed past the group stage
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AO_MEMBER_W-1:0] p1_first;
  reg [AO_MEMBER_W-1:0] p1_second;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [T48_W-1:0] p1_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= g_issue;
    end
  end

  always @(posedge clk) begin
    if (g_issue) begin
      p1_kind   <= g_group ? AO_PI_KIND_PAIR : g_kind;
      p1_first  <= member_of(g_item, g_pick_first);
      p1_second <= member_of(g_item, g_pick_second);
      p1_mark   <= g_mark;
    end
  end

  wire [KEY_W-1:0] p1_first_key;
  wire [KEY_W-1:0] p1_second_key;
  wire p1_swap;
  wire [TIME_W-1:0] p1_first_time;
  wire [TIME_W-1:0] p1_second_time;
  wire [TIME_W-1:0] p1_shift;
  wire [TIME_W-1:0] p1_forward;
  wire [TIME_W-1:0] p1_backward;
  wire [INDEX_W:0] p1_index_diff;
  wire [RING_W:0] p1_ring_diff;

  assign p1_first_key = p1_first[AO_EL_INDEX_LSB+:KEY_W];
  assign p1_second_key = p1_second[AO_EL_INDEX_LSB+:KEY_W];

  // Crystal A has the smaller {ring, index}; the earlier member on a tie
  assign p1_swap = p1_second_key < p1_first_key;

  // A delayed partner's time is taken back by DELAY first
  assign p1_first_time = p1_first[AO_EL_TIME_LSB+:TIME_W];
  assign p1_second_time = p1_second[AO_EL_TIME_LSB+:TIME_W];
  assign p1_shift = (DELAYED != 0) ? {{(TIME_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay} :
      {TIME_W{1'b0}};
  assign p1_forward = p1_first_time - p1_second_time + p1_shift;
  assign p1_backward = p1_second_time - p1_first_time - p1_shift;

  assign p1_index_diff = {1'b0, p1_first[AO_EL_INDEX_LSB+:INDEX_W]} -
      {1'b0, p1_second[AO_EL_INDEX_LSB+:INDEX_W]};
  assign p1_ring_diff = {1'b0, p1_first[AO_EL_RING_LSB+:RING_W]} -
      {1'b0, p1_second[AO_EL_RING_LSB+:RING_W]};

  // ---------------------------------------------------------------------------
  // Stage 2: geometry and partial products
  // ---------------------------------------------------------------------------
  reg [1:0] p2_kind;
  reg [KEY_W-1:0] p2_key_a;
  reg [KEY_W-1:0] p2_key_b;
  reg [T48_W-1:0] p2_mark;
  reg [DT_W-1:0] p2_dt;
  reg [INDEX_W-1:0] p2_index_dist;
  reg [RING_W-1:0] p2_ring_dist;

  // Only the low DT_W bits of the difference are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] p1_dt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign p1_dt = p1_swap ? p1_backward : p1_forward;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always @(posedge clk) begin
    if (p1_valid) begin
      p2_kind <= p1_kind;
      p2_key_a <= p1_swap ? p1_second_key : p1_first_key;
      p2_key_b <= p1_swap ? p1_first_key : p1_second_key;
      p2_mark <= p1_mark;
      p2_dt <= p1_dt[DT_W-1:0];
      p2_index_dist <= p1_index_diff[INDEX_W] ? (~p1_index_diff[INDEX_W-1:0] + 1'b1) :
          p1_index_diff[INDEX_W-1:0];
      p2_ring_dist <= p1_ring_diff[RING_W] ? (~p1_ring_diff[RING_W-1:0] + 1'b1) :
          p1_ring_diff[RING_W-1:0];
    end
  end

  wire [AO_SO_CCOUNT_W-1:0] p2_wrap_dist;
  wire p2_near;
  wire p2_far;
  wire signed [PART_W-1:0] p2_part_low;
  wire signed [PART_W-1:0] p2_part_high;

  assign p2_wrap_dist = cfg_crystals - {1'b0, p2_index_dist};
  assign p2_near = (p2_index_dist < cfg_near_min) | (p2_wrap_dist < {1'b0, cfg_near_min});
  assign p2_far = p2_ring_dist > cfg_ring_diff_max;

  // The 17 x 20 product is split over the two halves of TOF_RECIP
  assign p2_part_low = $signed(p2_dt) * $signed({1'b0, cfg_tof_recip[RECIP_HALF_W-1:0]});
  assign p2_part_high = $signed(p2_dt) * $signed({1'b0, cfg_tof_recip[RECIP_W-1:RECIP_HALF_W]});

  // ---------------------------------------------------------------------------
  // Stage 3: rounding, TOF range and outcome
  // ---------------------------------------------------------------------------
  reg [1:0] p3_kind;
  reg [KEY_W-1:0] p3_key_a;
  reg [KEY_W-1:0] p3_key_b;
  reg [T48_W-1:0] p3_mark;
  reg p3_geometry_bad;
  reg signed [PART_W-1:0] p3_part_low;
  reg signed [PART_W-1:0] p3_part_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always @(posedge clk) begin
    if (p2_valid) begin
      p3_kind <= p2_kind;
      p3_key_a <= p2_key_a;
      p3_key_b <= p2_key_b;
      p3_mark <= p2_mark;
      p3_geometry_bad <= p2_near | p2_far;
      p3_part_low <= p2_part_low;
      p3_part_high <= p2_part_high;
    end
  end

  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (AO_SO_RECIP_FRAC - 1);

  // Bits below the binary point only round
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] p3_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire p3_tof_fits;
  wire p3_pair;
  wire p3_tof_bad;
  wire p3_push;
  wire [AO_PI_W-1:0] p3_item;

  assign p3_sum = {{(SUM_W - PART_W) {p3_part_low[PART_W-1]}}, p3_part_low} +
      ({{(SUM_W - PART_W) {p3_part_high[PART_W-1]}}, p3_part_high} <<< RECIP_HALF_W) + ROUND_HALF;

  // The bin is sum >> 16, and it fits 10 bits when bits above it repeat its sign
  assign p3_tof_fits = (p3_sum[SUM_W-1:AO_SO_RECIP_FRAC+TOF_W-1] == {(SUM_W - AO_SO_RECIP_FRAC - TOF_W + 1) {1'b0}}) |
      (p3_sum[SUM_W-1:AO_SO_RECIP_FRAC+TOF_W-1] == {(SUM_W - AO_SO_RECIP_FRAC - TOF_W + 1) {1'b1}});

  assign p3_pair = p3_valid & (p3_kind == AO_PI_KIND_PAIR);
  assign p3_tof_bad = p3_pair & ~p3_geometry_bad & ~p3_tof_fits;
  assign p3_push = p3_valid & ~(p3_pair & (p3_geometry_bad | ~p3_tof_fits));

  assign p3_item = {
    p3_mark,
    p3_sum[AO_SO_RECIP_FRAC+:TOF_W],
    p3_key_b[INDEX_W-1:0],
    p3_key_b[KEY_W-1:INDEX_W],
    p3_key_a[INDEX_W-1:0],
    p3_key_a[KEY_W-1:INDEX_W],
    p3_kind
  };

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  reg [AO_PI_W-1:0] p_out_item[0:OUT_DEPTH-1];
  reg [OUT_COUNT_W-1:0] p_out_rd;
  reg [OUT_COUNT_W-1:0] p_out_wr;

  wire p_pop;

  assign pr_valid = p_out_count != {OUT_COUNT_W{1'b0}};
  // The read pointer wraps after OUT_DEPTH - 1 = 5. Entries 0 to 3 and 4 to 5
  // are read apart, so that neither index can pass the end of the array.
  assign pr_item = p_out_rd[2] ? p_out_item[{2'b10, p_out_rd[0]}] :
      p_out_item[{1'b0, p_out_rd[1:0]}];
  assign p_pop = pr_valid & pr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_out_count <= {OUT_COUNT_W{1'b0}};
      p_out_rd    <= {OUT_COUNT_W{1'b0}};
      p_out_wr    <= {OUT_COUNT_W{1'b0}};
    end else begin
      p_out_count <= p_out_count + {{(OUT_COUNT_W - 1) {1'b0}}, p3_push} -
          {{(OUT_COUNT_W - 1) {1'b0}}, p_pop};
      if (p3_push) begin
        p_out_wr <= (p_out_wr == OUT_DEPTH[OUT_COUNT_W-1:0] - 1'b1) ? {OUT_COUNT_W{1'b0}} :
            p_out_wr + 1'b1;
      end
      if (p_pop) begin
        p_out_rd <= (p_out_rd == OUT_DEPTH[OUT_COUNT_W-1:0] - 1'b1) ? {OUT_COUNT_W{1'b0}} :
            p_out_rd + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (p3_push) begin
      p_out_item[p_out_wr] <= p3_item;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter pulses and idle
  // ---------------------------------------------------------------------------
  reg [AO_PP_W-1:0] p_count;

  always @(*) begin
    p_count = {AO_PP_W{1'b0}};
    p_count[AO_PP_GROUPS] = g_counted;
    p_count[AO_PP_LONE] = g_counted & g_lone;
    p_count[AO_PP_MULT_DISCARD] = g_counted & g_discard;
    p_count[AO_PP_MULT_PAIRED] = g_counted & g_many & g_pairs;
    p_count[AO_PP_OVERFLOWS] = g_counted & g_overflow;
    p_count[AO_PP_GEOMETRY] = p3_pair & p3_geometry_bad;
    p_count[AO_PP_TOF] = p3_tof_bad;
  end

  assign pr_count = p_count;
  assign pr_idle = ~g_valid & ~p1_valid & ~p2_valid & ~p3_valid &
      (p_out_count == {OUT_COUNT_W{1'b0}});

endmodule
