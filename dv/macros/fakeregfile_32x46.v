// =============================================================================
// fakeregfile_32x46.v : simulation model of the 32x46 register file
// =============================================================================
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] array[0:31];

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
