// =============================================================================
// ao_lane_fsum.v : forward sums, outstanding reads, ratio request
// =============================================================================
module ao_lane_fsum #(
    parameter integer SLOTS = 4,
    parameter integer OUT_W = 11
) (
    clk,
    rst_n,
    fsum_clear,
    fsum_clear_tag,
    fsum_push_valid,
    fsum_push_tag,
    ret_valid,
    ret_entry,
    fsum_summing,
    fsum_factors,
    rat_grant,
    fsum_rat_valid,
    fsum_rat_entry,
    fsum_offer_load,
    fsum_offer_pick,
    fsum_offer_tag,
    fsum_outstanding
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RET_W = AO_WEIGHT_W + AO_TAG_W + AO_VOXEL_W;
  localparam integer FACTOR_W = AO_MULT_W + AO_ADD_W + AO_LEN_W;
  localparam integer RAT_W = AO_TAG_W + AO_FSUM_W + FACTOR_W;
  localparam integer WEIGHT_SPLIT = 13;
  localparam integer LOW_PROD_W = AO_VOXEL_W + WEIGHT_SPLIT;
  localparam integer HIGH_PROD_W = AO_VOXEL_W + AO_WEIGHT_W - WEIGHT_SPLIT;
  localparam integer MOVE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire fsum_clear;
  input wire [AO_TAG_W-1:0] fsum_clear_tag;
  input wire [AO_PORTS-1:0] fsum_push_valid;
  input wire [AO_TAG_W-1:0] fsum_push_tag;
  input wire [AO_PORTS-1:0] ret_valid;
  input wire [AO_PORTS*RET_W-1:0] ret_entry;
  input wire [SLOTS-1:0] fsum_summing;
  input wire [SLOTS*FACTOR_W-1:0] fsum_factors;
  input wire rat_grant;
  output wire fsum_rat_valid;
  output wire [RAT_W-1:0] fsum_rat_entry;
  output wire fsum_offer_load;
  output wire [AO_TAG_W-1:0] fsum_offer_pick;
  output wire [AO_TAG_W-1:0] fsum_offer_tag;
  output wire [SLOTS*OUT_W-1:0] fsum_outstanding;

  integer slot;
  integer port;

  // -----------------------------------------------------------------------------
  // Return products
  // -----------------------------------------------------------------------------
  // Each product is formed as two halves split at weight bit WEIGHT_SPLIT, so
  // that no multiplier is wider than 16 x 13.
  reg [SLOTS*AO_PORTS-1:0] ret_match_a;
  reg [AO_PORTS*LOW_PROD_W-1:0] ret_low_a;
  reg [AO_PORTS*HIGH_PROD_W-1:0] ret_high_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_match_a <= {(SLOTS * AO_PORTS) {1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (port = 0; port < AO_PORTS; port = port + 1) begin
          ret_match_a[slot*AO_PORTS+port] <= ret_valid[port] &&
              (ret_entry[port*RET_W+AO_WEIGHT_W+:AO_TAG_W] == slot[AO_TAG_W-1:0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (port = 0; port < AO_PORTS; port = port + 1) begin
      ret_low_a[port*LOW_PROD_W+:LOW_PROD_W] <=
          ret_entry[port*RET_W+AO_WEIGHT_W+AO_TAG_W+:AO_VOXEL_W] *
          ret_entry[port*RET_W+:WEIGHT_SPLIT];
      ret_high_a[port*HIGH_PROD_W+:HIGH_PROD_W] <=
          ret_entry[port*RET_W+AO_WEIGHT_W+AO_TAG_W+:AO_VOXEL_W] *
          ret_entry[port*RET_W+WEIGHT_SPLIT+:AO_WEIGHT_W-WEIGHT_SPLIT];
    end
  end

  // -----------------------------------------------------------------------------
  // Per-slot partial sums and totals
  // -----------------------------------------------------------------------------
  // The eight half products of a slot are reduced to a sum word and a carry
  // word by rows of full adders, with no carry chain, and both words are added
  // into the running sum. Every word wraps at AO_FSUM_W bits, as the running
  // sum does. The running sum is kept in two halves. The carry out of the low
  // half is registered and added into the high half one cycle later, so a
  // slot stays pending for that cycle after its last partial sum.
  localparam integer TERMS = 2 * AO_PORTS;
  localparam integer LOW_W = AO_FSUM_W / 2;
  localparam integer HIGH_W = AO_FSUM_W - LOW_W;
  localparam integer CARRY_W = 2;

  // Three words in, {carry, sum} out. The carry out of the top bit is dropped.
  function automatic [2*AO_FSUM_W-1:0] compress;
    input [AO_FSUM_W-1:0] first;
    input [AO_FSUM_W-1:0] second;
    input [AO_FSUM_W-1:0] third;
    reg [AO_FSUM_W-2:0] majority;
    begin
      majority = (first[AO_FSUM_W-2:0] & second[AO_FSUM_W-2:0]) |
          (first[AO_FSUM_W-2:0] & third[AO_FSUM_W-2:0]) |
          (second[AO_FSUM_W-2:0] & third[AO_FSUM_W-2:0]);
      compress = {majority, 1'b0, first ^ second ^ third};
    end
  endfunction

  reg [SLOTS-1:0] part_hit_b;
  reg [SLOTS-1:0] part_hit_c;
  reg [SLOTS-1:0] part_hit;
  reg [SLOTS-1:0] pending;
  reg [AO_FSUM_W-1:0] term[0:TERMS-1];
  reg [2*AO_FSUM_W-1:0] level1_a;
  reg [2*AO_FSUM_W-1:0] level1_b;
  reg [2*AO_FSUM_W-1:0] level2_a;
  reg [2*AO_FSUM_W-1:0] level2_b;
  reg [2*AO_FSUM_W-1:0] level3;
  reg [2*AO_FSUM_W-1:0] level4;
  reg [SLOTS*AO_FSUM_W-1:0] word_sum;
  reg [SLOTS*AO_FSUM_W-1:0] word_carry;
  reg [SLOTS*AO_FSUM_W-1:0] sum_b;
  reg [SLOTS*AO_FSUM_W-1:0] carry_b;
  reg [LOW_W-1:0] fsum_low[0:SLOTS-1];
  reg [HIGH_W-1:0] fsum_high[0:SLOTS-1];
  reg [CARRY_W-1:0] fsum_carry[0:SLOTS-1];
  reg [LOW_W+CARRY_W-1:0] low_sum[0:SLOTS-1];

  // Compress the half products
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      part_hit[slot] = |ret_match_a[slot*AO_PORTS+:AO_PORTS];
      for (port = 0; port < AO_PORTS; port = port + 1) begin
        term[2*port] = {{(AO_FSUM_W - LOW_PROD_W) {1'b0}}, ret_low_a[port*LOW_PROD_W+:LOW_PROD_W]} &
            {AO_FSUM_W{ret_match_a[slot*AO_PORTS+port]}};
        term[2*port+1] = {
          {(AO_FSUM_W - HIGH_PROD_W - WEIGHT_SPLIT) {1'b0}},
          ret_high_a[port*HIGH_PROD_W+:HIGH_PROD_W],
          {WEIGHT_SPLIT{1'b0}}
        } & {AO_FSUM_W{ret_match_a[slot*AO_PORTS+port]}};
      end
      level1_a = compress(term[0], term[1], term[2]);
      level1_b = compress(term[3], term[4], term[5]);
      level2_a =
          compress(level1_a[0+:AO_FSUM_W], level1_a[AO_FSUM_W+:AO_FSUM_W], level1_b[0+:AO_FSUM_W]);
      level2_b = compress(level1_b[AO_FSUM_W+:AO_FSUM_W], term[6], term[7]);
      level3 =
          compress(level2_a[0+:AO_FSUM_W], level2_a[AO_FSUM_W+:AO_FSUM_W], level2_b[0+:AO_FSUM_W]);
      level4 = compress(level3[0+:AO_FSUM_W], level3[AO_FSUM_W+:AO_FSUM_W],
                        level2_b[AO_FSUM_W+:AO_FSUM_W]);
      word_sum[slot*AO_FSUM_W+:AO_FSUM_W] = level4[0+:AO_FSUM_W];
      word_carry[slot*AO_FSUM_W+:AO_FSUM_W] = level4[AO_FSUM_W+:AO_FSUM_W];
      pending[slot] = part_hit[slot] || part_hit_b[slot] || part_hit_c[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_hit_b <= {SLOTS{1'b0}};
      part_hit_c <= {SLOTS{1'b0}};
    end else begin
      part_hit_b <= part_hit;
      part_hit_c <= part_hit_b;
    end
  end

  // Accumulate in halves
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      low_sum[slot] = {{CARRY_W{1'b0}}, fsum_low[slot]} +
          {{CARRY_W{1'b0}}, sum_b[slot*AO_FSUM_W+:LOW_W]} +
          {{CARRY_W{1'b0}}, carry_b[slot*AO_FSUM_W+:LOW_W]};
    end
  end

  // Both words are zero in a slot without a hit, so both halves add every cycle.
  always @(posedge clk) begin
    sum_b   <= word_sum;
    carry_b <= word_carry;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (fsum_clear && (fsum_clear_tag == slot[AO_TAG_W-1:0])) begin
        fsum_low[slot]   <= {LOW_W{1'b0}};
        fsum_high[slot]  <= {HIGH_W{1'b0}};
        fsum_carry[slot] <= {CARRY_W{1'b0}};
      end else begin
        fsum_low[slot] <= low_sum[slot][LOW_W-1:0];
        fsum_high[slot] <= fsum_high[slot] + sum_b[slot*AO_FSUM_W+LOW_W+:HIGH_W] +
            carry_b[slot*AO_FSUM_W+LOW_W+:HIGH_W] + {{(HIGH_W - CARRY_W) {1'b0}}, fsum_carry[slot]};
        fsum_carry[slot] <= low_sum[slot][LOW_W+:CARRY_W];
      end
    end
  end

  // -----------------------------------------------------------------------------
  // Outstanding reads and sum completion
  // -----------------------------------------------------------------------------
  reg [ OUT_W-1:0] out_count[0:SLOTS-1];
  reg [MOVE_W-1:0] out_add  [0:SLOTS-1];
  reg [MOVE_W-1:0] out_sub  [0:SLOTS-1];
  reg [ SLOTS-1:0] complete;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      out_add[slot] = {MOVE_W{1'b0}};
      out_sub[slot] = {MOVE_W{1'b0}};
      for (port = 0; port < AO_PORTS; port = port + 1) begin
        if (fsum_push_valid[port] && (fsum_push_tag == slot[AO_TAG_W-1:0])) begin
          out_add[slot] = out_add[slot] + 1'b1;
        end
        if (ret_valid[port] && (ret_entry[port*RET_W+AO_WEIGHT_W+:AO_TAG_W] == slot[AO_TAG_W-1:0]))
        begin
          out_sub[slot] = out_sub[slot] + 1'b1;
        end
      end
      complete[slot] = fsum_summing[slot] && (out_count[slot] == {OUT_W{1'b0}}) && !pending[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        out_count[slot] <= {OUT_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        out_count[slot] <= out_count[slot] + {{(OUT_W - MOVE_W) {1'b0}}, out_add[slot]} -
            {{(OUT_W - MOVE_W) {1'b0}}, out_sub[slot]};
      end
    end
  end

  genvar count_slot;
  generate
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin : g_count
      assign fsum_outstanding[count_slot*OUT_W+:OUT_W] = out_count[count_slot];
    end
  endgenerate

  // -----------------------------------------------------------------------------
  // Ratio request
  // -----------------------------------------------------------------------------
  reg                offer_valid;
  reg [AO_TAG_W-1:0] offer_tag;
  reg [   RAT_W-1:0] offer_entry;
  reg [AO_TAG_W-1:0] pick;

  always @(*) begin
    pick = {AO_TAG_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (complete[slot]) begin
        pick = slot[AO_TAG_W-1:0];
      end
    end
  end

  wire offer_load = (!offer_valid || rat_grant) && (|complete);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (offer_load) begin
      offer_valid <= 1'b1;
    end else if (rat_grant) begin
      offer_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (offer_load) begin
      offer_tag <= pick;
      offer_entry <= {fsum_factors[pick*FACTOR_W+:FACTOR_W], fsum_high[pick], fsum_low[pick], pick};
    end
  end

  assign fsum_rat_valid  = offer_valid;
  assign fsum_rat_entry  = offer_entry;
  assign fsum_offer_load = offer_load;
  assign fsum_offer_pick = pick;
  assign fsum_offer_tag  = offer_tag;

endmodule
