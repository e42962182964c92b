// =============================================================================
// ao_setup_carry.v : circular buffer of carried event fields
// =============================================================================
module ao_setup_carry #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer READS  = 1,
    // derived, leave at its default
    parameter integer SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    cb_wr_en,
    cb_wr_slot,
    cb_wr_data,
    cb_rd_slot,
    cb_rd_data
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire cb_wr_en;
  input wire [SLOT_W-1:0] cb_wr_slot;
  input wire [WIDTH-1:0] cb_wr_data;
  input wire [READS*SLOT_W-1:0] cb_rd_slot;
  output wire [READS*WIDTH-1:0] cb_rd_data;

  localparam [SLOT_W:0] DEPTH_END = DEPTH[SLOT_W:0];

  // ===========================================================================
  // Entries
  // ===========================================================================
  reg [WIDTH-1:0] entry_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (cb_wr_en) begin
      entry_q[cb_wr_slot] <= cb_wr_data;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================
  genvar port;
  generate
    for (port = 0; port < READS; port = port + 1) begin : g_read
      wire [SLOT_W-1:0] slot = cb_rd_slot[port*SLOT_W+:SLOT_W];

      // A slot past the last entry reads zero, so a depth that is not a
      // power of two has a defined result.
      assign cb_rd_data[port*WIDTH+:WIDTH] = ({1'b0, slot} < DEPTH_END) ? entry_q[slot]
                                                                        : {WIDTH{1'b0}};
    end
  endgenerate

endmodule
