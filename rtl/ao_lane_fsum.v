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
  reg [AO_PORTS-1:0] ret_valid_a;
  reg [AO_PORTS*AO_TAG_W-1:0] ret_tag_a;
  reg [AO_PORTS*FPROD_W-1:0] ret_prod_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_a <= {AO_PORTS{1'b0}};
    end else begin
      ret_valid_a <= ret_valid;
    end
  end

  always @(posedge clk) begin
    for (port = 0; port < AO_PORTS; port = port + 1) begin
      ret_tag_a[port*AO_TAG_W+:AO_TAG_W] <= ret_entry[port*RET_W+AO_WEIGHT_W+:AO_TAG_W];
      ret_prod_a[port*FPROD_W+:FPROD_W] <=
          ret_entry[port*RET_W+AO_WEIGHT_W+AO_TAG_W+:AO_VOXEL_W] *
          ret_entry[port*RET_W+:AO_WEIGHT_W];
    end
  end

  // -----------------------------------------------------------------------------
  // Per-slot partial sums and totals
  // -----------------------------------------------------------------------------
  reg [SLOTS-1:0] part_hit_b;
  reg [SLOTS*PART_W-1:0] part_b;
  reg [SLOTS*PART_W-1:0] part_sum;
  reg [SLOTS-1:0] part_hit;
  reg [SLOTS-1:0] pending;
  reg [AO_FSUM_W-1:0] fsum[0:SLOTS-1];

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      part_sum[slot*PART_W+:PART_W] = {PART_W{1'b0}};
      part_hit[slot] = 1'b0;
      for (port = 0; port < AO_PORTS; port = port + 1) begin
        if (ret_valid_a[port] && (ret_tag_a[port*AO_TAG_W+:AO_TAG_W] == slot[AO_TAG_W-1:0])) begin
          part_sum[slot*PART_W+:PART_W] = part_sum[slot*PART_W+:PART_W] +
              {2'b00, ret_prod_a[port*FPROD_W+:FPROD_W]};
          part_hit[slot] = 1'b1;
        end
      end
      pending[slot] = part_hit[slot] || part_hit_b[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_hit_b <= {SLOTS{1'b0}};
    end else begin
      part_hit_b <= part_hit;
    end
  end

  always @(posedge clk) begin
    part_b <= part_sum;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (fsum_clear && (fsum_clear_tag == slot[AO_TAG_W-1:0])) begin
        fsum[slot] <= {AO_FSUM_W{1'b0}};
      end else if (part_hit_b[slot]) begin
        fsum[slot] <= fsum[slot] + {{(AO_FSUM_W - PART_W) {1'b0}}, part_b[slot*PART_W+:PART_W]};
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
      offer_tag   <= pick;
      offer_entry <= {fsum_factors[pick*FACTOR_W+:FACTOR_W], fsum[pick], pick};
    end
  end

  assign fsum_rat_valid  = offer_valid;
  assign fsum_rat_entry  = offer_entry;
  assign fsum_offer_load = offer_load;
  assign fsum_offer_pick = pick;
  assign fsum_offer_tag  = offer_tag;

endmodule
