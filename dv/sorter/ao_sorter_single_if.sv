// =============================================================================
// ao_sorter_single_if.sv : single streams of the sorter testbench
// =============================================================================
interface ao_sorter_single_if (
    input logic aclk,
    input logic aresetn
);
  localparam int STREAMS = 8;

  logic [63:0] tdata [STREAMS];
  logic        tvalid[STREAMS];
  logic        tready[STREAMS];
endinterface
