// =============================================================================
// ao_motion_endpoint_checker.sv : endpoint unit slot and bank assertions
// =============================================================================
module ao_motion_endpoint_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         scr_valid,
    input wire         scr_marker,
    input wire         scr_bank,
    input wire [111:0] scr_word,
    input wire         end_bank_release,
    input wire         end_release_bank,
    input wire         end_valid,
    input wire         end_marker,
    input wire [111:0] end_word,
    input wire [ 28:0] end_a_x,
    input wire [ 28:0] end_a_y,
    input wire [ 28:0] end_a_z,
    input wire [ 28:0] end_b_x,
    input wire [ 28:0] end_b_y,
    input wire [ 28:0] end_b_z,
    input wire [ 52:0] end_length_sq
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LATENCY = AO_MC_ENDPOINT_LATENCY;
  localparam integer READ = AO_MC_BANK_READ_STAGE;

  // ===========================================================================
  // Slots
  // ===========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) scr_valid |-> ##LATENCY end_valid);

  a_bubble_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !scr_valid |-> ##LATENCY !end_valid);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) scr_valid |-> ##LATENCY end_marker == $past(
      scr_marker, LATENCY
  ));

  a_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) scr_valid |-> ##LATENCY end_word == $past(
      scr_word, LATENCY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({end_valid, end_bank_release}));

  // A marker does no arithmetic, so its slot leaves with zero numbers.
  a_marker_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_marker |-> {end_a_x, end_a_y, end_a_z, end_b_x, end_b_y, end_b_z} == '0
      && end_length_sq == '0);

  // ===========================================================================
  // Bank read
  // ===========================================================================
  a_release_at_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_valid |-> ##READ end_bank_release && end_release_bank == $past(
      scr_bank, READ
  ));

  a_release_only_words :
  assert property (@(posedge clk) disable iff (!rst_n) !scr_valid |-> ##READ !end_bank_release);

endmodule

bind ao_motion_endpoint ao_motion_endpoint_checker u_ao_motion_endpoint_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .scr_valid       (scr_valid),
    .scr_marker      (scr_marker),
    .scr_bank        (scr_bank),
    .scr_word        (scr_word),
    .end_bank_release(end_bank_release),
    .end_release_bank(end_release_bank),
    .end_valid       (end_valid),
    .end_marker      (end_marker),
    .end_word        (end_word),
    .end_a_x         (end_a_x),
    .end_a_y         (end_a_y),
    .end_a_z         (end_a_z),
    .end_b_x         (end_b_x),
    .end_b_y         (end_b_y),
    .end_b_z         (end_b_z),
    .end_length_sq   (end_length_sq)
);
