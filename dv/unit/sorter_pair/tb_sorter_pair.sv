// =============================================================================
// tb_sorter_pair.sv : pair former unit testbench
// =============================================================================
`ifndef TB_MULT_MAX
`define TB_MULT_MAX 4
`endif
`ifndef TB_DELAYED
`define TB_DELAYED 0
`endif
`ifndef TB_GROUPS
`define TB_GROUPS 600
`endif
`ifndef TB_SEED
`define TB_SEED 1
`endif

module tb_sorter_pair #(
    parameter int MULT_MAX = `TB_MULT_MAX,
    parameter int DELAYED  = `TB_DELAYED,
    parameter int GROUPS   = `TB_GROUPS,
    parameter int SEED     = `TB_SEED
);

  `include "ao_sorter_defs.vh"

  localparam int GI_W = AO_GI_MEMBER_LSB + MULT_MAX * AO_MEMBER_W;
  localparam int PHASES = 12;
  localparam int PHASE_LIMIT = 200_000;
  localparam longint TIME_MOD = 64'd1 << AO_SO_TIME_W;

  typedef struct {
    logic [26:0] time_value;
    logic [9:0]  energy;
    logic [9:0]  index;
    logic [6:0]  ring;
  } member_t;

  // Expected pair item with the mask of the fields its kind defines
  typedef struct {
    logic [AO_PI_W-1:0] item;
    logic [AO_PI_W-1:0] mask;
    string              what;
  } expected_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic [AO_SO_POLICY_W-1:0] cfg_policy;
  logic [ AO_SO_INDEX_W-1:0] cfg_near_min;
  logic [  AO_SO_RING_W-1:0] cfg_ring_diff_max;
  logic [AO_SO_CCOUNT_W-1:0] cfg_crystals;
  logic [ AO_SO_RECIP_W-1:0] cfg_tof_recip;
  logic [ AO_SO_DELAY_W-1:0] cfg_delay;
  logic                      grp_valid;
  logic                      grp_ready;
  logic [          GI_W-1:0] grp_item;
  logic                      pr_valid;
  logic                      pr_ready;
  logic [       AO_PI_W-1:0] pr_item;
  logic [       AO_PP_W-1:0] pr_count;
  logic                      pr_idle;

  always #1 clk = ~clk;

  ao_sorter_pair #(
      .MULT_MAX(MULT_MAX),
      .DELAYED (DELAYED)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_policy       (cfg_policy),
      .cfg_near_min     (cfg_near_min),
      .cfg_ring_diff_max(cfg_ring_diff_max),
      .cfg_crystals     (cfg_crystals),
      .cfg_tof_recip    (cfg_tof_recip),
      .cfg_delay        (cfg_delay),
      .grp_valid        (grp_valid),
      .grp_ready        (grp_ready),
      .grp_item         (grp_item),
      .pr_valid         (pr_valid),
      .pr_ready         (pr_ready),
      .pr_item          (pr_item),
      .pr_count         (pr_count),
      .pr_idle          (pr_idle)
  );

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  expected_t                  expected   [      $];
  logic            [GI_W-1:0] groups     [      $];
  longint unsigned            pulses_want[AO_PP_W];
  longint unsigned            pulses_seen[AO_PP_W];
  longint unsigned            pairs_seen;
  int unsigned                gap_pct;
  int unsigned                stall_pct;
  int unsigned                window;

  `include "ao_unit_tb.svh"

  function automatic string where();
    return "tb_sorter_pair";
  endfunction

  // ===========================================================================
  // Reference from the specification
  // ===========================================================================
  function automatic member_t member_of(logic [GI_W-1:0] item, int k);
    logic    [AO_MEMBER_W-1:0] bits;
    member_t                   m;
    bits         = item[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+:AO_MEMBER_W];
    m.time_value = bits[AO_EL_TIME_LSB+:AO_SO_TIME_W];
    m.energy     = bits[AO_EL_ENERGY_LSB+:AO_SO_ENERGY_W];
    m.index      = bits[AO_EL_INDEX_LSB+:AO_SO_INDEX_W];
    m.ring       = bits[AO_EL_RING_LSB+:AO_SO_RING_W];
    return m;
  endfunction

  function automatic logic [AO_MEMBER_W-1:0] member_bits(member_t m);
    logic [AO_MEMBER_W-1:0] bits;
    bits                                   = '0;
    bits[AO_EL_TIME_LSB+:AO_SO_TIME_W]     = m.time_value;
    bits[AO_EL_ENERGY_LSB+:AO_SO_ENERGY_W] = m.energy;
    bits[AO_EL_INDEX_LSB+:AO_SO_INDEX_W]   = m.index;
    bits[AO_EL_RING_LSB+:AO_SO_RING_W]     = m.ring;
    return bits;
  endfunction

  // Signed difference of two times modulo 2^27
  function automatic longint time_diff(logic [26:0] a, logic [26:0] b);
    logic [26:0] d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  // Earliest member of the highest energy among those not excluded
  function automatic int best_energy(member_t members[$], int first, int skip);
    int best;
    best = -1;
    for (int k = first; k < members.size(); k++) begin
      if (k == skip) continue;
      if (best < 0 || members[k].energy > members[best].energy) best = k;
    end
    return best;
  endfunction

  // One pair of members I < J, I earlier in the group
  function automatic void expect_pair(member_t members[$], int i, int j);
    member_t          a;
    member_t          b;
    logic      [26:0] time_a;
    logic      [26:0] time_b;
    longint           dt;
    longint           bin;
    int               index_diff;
    int               circular;
    int               ring_diff;
    expected_t        e;

    // A delayed partner is moved back by DELAY before the difference. In a
    // delayed group I is always the opener.
    time_a = members[i].time_value;
    time_b = members[j].time_value;
    if (DELAYED != 0) time_b = time_b - 27'(cfg_delay);

    // Crystal order, the earlier member first on equal crystals
    if ({members[i].ring, members[i].index} <= {members[j].ring, members[j].index}) begin
      a = members[i];
      b = members[j];
    end else begin
      a      = members[j];
      b      = members[i];
      time_a = time_b;
      time_b = members[i].time_value;
    end

    index_diff = int'(a.index) - int'(b.index);
    if (index_diff < 0) index_diff = -index_diff;
    circular = int'(cfg_crystals) - index_diff;
    if (index_diff < circular) circular = index_diff;
    ring_diff = int'(a.ring) - int'(b.ring);
    if (ring_diff < 0) ring_diff = -ring_diff;
    if (circular < int'(cfg_near_min) || ring_diff > int'(cfg_ring_diff_max)) begin
      pulses_want[AO_PP_GEOMETRY]++;
      return;
    end

    dt  = time_diff(time_a, time_b);
    bin = (dt * longint'(cfg_tof_recip) + 64'sd32768) >>> 16;
    if (bin < -512 || bin > 511) begin
      pulses_want[AO_PP_TOF]++;
      return;
    end

    e.item = '0;
    e.mask = '0;
    e.item[AO_PI_KIND_LSB+:2] = AO_PI_KIND_PAIR;
    e.item[AO_PI_RING_A_LSB+:AO_SO_RING_W] = a.ring;
    e.item[AO_PI_INDEX_A_LSB+:AO_SO_INDEX_W] = a.index;
    e.item[AO_PI_RING_B_LSB+:AO_SO_RING_W] = b.ring;
    e.item[AO_PI_INDEX_B_LSB+:AO_SO_INDEX_W] = b.index;
    e.item[AO_PI_TOF_LSB+:AO_SO_TOF_W] = bin[9:0];
    e.mask[AO_PI_KIND_LSB+:2] = '1;
    e.mask[AO_PI_RING_A_LSB+:AO_SO_RING_W] = '1;
    e.mask[AO_PI_INDEX_A_LSB+:AO_SO_INDEX_W] = '1;
    e.mask[AO_PI_RING_B_LSB+:AO_SO_RING_W] = '1;
    e.mask[AO_PI_INDEX_B_LSB+:AO_SO_INDEX_W] = '1;
    e.mask[AO_PI_TOF_LSB+:AO_SO_TOF_W] = '1;
    e.what = $sformatf("pair of members %0d and %0d, dt %0d, bin %0d", i, j, dt, bin);
    expected.push_back(e);
  endfunction

  function automatic void expect_group(logic [GI_W-1:0] item);
    logic      [1:0] kind;
    int              count;
    member_t         members[$];
    expected_t       e;
    int              first;
    int              second;

    kind = item[AO_GI_KIND_LSB+:2];
    if (kind != AO_GI_KIND_GROUP) begin
      e.item = '0;
      e.mask = '0;
      e.item[AO_PI_KIND_LSB+:2] = kind == AO_GI_KIND_MARK ? AO_PI_KIND_MARK : AO_PI_KIND_END;
      e.mask[AO_PI_KIND_LSB+:2] = '1;
      if (kind == AO_GI_KIND_MARK) begin
        e.item[AO_PI_MARK_LSB+:AO_SO_TIME48_W] = item[AO_GI_MARK_LSB+:AO_SO_TIME48_W];
        e.mask[AO_PI_MARK_LSB+:AO_SO_TIME48_W] = '1;
        e.what = "time mark";
      end else begin
        e.what = "end";
      end
      expected.push_back(e);
      return;
    end

    pulses_want[AO_PP_GROUPS]++;
    if (item[AO_GI_OVERFLOW]) begin
      pulses_want[AO_PP_OVERFLOWS]++;
      return;
    end
    count = int'(item[AO_GI_COUNT_LSB+:AO_GI_COUNT_W]);
    for (int k = 0; k < count; k++) members.push_back(member_of(item, k));
    if (count == 1) begin
      pulses_want[AO_PP_LONE]++;
      return;
    end
    if (count == 2) begin
      expect_pair(members, 0, 1);
      return;
    end
    if (cfg_policy == AO_POLICY_DISCARD) begin
      pulses_want[AO_PP_MULT_DISCARD]++;
      return;
    end
    pulses_want[AO_PP_MULT_PAIRED]++;
    if (DELAYED == 0) begin
      if (cfg_policy == AO_POLICY_ALL) begin
        for (int i = 0; i < count; i++)
        for (int j = i + 1; j < count; j++) expect_pair(members, i, j);
      end else begin
        first  = best_energy(members, 0, -1);
        second = best_energy(members, 0, first);
        if (first < second) expect_pair(members, first, second);
        else expect_pair(members, second, first);
      end
    end else begin
      if (cfg_policy == AO_POLICY_ALL) begin
        for (int j = 1; j < count; j++) expect_pair(members, 0, j);
      end else begin
        expect_pair(members, 0, best_energy(members, 1, -1));
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic member_t random_member(logic [26:0] time_value, int ring_span,
                                            int energy_span);
    member_t m;
    m.time_value = time_value;
    m.energy     = 10'($urandom_range(energy_span - 1, 0));
    m.index      = 10'($urandom_range(int'(cfg_crystals) - 1, 0));
    m.ring       = 7'($urandom_range(ring_span - 1, 0));
    return m;
  endfunction

  function automatic logic [GI_W-1:0] random_group();
    logic    [GI_W-1:0] item;
    member_t            members     [$];
    int                 count;
    int                 ring_span;
    int                 energy_span;
    logic    [    26:0] opener;
    int                 offsets     [$];
    int                 roll;

    item = '0;
    for (int k = 0; k < GI_W; k += 32) item[k+:32] = $urandom;
    roll = $urandom_range(99, 0);

    // Marks only reach the prompt pair former
    if (DELAYED == 0 && roll < 4) begin
      item[AO_GI_KIND_LSB+:2] = AO_GI_KIND_MARK;
      return item;
    end

    item[AO_GI_KIND_LSB+:2] = AO_GI_KIND_GROUP;
    item[AO_GI_OVERFLOW]    = roll >= 4 && roll < 9;
    count = item[AO_GI_OVERFLOW] ? MULT_MAX : $urandom_range(MULT_MAX, 1);
    if (roll >= 9 && roll < 40) count = MULT_MAX < 3 ? MULT_MAX : $urandom_range(MULT_MAX, 3);
    item[AO_GI_COUNT_LSB+:AO_GI_COUNT_W] = AO_GI_COUNT_W'(count);

    ring_span                            = ($urandom_range(1, 0) != 0) ? 4 : 128;
    energy_span                          = ($urandom_range(1, 0) != 0) ? 3 : 1024;
    opener                               = 27'($urandom);
    for (int k = 1; k < count; k++) offsets.push_back($urandom_range(window, 0));
    offsets.sort();
    members.push_back(random_member(opener, ring_span, energy_span));
    for (int k = 1; k < count; k++) begin
      logic [26:0] t;
      t = DELAYED != 0 ? opener + 27'(cfg_delay) + 27'(offsets[k-1]) : opener + 27'(offsets[k-1]);
      members.push_back(random_member(t, ring_span, energy_span));
      // Equal crystals now and then
      if ($urandom_range(9, 0) == 0) begin
        members[k].ring  = members[k-1].ring;
        members[k].index = members[k-1].index;
      end
    end
    foreach (members[k])
    item[AO_GI_MEMBER_LSB+k*AO_MEMBER_W+:AO_MEMBER_W] = member_bits(members[k]);
    return item;
  endfunction

  task automatic configure(int phase);
    int pick;
    cfg_policy = AO_SO_POLICY_W'(phase % 3);
    pick = $urandom_range(3, 0);
    cfg_crystals = pick == 0 ? 11'd1024 : (pick == 1 ? 11'd64 : (pick == 2 ? 11'd7 : 11'($urandom_range(
        1024, 2))));
    cfg_near_min = ($urandom_range(1, 0) != 0) ? '0 :
        AO_SO_INDEX_W'($urandom_range(int'(cfg_crystals) / 2 + 1, 0));
    cfg_ring_diff_max = ($urandom_range(1, 0) != 0) ? 7'd127 : 7'($urandom_range(127, 0));
    pick = $urandom_range(4, 0);
    case (pick)
      0: cfg_tof_recip = 20'h10000;
      1: cfg_tof_recip = 20'h08000;
      2: cfg_tof_recip = 20'hFFFFF;
      3: cfg_tof_recip = 20'h00000;
      default: cfg_tof_recip = 20'($urandom);
    endcase
    window = ($urandom_range(1, 0) != 0) ? 301 : $urandom_range(65535, 1);
    if (cfg_tof_recip > 20'h20000 && $urandom_range(1, 0) != 0) window = 64;
    cfg_delay = AO_SO_DELAY_W'($urandom_range((1 << AO_SO_DELAY_W) - 1, window + 1));
    gap_pct   = $urandom_range(60, 0);
    stall_pct = phase % 4 == 3 ? 0 : $urandom_range(80, 0);
    $display(
        "phase %0d: policy %0d crystals %0d near %0d ring diff %0d recip %05h window %0d delay %0d gaps %0d%% stalls %0d%%",
        phase, cfg_policy, cfg_crystals, cfg_near_min, cfg_ring_diff_max, cfg_tof_recip, window,
        cfg_delay, gap_pct, stall_pct);
  endtask

  // ===========================================================================
  // Ports
  // ===========================================================================
  task automatic drive();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        grp_valid <= 1'b0;
        continue;
      end
      if (grp_valid && grp_ready) void'(groups.pop_front());
      else if (grp_valid) continue;
      if (groups.size() != 0 && $urandom_range(99, 0) >= gap_pct) begin
        grp_valid <= 1'b1;
        grp_item  <= groups[0];
      end else begin
        grp_valid <= 1'b0;
      end
    end
  endtask

  task automatic collect();
    expected_t e;
    forever begin
      pr_ready <= $urandom_range(99, 0) >= stall_pct;
      @(posedge clk);
      if (!rst_n) continue;
      for (int c = 0; c < AO_PP_W; c++) pulses_seen[c] += longint'(pr_count[c]);
      if (!(pr_valid && pr_ready)) continue;
      pairs_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("pair item %h not expected", pr_item));
        continue;
      end
      e = expected.pop_front();
      check((pr_item & e.mask) === (e.item & e.mask), $sformatf(
            "%s\n    got      %h\n    expected %h under mask %h", e.what, pr_item, e.item, e.mask));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  pr_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_valid && !pr_ready |=> pr_valid && $stable(
      pr_item
  ))
  else fail("pair item withdrawn or changed before pr_ready");

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {grp_ready, pr_valid, pr_count, pr_idle}
  ))
  else fail("handshake or count output unknown");

  idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) pr_idle |-> !pr_valid)
  else fail("pr_idle with a pair item on the output");

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    string names[AO_PP_W];
    int    waited;

    names[AO_PP_GROUPS]       = "groups";
    names[AO_PP_LONE]         = "lone";
    names[AO_PP_MULT_DISCARD] = "multiples discarded";
    names[AO_PP_MULT_PAIRED]  = "multiples paired";
    names[AO_PP_OVERFLOWS]    = "overflows";
    names[AO_PP_GEOMETRY]     = "geometry rejects";
    names[AO_PP_TOF]          = "TOF rejects";

    void'($urandom(SEED));
    grp_valid  = 1'b0;
    grp_item   = '0;
    pr_ready   = 1'b0;
    pairs_seen = 0;
    foreach (pulses_want[c]) begin
      pulses_want[c] = 0;
      pulses_seen[c] = 0;
    end
    configure(0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive();
      collect();
    join_none

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase != 0) configure(phase);
      for (int g = 0; g < GROUPS / PHASES; g++) begin
        logic [GI_W-1:0] item;
        item = random_group();
        expect_group(item);
        groups.push_back(item);
      end
      if (phase % 2 == 1) begin
        logic [GI_W-1:0] item;
        item = '0;
        item[AO_GI_KIND_LSB+:2] = AO_GI_KIND_END;
        expect_group(item);
        groups.push_back(item);
      end

      // Configuration changes only while the unit is empty
      waited = 0;
      while ((groups.size() != 0 || expected.size() != 0 || grp_valid || !pr_idle) &&
             waited < PHASE_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= PHASE_LIMIT) begin
        fail($sformatf(
             "phase %0d did not drain: %0d groups and %0d items left",
             phase,
             groups.size(),
             expected.size()
             ));
        break;
      end
      repeat (4) @(posedge clk);
      for (int c = 0; c < AO_PP_W; c++)
      check(
          pulses_seen[c] == pulses_want[c], $sformatf(
          "phase %0d: %0d %s counted, expected %0d", phase, pulses_seen[c], names[c], pulses_want[c]
          ));
    end

    $display(
        "%0d pair items, groups %0d, lone %0d, discarded %0d, paired %0d, overflows %0d, geometry %0d, TOF %0d",
        pairs_seen, pulses_seen[AO_PP_GROUPS], pulses_seen[AO_PP_LONE],
        pulses_seen[AO_PP_MULT_DISCARD], pulses_seen[AO_PP_MULT_PAIRED],
        pulses_seen[AO_PP_OVERFLOWS], pulses_seen[AO_PP_GEOMETRY], pulses_seen[AO_PP_TOF]);
    finish_test("tb_sorter_pair");
  end

endmodule
