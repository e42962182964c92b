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
  localparam integer FPROD_W = AO_VOXEL_W + AO_WEIGHT_W;
  localparam integer PART_W = FPROD_W + 2;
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
  reg [SLOTS*AO_PORTS-1:0] ret_match_a;
  reg [AO_PORTS*FPROD_W-1:0] ret_prod_a;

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
      ret_prod_a[port*FPROD_W+:FPROD_W] <=
          ret_entry[port*RET_W+AO_WEIGHT_W+AO_TAG_W+:AO_VOXEL_W] *
          ret_entry[port*RET_W+:AO_WEIGHT_W];
    end
  end

  // -----------------------------------------------------------------------------
  // Per-slot partial sums and totals
  // -----------------------------------------------------------------------------
  // The running sum is kept in two halves. The carry out of the low half is
  // registered and added into the high half one cycle later, so a slot stays
  // pending for that cycle after its last partial sum.
  localparam integer LOW_W = AO_FSUM_W / 2;
  localparam integer HIGH_W = AO_FSUM_W - LOW_W;

  reg [SLOTS-1:0] part_hit_b;
  reg [SLOTS-1:0] part_hit_c;
  reg [SLOTS*PART_W-1:0] part_b;
  reg [SLOTS*PART_W-1:0] part_sum;
  reg [SLOTS-1:0] part_hit;
  reg [SLOTS-1:0] pending;
  reg [LOW_W-1:0] fsum_low[0:SLOTS-1];
  reg [HIGH_W-1:0] fsum_high[0:SLOTS-1];
  reg [SLOTS-1:0] fsum_carry;
  reg [AO_FSUM_W-1:0] part_wide[0:SLOTS-1];
  reg [LOW_W:0] low_sum[0:SLOTS-1];

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      part_sum[slot*PART_W+:PART_W] = {PART_W{1'b0}};
      part_hit[slot] = |ret_match_a[slot*AO_PORTS+:AO_PORTS];
      for (port = 0; port < AO_PORTS; port = port + 1) begin
        if (ret_match_a[slot*AO_PORTS+port]) begin
          part_sum[slot*PART_W+:PART_W] = part_sum[slot*PART_W+:PART_W] +
              {2'b00, ret_prod_a[port*FPROD_W+:FPROD_W]};
        end
      end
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
      part_wide[slot] = {{(AO_FSUM_W - PART_W) {1'b0}}, part_b[slot*PART_W+:PART_W]};
      low_sum[slot]   = {1'b0, fsum_low[slot]} + {1'b0, part_wide[slot][LOW_W-1:0]};
    end
  end

  // part_b is zero in a slot without a hit, so both halves add every cycle.
  always @(posedge clk) begin
    part_b <= part_sum;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (fsum_clear && (fsum_clear_tag == slot[AO_TAG_W-1:0])) begin
        fsum_low[slot]   <= {LOW_W{1'b0}};
        fsum_high[slot]  <= {HIGH_W{1'b0}};
        fsum_carry[slot] <= 1'b0;
      end else begin
        fsum_low[slot] <= low_sum[slot][LOW_W-1:0];
        fsum_high[slot]  <= fsum_high[slot] + part_wide[slot][AO_FSUM_W-1:LOW_W] +
            {{(HIGH_W - 1) {1'b0}}, fsum_carry[slot]};
        fsum_carry[slot] <= low_sum[slot][LOW_W];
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
