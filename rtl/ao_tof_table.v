// =============================================================================
// ao_tof_table.v : lane copy of the TOF weight table
// =============================================================================
module ao_tof_table #(
    parameter integer PORTS   = 2,
    parameter integer ENTRIES = 128,
    parameter integer INDEX_W = $clog2(ENTRIES),
    parameter integer VALUE_W = 25
) (
    clk,
    tof_wr_en,
    tof_wr_index,
    tof_wr_data,
    tof_rd_index,
    tof_rd_value,
    tof_rd_next
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire tof_wr_en;
  input wire [INDEX_W-1:0] tof_wr_index;
  input wire [VALUE_W-1:0] tof_wr_data;
  input wire [PORTS*INDEX_W-1:0] tof_rd_index;
  output reg [PORTS*VALUE_W-1:0] tof_rd_value;
  output reg [PORTS*VALUE_W-1:0] tof_rd_next;

  // Table contents are not reset and survive a block reset.
  reg [VALUE_W-1:0] tof_entry[0:ENTRIES-1];

  // -----------------------------------------------------------------------------
  // Broadcast write
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (tof_wr_en) begin
      tof_entry[tof_wr_index] <= tof_wr_data;
    end
  end

  // -----------------------------------------------------------------------------
  // Entry and next entry per port
  // -----------------------------------------------------------------------------
  // The next entry is a second mux over the same flops, shifted by one, so no
  // index adder sits in front of it. Past the last entry it reads zero.
  integer                       port;
  integer                       entry;
  reg     [        INDEX_W-1:0] read_index;
  reg     [ENTRIES*VALUE_W-1:0] next_flat;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (entry == ENTRIES - 1) begin
        next_flat[entry*VALUE_W+:VALUE_W] = {VALUE_W{1'b0}};
      end else begin
        next_flat[entry*VALUE_W+:VALUE_W] = tof_entry[entry+1];
      end
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      read_index                          = tof_rd_index[port*INDEX_W+:INDEX_W];
      tof_rd_value[port*VALUE_W+:VALUE_W] = tof_entry[read_index];
      tof_rd_next[port*VALUE_W+:VALUE_W]  = next_flat[read_index*VALUE_W+:VALUE_W];
    end
  end

endmodule
