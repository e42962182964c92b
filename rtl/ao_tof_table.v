// =============================================================================
// ao_tof_table.v : lane copy of the TOF weight table
// =============================================================================
module ao_tof_table #(
    parameter integer PORTS   = 2,
    parameter integer ENTRIES = 128,
    parameter integer INDEX_W = $clog2(ENTRIES),
    parameter integer VALUE_W = 18,
    parameter integer CHORD_W = 14
) (
    input  wire                       clk,
    input  wire                       tof_wr_en,
    input  wire [        INDEX_W-1:0] tof_wr_index,
    input  wire [VALUE_W+CHORD_W-1:0] tof_wr_data,
    input  wire [  PORTS*INDEX_W-1:0] tof_rd_index,
    output reg  [  PORTS*VALUE_W-1:0] tof_rd_value,
    output reg  [  PORTS*CHORD_W-1:0] tof_rd_chord
);

  localparam integer WORD_W = VALUE_W + CHORD_W;

  // Table contents are not reset and survive a block reset.
  reg [WORD_W-1:0] tof_entry[0:ENTRIES-1];

  // -----------------------------------------------------------------------------
  // Broadcast write
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (tof_wr_en) begin
      tof_entry[tof_wr_index] <= tof_wr_data;
    end
  end

  // -----------------------------------------------------------------------------
  // Read ports
  // -----------------------------------------------------------------------------
  integer port;
  reg [WORD_W-1:0] tof_word;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      tof_word                            = tof_entry[tof_rd_index[port*INDEX_W+:INDEX_W]];
      tof_rd_value[port*VALUE_W+:VALUE_W] = tof_word[VALUE_W-1:0];
      tof_rd_chord[port*CHORD_W+:CHORD_W] = tof_word[WORD_W-1:VALUE_W];
    end
  end

endmodule
