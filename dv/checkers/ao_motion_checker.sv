// =============================================================================
// ao_motion_checker.sv : motion corrector word balance assertions
// =============================================================================
module ao_motion_checker (
    input wire        clk,
    input wire        rst_n,
    input wire [14:0] scr_count,
    input wire [ 4:0] fmt_count,
    input wire        scr_idle,
    input wire        fmt_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer N_W = 32;

  wire [3:0] rejects = scr_count[AO_SC_CRYSTAL:AO_SC_CRC];

  reg [N_W-1:0] received;
  reg [N_W-1:0] finished;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received <= {N_W{1'b0}};
      finished <= {N_W{1'b0}};
    end else begin
      received <= received + scr_count[AO_SC_WORDS];
      finished <= finished + $countones(rejects) + $countones(fmt_count);
    end
  end

  // Every word taken is written or counted once, section 10.3
  a_word_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_idle && fmt_idle |-> received == finished);

endmodule

bind ao_motion ao_motion_checker u_ao_motion_checker (
    .clk      (aclk),
    .rst_n    (rst_n),
    .scr_count(scr_count),
    .fmt_count(fmt_count),
    .scr_idle (scr_idle),
    .fmt_idle (fmt_idle)
);
