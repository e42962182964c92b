// =============================================================================
// ao_tb_pkg.sv : testbench classes of the top-level testbench
// =============================================================================
package ao_tb_pkg;

  typedef struct packed {
    logic [255:0] data;
    logic         last;
  } ao_beat_t;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'd5;

  `include "ao_tb_common.svh"
  `include "ao_scoreboard.svh"
  `include "ao_axil_master.svh"
  `include "ao_axi_master.svh"
  `include "ao_stream_driver.svh"
  `include "ao_stream_sink.svh"
  `include "ao_script.svh"

endpackage
