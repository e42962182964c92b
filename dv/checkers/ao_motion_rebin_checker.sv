// =============================================================================
// ao_motion_rebin_checker.sv : rebin unit slot and drop assertions
// =============================================================================
module ao_motion_rebin_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         int_valid,
    input wire         int_marker,
    input wire         int_miss,
    input wire [111:0] int_word,
    input wire [ 10:0] reg_crystals,
    input wire [  7:0] reg_ring_count,
    input wire [  8:0] reg_tof_limit,
    input wire         reb_valid,
    input wire         reb_marker,
    input wire [  1:0] reb_drop,
    input wire [111:0] reb_word
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LATENCY = AO_MC_REBIN_LATENCY;
  localparam integer PASS_LSB = AO_MW_SEQ_MSB + 1;

  // Crystal pair and TOF bin of the word, bits 125:82 of the event
  localparam integer FIELDS_LSB = AO_MW_TOF_LSB - PASS_LSB;
  localparam integer FIELDS_W = AO_MW_RING_A_MSB - AO_MW_TOF_LSB + 1;
  localparam logic [111:0] KEPT = ~({{(112 - FIELDS_W) {1'b0}}, {FIELDS_W{1'b1}}} << FIELDS_LSB);

  logic [AO_MC_RING_W-1:0] ring_a;
  logic [AO_MC_RING_W-1:0] ring_b;
  logic [AO_MC_INDEX_W-1:0] index_a;
  logic [AO_MC_INDEX_W-1:0] index_b;
  logic signed [AO_MC_TOF_W:0] tof;
  logic signed [AO_MC_TOF_W:0] limit;

  assign ring_a = reb_word[AO_MW_RING_A_LSB-PASS_LSB+:AO_MC_RING_W];
  assign ring_b = reb_word[AO_MW_RING_B_LSB-PASS_LSB+:AO_MC_RING_W];
  assign index_a = reb_word[AO_MW_INDEX_A_LSB-PASS_LSB+:AO_MC_INDEX_W];
  assign index_b = reb_word[AO_MW_INDEX_B_LSB-PASS_LSB+:AO_MC_INDEX_W];
  assign tof = {reb_word[AO_MW_TOF_MSB-PASS_LSB], reb_word[AO_MW_TOF_LSB-PASS_LSB+:AO_MC_TOF_W]};
  assign limit = {2'b00, reg_tof_limit};

  // ===========================================================================
  // Slots
  // ===========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) int_valid |-> ##LATENCY reb_valid);

  a_bubble_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !int_valid |-> ##LATENCY !reb_valid);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) int_valid |-> ##LATENCY reb_marker == $past(
      int_marker, LATENCY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({reb_valid, reb_drop}));

  // ===========================================================================
  // Markers
  // ===========================================================================
  a_marker_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_valid && int_marker |-> ##LATENCY reb_word == $past(
      int_word, LATENCY
  ));

  a_marker_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      reb_valid && reb_marker |-> reb_drop == AO_MC_DROP_NONE);

  // ===========================================================================
  // Events
  // ===========================================================================
  a_miss_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_valid && !int_marker |-> ##LATENCY (reb_drop == AO_MC_DROP_MISS) == $past(
      int_miss, LATENCY
  ));

  logic [111:0] kept_in;
  logic [111:0] kept_out;

  assign kept_in  = int_word & KEPT;
  assign kept_out = reb_word & KEPT;

  a_event_fields_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_valid && !int_marker |-> ##LATENCY (reb_drop != AO_MC_DROP_NONE
      || kept_out == $past(
      kept_in, LATENCY
  )));

  a_written_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reb_valid && !reb_marker && reb_drop == AO_MC_DROP_NONE
      |-> {1'b0, ring_a} < reg_ring_count && {1'b0, ring_b} < reg_ring_count
      && {1'b0, index_a} < reg_crystals && {1'b0, index_b} < reg_crystals
      && tof <= limit && tof >= -limit);

endmodule

bind ao_motion_rebin ao_motion_rebin_checker u_ao_motion_rebin_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .int_valid     (int_valid),
    .int_marker    (int_marker),
    .int_miss      (int_miss),
    .int_word      (int_word),
    .reg_crystals  (reg_crystals),
    .reg_ring_count(reg_ring_count),
    .reg_tof_limit (reg_tof_limit),
    .reb_valid     (reb_valid),
    .reb_marker    (reb_marker),
    .reb_drop      (reb_drop),
    .reb_word      (reb_word)
);
