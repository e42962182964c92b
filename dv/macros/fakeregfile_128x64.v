// =============================================================================
// fakeregfile_128x64.v : simulation model of the 128x64 register file
// =============================================================================
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] array[0:127];

  // Read before write on a shared edge, so a read of the address being
  // written returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
