// =============================================================================
// ao_motion_pose_checker.sv : pose bank ownership and mark wait assertions
// =============================================================================
module ao_motion_pose_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_pose_clear,
    input wire [23:0] reg_pose_wait,
    input wire        scr_mark_valid,
    input wire        scr_valid,
    input wire        end_bank_release,
    input wire        end_release_bank,
    input wire        pose_mark_done,
    input wire        pose_bank,
    input wire        pose_pop,
    input wire        pose_bank_write,
    input wire [ 4:0] pose_count_0,
    input wire [ 4:0] pose_count_1
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUIET_W = AO_MC_WAIT_W + 2;
  localparam integer EXTRA_CYCLES = AO_MC_BANK_READ_STAGE + 1;
  localparam [QUIET_W-1:0] WAIT_EXTRA = EXTRA_CYCLES[QUIET_W-1:0];

  wire waiting = scr_mark_valid & ~pose_mark_done;
  wire [4:0] target_count = pose_bank ? pose_count_0 : pose_count_1;
  wire [4:0] release_count = end_release_bank ? pose_count_1 : pose_count_0;

  // Cycles of the wait in which no pose was popped
  reg [QUIET_W-1:0] quiet;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= {QUIET_W{1'b0}};
    else if (!waiting) quiet <= {QUIET_W{1'b0}};
    else if (!pose_pop) quiet <= quiet + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  a_bank_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_bank_write |-> waiting && !scr_valid && target_count == 5'd0);

  a_bank_flip_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_bank != $past(pose_bank) |-> $past(pose_bank_write || reg_pose_clear));

  a_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n) end_bank_release |-> release_count != 5'd0);

  // ---------------------------------------------------------------------------
  // Mark wait
  // ---------------------------------------------------------------------------
  a_done_needs_mark :
  assert property (@(posedge clk) disable iff (!rst_n) pose_mark_done |-> scr_mark_valid);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_mark_done |-> quiet <= {2'b00, reg_pose_wait} + WAIT_EXTRA);

endmodule

bind ao_motion_pose ao_motion_pose_checker u_ao_motion_pose_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_pose_clear  (reg_pose_clear),
    .reg_pose_wait   (reg_pose_wait),
    .scr_mark_valid  (scr_mark_valid),
    .scr_valid       (scr_valid),
    .end_bank_release(end_bank_release),
    .end_release_bank(end_release_bank),
    .pose_mark_done  (pose_mark_done),
    .pose_bank       (pose_bank),
    .pose_pop        (pose_pop),
    .pose_bank_write (pose_bank_write),
    .pose_count_0    (pose_bank_count[0]),
    .pose_count_1    (pose_bank_count[1])
);
