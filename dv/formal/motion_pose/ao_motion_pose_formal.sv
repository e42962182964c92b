// =============================================================================
// ao_motion_pose_formal.sv : pose bank ownership and mark wait proof
// =============================================================================
module ao_motion_pose_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [255:0] s_axis_pose_tdata,
    input logic         s_axis_pose_tvalid,
    input logic         reg_run,
    input logic         reg_resync,
    input logic         reg_pose_clear,
    input logic [ 23:0] reg_pose_wait,
    input logic [ 23:0] reg_norm_tol,
    input logic         scr_mark_valid,
    input logic [ 47:0] scr_mark_time,
    input logic         scr_valid
);

  `include "ao_motion_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int READ = AO_MC_BANK_READ_STAGE;
  localparam int AGE_W = 6;
  localparam int QUIET_W = AO_MC_WAIT_W + 2;
  localparam logic [AGE_W-1:0] AGE_CAP = '1;

  // The wait bound past POSE_WAIT, section 7.3 of the specification
  localparam int WAIT_EXTRA = READ + 1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                          s_axis_pose_tready;
  logic                          pose_mark_done;
  logic                          pose_bank;
  logic [    AO_MC_MATRIX_W-1:0] pose_matrix_0;
  logic [    AO_MC_MATRIX_W-1:0] pose_matrix_1;
  logic [ AO_MC_TRANS_BUS_W-1:0] pose_trans_0;
  logic [ AO_MC_TRANS_BUS_W-1:0] pose_trans_1;
  logic [           AO_PC_W-1:0] pose_count;
  logic                          pose_seeded;
  logic                          pose_idle;
  logic [           AO_PF_W-1:0] pose_in_force;
  logic [AO_MC_POSE_LEVEL_W-1:0] pose_level;

  // The endpoint unit's bank stages, as its own proof and checker state them
  logic [READ:1] stage_valid;
  logic [READ:1] stage_bank;

  ao_motion_pose u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_pose_tdata (s_axis_pose_tdata),
      .s_axis_pose_tvalid(s_axis_pose_tvalid),
      .s_axis_pose_tready(s_axis_pose_tready),
      .reg_run           (reg_run),
      .reg_resync        (reg_resync),
      .reg_pose_clear    (reg_pose_clear),
      .reg_pose_wait     (reg_pose_wait),
      .reg_norm_tol      (reg_norm_tol),
      .scr_mark_valid    (scr_mark_valid),
      .scr_mark_time     (scr_mark_time),
      .scr_valid         (scr_valid),
      .scr_bank          (pose_bank),
      .end_bank_release  (stage_valid[READ]),
      .end_release_bank  (stage_bank[READ]),
      .pose_mark_done    (pose_mark_done),
      .pose_bank         (pose_bank),
      .pose_matrix_0     (pose_matrix_0),
      .pose_matrix_1     (pose_matrix_1),
      .pose_trans_0      (pose_trans_0),
      .pose_trans_1      (pose_trans_1),
      .pose_count        (pose_count),
      .pose_seeded       (pose_seeded),
      .pose_idle         (pose_idle),
      .pose_in_force     (pose_in_force),
      .pose_level        (pose_level)
  );

  wire [1:0] state = u_dut.pose_state;
  wire [AO_MC_WAIT_W-1:0] waited = u_dut.pose_waited;
  wire [4:0] count_0 = u_dut.pose_bank_count[0];
  wire [4:0] count_1 = u_dut.pose_bank_count[1];
  wire bank_write = u_dut.pose_bank_write;
  wire pop = u_dut.pose_pop;
  wire cand_valid = u_dut.pose_cand_valid;
  wire selecting = u_dut.pose_selecting;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire checking = started && rst_n;

  // ---------------------------------------------------------------------------
  // Screen and endpoint rules
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_bank  <= '0;
    end else begin
      stage_valid <= {stage_valid[READ-1:1], scr_valid};
      stage_bank  <= {stage_bank[READ-1:1], pose_bank};
    end
  end

  logic mark_held;
  logic [47:0] mark_time_held;
  logic [23:0] pose_wait_held;
  logic [23:0] norm_tol_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_held      <= 1'b0;
      mark_time_held <= '0;
      pose_wait_held <= '0;
      norm_tol_held  <= '0;
    end else begin
      mark_held      <= scr_mark_valid && !pose_mark_done;
      mark_time_held <= scr_mark_time;
      pose_wait_held <= reg_pose_wait;
      norm_tol_held  <= reg_norm_tol;
    end
  end

  wire waiting = scr_mark_valid && !pose_mark_done;
  wire pipe_empty = (stage_valid == '0) && !scr_valid;

  always_comb begin
    if (!rst_n) assume (!scr_mark_valid && !scr_valid);
    // A mark stays at the screen with its time until it is released
    if (mark_held) assume (scr_mark_valid && (scr_mark_time == mark_time_held));
    // Nothing passes a waiting mark, and a released mark leaves at once
    if (scr_mark_valid) assume (scr_valid == pose_mark_done);
    // Configuration changes only while the block is idle
    if (started && !pose_idle) assume (reg_pose_wait == pose_wait_held);
    if (started && !pose_idle) assume (reg_norm_tol == norm_tol_held);
    if (reg_pose_clear) assume (pose_idle && pipe_empty);
  end

  // ---------------------------------------------------------------------------
  // Mark wait bookkeeping
  // ---------------------------------------------------------------------------
  // age counts every cycle of the wait and saturates, quiet counts the cycles
  // in which no pose was popped.
  logic [AGE_W-1:0] age;
  logic [QUIET_W-1:0] quiet;
  logic mark_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age       <= '0;
      quiet     <= '0;
      mark_bank <= 1'b0;
    end else begin
      if (waiting) begin
        if (age != AGE_CAP) age <= age + 1'b1;
        if (!pop) quiet <= quiet + 1'b1;
      end else begin
        age   <= '0;
        quiet <= '0;
      end
      if (reg_pose_clear) mark_bank <= 1'b0;
      else if (pose_mark_done) mark_bank <= pose_bank;
    end
  end

  // Words between stage 1 and the bank read, by bank
  function automatic logic [5:0] words_of(input logic bank);
    words_of = '0;
    for (int s = 1; s <= READ; s++) words_of += 6'(stage_valid[s] && (stage_bank[s] == bank));
  endfunction

  wire target = ~pose_bank;

  // Words of the target bank before their read stage
  function automatic logic target_named(input logic bank);
    target_named = scr_valid && (pose_bank == bank);
    for (int s = 1; s < READ; s++) target_named |= stage_valid[s] && (stage_bank[s] == bank);
  endfunction

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  logic [AO_MC_MATRIX_W-1:0] matrix_0_past;
  logic [AO_MC_MATRIX_W-1:0] matrix_1_past;
  logic [AO_MC_TRANS_BUS_W-1:0] trans_0_past;
  logic [AO_MC_TRANS_BUS_W-1:0] trans_1_past;
  logic bank_past;
  logic write_past;
  logic target_past;
  logic clear_past;

  always_ff @(posedge clk) begin
    matrix_0_past <= pose_matrix_0;
    matrix_1_past <= pose_matrix_1;
    trans_0_past  <= pose_trans_0;
    trans_1_past  <= pose_trans_1;
    bank_past     <= pose_bank;
    write_past    <= bank_write;
    target_past   <= target;
    clear_past    <= reg_pose_clear;
  end

  logic released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 1'b0;
    else released <= 1'b1;
  end

  always_comb begin
    if (checking) begin
      // A bank is written only by a waiting mark, and never under a word
      // that names it before its read stage
      if (bank_write) assert (waiting && !target_named(target));
      if (released && !clear_past) begin
        if ((pose_matrix_0 != matrix_0_past) || (pose_trans_0 != trans_0_past))
          assert (write_past && !target_past);
        if ((pose_matrix_1 != matrix_1_past) || (pose_trans_1 != trans_1_past))
          assert (write_past && target_past);
        // The bank in force flips only with that write
        if (pose_bank != bank_past) assert (write_past);
      end
      // Every word leaves with the bank in force at its mark
      if (scr_valid && !scr_mark_valid) assert (pose_bank == mark_bank);
      // The unit's word counts are exact
      assert (count_0 == 5'(words_of(1'b0)));
      assert (count_1 == 5'(words_of(1'b1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Mark wait bound
  // ---------------------------------------------------------------------------
  wire [QUIET_W-1:0] wait_limit = QUIET_W'(reg_pose_wait) + QUIET_W'(WAIT_EXTRA);

  always_comb begin
    if (checking) begin
      if (pose_mark_done) assert (scr_mark_valid);
      if (waiting) assert (quiet <= wait_limit);
      if (pose_mark_done) assert (quiet <= wait_limit);
    end
  end

  // Induction: the selection follows the wait bookkeeping
  always_comb begin
    if (checking) begin
      if (!scr_mark_valid) assert (state == 2'd0);
      if (!scr_mark_valid || (state != 2'd3)) assert (pose_bank == mark_bank);
      if (selecting) assert (QUIET_W'(waited) == quiet);
      if (selecting) assert (waited <= reg_pose_wait);
      if (state == 2'd2) assert (cand_valid && (age <= 6'(READ)) && (quiet <= QUIET_W'(age)));
      if (state == 2'd3) assert (quiet <= wait_limit);
      if (!scr_mark_valid) assert (!cand_valid);
      if (waiting && (age != AGE_CAP)) assert (quiet <= QUIET_W'(age));
      if (waiting && age == '0) assert (quiet == '0 && state == 2'd0);
      for (int s = 1; s <= READ; s++) if (waiting && (s <= age)) assert (!stage_valid[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (pose_mark_done && cand_valid && (quiet > 6'd2));
      cover (bank_write && (state == 2'd2));
      cover (pose_mark_done && (pose_level != '0));
      cover (pose_count[AO_PC_LATE]);
      cover (released && (pose_bank != bank_past));
    end
  end

endmodule
