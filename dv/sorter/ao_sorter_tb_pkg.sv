// =============================================================================
// ao_sorter_tb_pkg.sv : testbench classes of the sorter testbench
// =============================================================================
package ao_sorter_tb_pkg;

  typedef struct packed {
    logic [63:0] word;
    logic        nogap;
  } ao_single_t;


  // Kernel's CRC-8 over bits 127:8, most significant bit first
  function automatic logic [7:0] crc8_event(logic [127:0] word);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'hff;
    for (int bit_index = 127; bit_index >= 8; bit_index--) begin
      feedback = crc[7] ^ word[bit_index];
      crc      = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  `include "ao_tb_common.svh"
  `include "ao_scoreboard.svh"
  `include "ao_axil_master.svh"
  `include "ao_sorter_driver.svh"
  `include "ao_sorter_sink.svh"
  `include "ao_sorter_script.svh"

endpackage
