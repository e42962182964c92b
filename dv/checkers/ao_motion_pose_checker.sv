// =============================================================================
// ao_motion_pose_checker.sv : pose intake, queue, selection and bank counts
// =============================================================================

module ao_motion_pose_checker #(
    parameter integer DEPTH        = 8,
    parameter integer LEVEL_W      = 4,
    parameter integer FLIGHT_W     = 3,
    parameter integer COUNT_W      = 5,
    parameter integer WAIT_W       = 24,
    parameter integer READ_STAGE   = 27,
    parameter integer PIPE_LATENCY = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                s_axis_pose_tvalid,
    input wire                s_axis_pose_tready,
    input wire                reg_run,
    input wire                reg_pose_clear,
    input wire [  WAIT_W-1:0] reg_pose_wait,
    input wire                scr_mark_valid,
    input wire                scr_valid,
    input wire                scr_bank,
    input wire                end_bank_release,
    input wire                end_release_bank,
    input wire                pose_write_s7,
    input wire                pose_pop,
    input wire [ LEVEL_W-1:0] pose_queue_level,
    input wire [FLIGHT_W-1:0] pose_in_flight,
    input wire [ COUNT_W-1:0] pose_count_0,
    input wire [ COUNT_W-1:0] pose_count_1,
    input wire                pose_bank_write,
    input wire                pose_bank,
    input wire                pose_selecting,
    input wire                pose_mark_done,
    input wire                pose_idle
);

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  wire take = s_axis_pose_tvalid && s_axis_pose_tready;
  wire [COUNT_W-1:0] other_count = pose_bank ? pose_count_0 : pose_count_1;

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |-> !s_axis_pose_tready);

  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |=> !s_axis_pose_tready ##1 !s_axis_pose_tready ##1 !s_axis_pose_tready);

  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_run && !pose_selecting |-> !s_axis_pose_tready);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pose_queue_level) + int'(pose_in_flight) <= DEPTH);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) pose_write_s7 |-> int'(pose_queue_level) < DEPTH);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pose_pop |-> pose_queue_level != '0);

  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pose_write_s7 |-> $past(
      take, PIPE_LATENCY - 1
  ));

  // ---------------------------------------------------------------------------
  // Bank word counts
  // ---------------------------------------------------------------------------
  // Shadow of the words between stage 0 and the bank read stage
  reg [READ_STAGE:1] shadow_valid;
  reg [READ_STAGE:1] shadow_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_bank  <= '0;
    end else begin
      shadow_valid <= {shadow_valid[READ_STAGE-1:1], scr_valid};
      shadow_bank  <= {shadow_bank[READ_STAGE-1:1], scr_bank};
    end
  end

  function automatic int words_of(input bit [READ_STAGE:1] valid, input bit [READ_STAGE:1] banks,
                                  input bit bank);
    int n;
    n = 0;
    for (int stage = 1; stage <= READ_STAGE; stage++) begin
      n += int'(valid[stage] && (banks[stage] == bank));
    end
    return n;
  endfunction

  a_count_0 :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pose_count_0) == words_of(
      shadow_valid, shadow_bank, 1'b0
  ));

  a_count_1 :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pose_count_1) == words_of(
      shadow_valid, shadow_bank, 1'b1
  ));

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_bank_release == shadow_valid[READ_STAGE] &&
      (!end_bank_release || end_release_bank == shadow_bank[READ_STAGE]));

  // A bank is written only while no word that names it is in flight
  a_bank_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_bank_write |-> other_count == '0 && !(scr_valid && scr_bank != pose_bank));

  a_bank_write_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_bank_write && !reg_pose_clear |=> pose_bank != $past(
      pose_bank
  ));

  a_bank_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pose_bank_write && !reg_pose_clear |=> $stable(
      pose_bank
  ));

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  a_done_with_mark :
  assert property (@(posedge clk) disable iff (!rst_n) pose_mark_done |-> scr_mark_valid);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) pose_mark_done |=> !pose_mark_done);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pose_idle |-> !scr_mark_valid && pose_in_flight == '0);

  // The wait ends within POSE_WAIT cycles with the queue empty, one cycle
  // for each pose popped, and the drain of the other bank.
  localparam integer WAIT_SLACK = READ_STAGE + 1;

  integer waited;
  integer popped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= 0;
      popped <= 0;
    end else if (!scr_mark_valid || pose_mark_done) begin
      waited <= 0;
      popped <= 0;
    end else begin
      waited <= waited + 1;
      popped <= popped + int'(pose_pop);
    end
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_mark_valid |-> waited <= int'(reg_pose_wait) + popped + WAIT_SLACK);

endmodule

bind ao_motion_pose ao_motion_pose_checker #(
    .DEPTH       (DEPTH),
    .LEVEL_W     (LEVEL_W),
    .FLIGHT_W    (FLIGHT_W),
    .COUNT_W     (BANK_COUNT_W),
    .WAIT_W      (WAIT_W),
    .READ_STAGE  (AO_MC_BANK_READ_STAGE),
    .PIPE_LATENCY(AO_MC_POSE_LATENCY)
) u_pose_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_pose_tvalid(s_axis_pose_tvalid),
    .s_axis_pose_tready(s_axis_pose_tready),
    .reg_run           (reg_run),
    .reg_pose_clear    (reg_pose_clear),
    .reg_pose_wait     (reg_pose_wait),
    .scr_mark_valid    (scr_mark_valid),
    .scr_valid         (scr_valid),
    .scr_bank          (scr_bank),
    .end_bank_release  (end_bank_release),
    .end_release_bank  (end_release_bank),
    .pose_write_s7     (pose_write_s7),
    .pose_pop          (pose_pop),
    .pose_queue_level  (pose_queue_level),
    .pose_in_flight    (pose_in_flight),
    .pose_count_0      (pose_bank_count[0]),
    .pose_count_1      (pose_bank_count[1]),
    .pose_bank_write   (pose_bank_write),
    .pose_bank         (pose_bank),
    .pose_selecting    (pose_selecting),
    .pose_mark_done    (pose_mark_done),
    .pose_idle         (pose_idle)
);
