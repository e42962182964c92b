// =============================================================================
// ao_lane_fifo.v : lane step buffer in flops
// =============================================================================
module ao_lane_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = $clog2(DEPTH)
) (
    clk,
    rst_n,
    fifo_push,
    fifo_push_data,
    fifo_pop,
    fifo_head,
    fifo_empty,
    fifo_full
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_push_data;
  input wire fifo_pop;
  output wire [WIDTH-1:0] fifo_head;
  output wire fifo_empty;
  output wire fifo_full;

  localparam [PTR_W-1:0] LAST_ENTRY = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [PTR_W:0] DEPTH_COUNT = DEPTH[PTR_W:0];

  reg [WIDTH-1:0] fifo_mem       [0:DEPTH-1];
  reg [PTR_W-1:0] fifo_write_ptr;
  reg [PTR_W-1:0] fifo_read_ptr;
  reg [  PTR_W:0] fifo_count;

  // -----------------------------------------------------------------------------
  // Storage
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_write_ptr] <= fifo_push_data;
    end
  end

  // -----------------------------------------------------------------------------
  // Head select
  // -----------------------------------------------------------------------------
  // Select by comparison so that a depth other than a power of two leaves no
  // pointer value that reads past the array.
  integer             entry;
  reg     [WIDTH-1:0] head_data;

  always @(*) begin
    head_data = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (fifo_read_ptr == entry[PTR_W-1:0]) begin
        head_data = fifo_mem[entry];
      end
    end
  end

  assign fifo_head  = head_data;
  assign fifo_empty = (fifo_count == {(PTR_W + 1) {1'b0}});
  assign fifo_full  = (fifo_count == DEPTH_COUNT);

  // -----------------------------------------------------------------------------
  // Pointers and count
  // -----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr <= {PTR_W{1'b0}};
      fifo_read_ptr  <= {PTR_W{1'b0}};
      fifo_count     <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_write_ptr <= (fifo_write_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_write_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_ptr <= (fifo_read_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_read_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

endmodule
