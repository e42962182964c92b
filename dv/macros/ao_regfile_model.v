// =============================================================================
// ao_regfile_model.v : simulation model of the 1R1W register files
// =============================================================================
module ao_regfile_model #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  localparam integer NOTE_LIMIT = 20;

  reg     [ WIDTH-1:0] array      [0:DEPTH-1];

  // Last edge of each port, and a count of notes printed
  time                 read_time;
  reg                  read_on;
  reg     [ADDR_W-1:0] read_row;
  time                 write_time;
  reg                  write_on;
  reg     [ADDR_W-1:0] write_row;
  reg     [ WIDTH-1:0] write_bits;
  integer              notes = 0;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Bits that a write may change: mask one or unknown
  function [WIDTH-1:0] touched(input [WIDTH-1:0] mask);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        touched[bit_index] = mask[bit_index] !== 1'b0;
      end
    end
  endfunction

  // A row that an address with unknown bits may select
  function may_select(input [ADDR_W-1:0] addr, input [ADDR_W-1:0] row_bits);
    integer bit_index;
    begin
      may_select = 1'b1;
      for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1) begin
        if (addr[bit_index] === ~row_bits[bit_index]) may_select = 1'b0;
      end
    end
  endfunction

  function [WIDTH-1:0] corrupt(input [WIDTH-1:0] word, input [WIDTH-1:0] bits);
    begin
      corrupt = (word & ~bits) | ({WIDTH{1'bx}} & bits);
    end
  endfunction

  // Read and write of one row on one edge: the whole read word is X, because
  // the Liberty defines no outcome. The port whose edge is seen second
  // schedules the X after the read data.
  task collide;
    reg same_edge;
    begin
      same_edge = read_time == $time && write_time == $time;
      if (same_edge && read_on && write_on && may_select(write_row, read_row)) begin
        rdata_out <= {WIDTH{1'bx}};
        notes = notes + 1;
        if (notes <= NOTE_LIMIT)
          $display(
              "%m: read and write of row %0d on one edge at %0t, mask %h",
              read_row,
              $time,
              write_bits
          );
      end
    end
  endtask

  // ===========================================================================
  // Clock checks
  // ===========================================================================
  always @(rclk) begin
    if ($isunknown(rclk)) begin
      $error("%m: read clock unknown at %0t", $time);
      if (ren_in !== 1'b0) rdata_out <= {WIDTH{1'bx}};
    end
  end

  always @(wclk) begin : write_clock_check
    integer row;
    if ($isunknown(wclk)) begin
      $error("%m: write clock unknown at %0t", $time);
      if (wen_in !== 1'b0) begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          if (may_select(waddr_in, row[ADDR_W-1:0]))
            array[row] <= corrupt(array[row], touched(wmask_in));
        end
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  always @(posedge rclk) begin
    if (rclk === 1'b1) begin
      read_on  = ren_in === 1'b1 && !$isunknown(raddr_in);
      read_row = raddr_in;
      if (read_on) begin
        rdata_out <= array[raddr_in];
      end else if (ren_in !== 1'b0) begin
        rdata_out <= {WIDTH{1'bx}};
        notes = notes + 1;
        if (notes <= NOTE_LIMIT)
          $display("%m: read enable or address unknown at %0t, row %h", $time, raddr_in);
      end
      read_time = $time;
      collide;
    end
  end

  // ===========================================================================
  // Write port
  // ===========================================================================
  always @(posedge wclk) begin : write_port
    integer row;
    if (wclk === 1'b1) begin
      write_on   = wen_in !== 1'b0;
      write_row  = waddr_in;
      write_bits = touched(wmask_in);
      if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
        array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else if (wen_in !== 1'b0) begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          if (may_select(waddr_in, row[ADDR_W-1:0])) array[row] <= corrupt(array[row], write_bits);
        end
        notes = notes + 1;
        if (notes <= NOTE_LIMIT)
          $display(
              "%m: write enable or address unknown at %0t, enable %b, row %h",
              $time,
              wen_in,
              waddr_in
          );
      end
      write_time = $time;
      collide;
    end
  end

endmodule
