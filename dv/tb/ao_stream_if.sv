// =============================================================================
// ao_stream_if.sv : AXI4-Stream signals, up to 256 bits
// =============================================================================
interface ao_stream_if (
    input logic aclk,
    input logic aresetn
);
  logic [255:0] tdata;
  logic         tlast;
  logic         tvalid;
  logic         tready;
endinterface
