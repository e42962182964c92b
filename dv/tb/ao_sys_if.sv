// =============================================================================
// ao_sys_if.sv : testbench clock, reset and cycle count
// =============================================================================
interface ao_sys_if (
    input logic aclk
);
  logic            aresetn = 1'b1;
  logic            irq;
  longint unsigned cycle = 0;

  always @(posedge aclk) cycle <= cycle + 1;

  // From a random start state the synchronized reset can already be low, so
  // the flops see no reset edge and only clear at the first rising edge. Every
  // assertion skips that edge to avoid reporting the start state.
  initial begin
    $assertoff;
    @(negedge aclk);
    $asserton;
  end
endinterface
