// =============================================================================
// ao_motion_tb_pkg.sv : classes of the motion corrector testbench
// =============================================================================
package ao_motion_tb_pkg;

  typedef struct packed {
    logic [255:0] data;
    logic         nogap;
  } ao_word_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // One in PERCENT cycles, or zero cycles when PERCENT is zero
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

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

  `include "ao_scoreboard.svh"
  `include "ao_axil_master.svh"
  `include "ao_motion_driver.svh"
  `include "ao_motion_sink.svh"
  `include "ao_motion_script.svh"

endpackage
