// =============================================================================
// ao_motion_intersect_checker.sv : intersect unit slot assertions
// =============================================================================
module ao_motion_intersect_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         end_valid,
    input wire         end_marker,
    input wire [111:0] end_word,
    input wire         int_valid,
    input wire         int_marker,
    input wire         int_miss,
    input wire [111:0] int_word,
    input wire [ 28:0] int_p1_x,
    input wire [ 28:0] int_p1_y,
    input wire [ 28:0] int_p1_z,
    input wire [ 28:0] int_p2_x,
    input wire [ 28:0] int_p2_y,
    input wire [ 28:0] int_p2_z,
    input wire [ 31:0] int_offset
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LATENCY = AO_MC_INTERSECT_LATENCY;

  // ===========================================================================
  // Slots
  // ===========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> ##LATENCY int_valid);

  a_bubble_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !end_valid |-> ##LATENCY !int_valid);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> ##LATENCY int_marker == $past(
      end_marker, LATENCY
  ));

  a_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> ##LATENCY int_word == $past(
      end_word, LATENCY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({int_valid, int_miss}));

  // ===========================================================================
  // Markers and lines that miss
  // ===========================================================================
  a_marker_never_misses :
  assert property (@(posedge clk) disable iff (!rst_n) int_valid && int_marker |-> !int_miss);

  a_blank_numbers :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_valid && (int_marker || int_miss)
      |-> {int_p1_x, int_p1_y, int_p1_z, int_p2_x, int_p2_y, int_p2_z, int_offset} == '0);

endmodule

bind ao_motion_intersect ao_motion_intersect_checker u_ao_motion_intersect_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .end_valid (end_valid),
    .end_marker(end_marker),
    .end_word  (end_word),
    .int_valid (int_valid),
    .int_marker(int_marker),
    .int_miss  (int_miss),
    .int_word  (int_word),
    .int_p1_x  (int_p1_x),
    .int_p1_y  (int_p1_y),
    .int_p1_z  (int_p1_z),
    .int_p2_x  (int_p2_x),
    .int_p2_y  (int_p2_y),
    .int_p2_z  (int_p2_z),
    .int_offset(int_offset)
);
