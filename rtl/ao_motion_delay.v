// =============================================================================
// ao_motion_delay.v : fixed delay line for datapath fields
// =============================================================================
module ao_motion_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    clk,
    dly_in,
    dly_out
);

  input wire clk;
  input wire [WIDTH-1:0] dly_in;
  output wire [WIDTH-1:0] dly_out;

  reg [WIDTH*DEPTH-1:0] dly_chain;

  generate
    if (DEPTH == 1) begin : g_single
      always @(posedge clk) begin
        dly_chain <= dly_in;
      end
    end else begin : g_chain
      always @(posedge clk) begin
        dly_chain <= {dly_chain[WIDTH*(DEPTH-1)-1:0], dly_in};
      end
    end
  endgenerate

  assign dly_out = dly_chain[WIDTH*DEPTH-1-:WIDTH];

endmodule
