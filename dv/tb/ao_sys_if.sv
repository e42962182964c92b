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
endinterface
