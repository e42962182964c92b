// =============================================================================
// ao_motion_pose.v : pose intake, queue, selection at marks and banks
// =============================================================================

module ao_motion_pose (
    clk,
    rst_n,
    s_axis_pose_tdata,
    s_axis_pose_tvalid,
    s_axis_pose_tready,
    reg_run,
    reg_resync,
    reg_pose_clear,
    reg_pose_wait,
    reg_norm_tol,
    scr_mark_valid,
    scr_mark_time,
    scr_valid,
    scr_bank,
    end_bank_release,
    end_release_bank,
    pose_mark_done,
    pose_bank,
    pose_matrix_0,
    pose_matrix_1,
    pose_trans_0,
    pose_trans_1,
    pose_count,
    pose_seeded,
    pose_idle,
    pose_in_force,
    pose_level
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = AO_MC_POSE_W;
  localparam integer CRC_W = AO_MC_CRC_W;
  localparam integer SEQ_W = AO_MC_SEQ_W;
  localparam integer TIME_W = AO_MC_TIME_W;
  localparam integer QUAT_BUS_W = AO_MC_QUAT_BUS_W;
  localparam integer TRANS_BUS_W = AO_MC_TRANS_BUS_W;
  localparam integer MATRIX_W = AO_MC_MATRIX_W;
  localparam integer NORM_W = AO_MC_NORM_W + 1;
  localparam integer WAIT_W = AO_MC_WAIT_W;
  localparam integer DEPTH = AO_MC_POSE_DEPTH;
  localparam integer LEVEL_W = AO_MC_POSE_LEVEL_W;
  localparam integer PTR_W = LEVEL_W - 1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];

  // Queue entry: {time, quaternion, translation, matrix}
  localparam integer ENTRY_MATRIX_LSB = 0;
  localparam integer ENTRY_TRANS_LSB = ENTRY_MATRIX_LSB + MATRIX_W;
  localparam integer ENTRY_QUAT_LSB = ENTRY_TRANS_LSB + TRANS_BUS_W;
  localparam integer ENTRY_TIME_LSB = ENTRY_QUAT_LSB + QUAT_BUS_W;
  localparam integer ENTRY_W = ENTRY_TIME_LSB + TIME_W;

  // Intake stages from the transfer to the queue write
  localparam integer STAGES = AO_MC_POSE_LATENCY - 1;
  localparam integer DECIDE = 6;
  localparam integer HOLD = AO_MC_POSE_INTERVAL;
  localparam integer FLIGHT_W = 3;
  localparam integer GAP_W = 2;
  localparam [GAP_W-1:0] GAP_CYCLES = AO_MC_POSE_INTERVAL[GAP_W-1:0] - 1'b1;

  // Bank word counts cover the stages up to the bank read
  localparam integer BANK_COUNT_W = 5;

  // Norm limits around one, Q.44
  localparam [NORM_W-1:0] NORM_ONE = {
    {(NORM_W - AO_MC_NORM_FRAC - 1) {1'b0}}, 1'b1, {AO_MC_NORM_FRAC{1'b0}}
  };
  localparam integer TOL_SHIFT = AO_MC_NORM_FRAC - 32;

  // Selection states
  localparam [1:0] SEL_IDLE = 2'd0;
  localparam [1:0] SEL_SCAN = 2'd1;
  localparam [1:0] SEL_BANK = 2'd2;
  localparam [1:0] SEL_DONE = 2'd3;

  // Identity bank and pose
  localparam [MATRIX_W-1:0] MATRIX_ONE = {
    AO_MC_MAT_ONE,
    {(3 * AO_MC_MAT_W) {1'b0}},
    AO_MC_MAT_ONE,
    {(3 * AO_MC_MAT_W) {1'b0}},
    AO_MC_MAT_ONE
  };
  localparam [AO_PF_W-1:0] POSE_ONE = {
    {TIME_W{1'b0}}, AO_MC_QUAT_ONE, {(3 * AO_MC_QUAT_W + TRANS_BUS_W) {1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [WORD_W-1:0] s_axis_pose_tdata;
  input wire s_axis_pose_tvalid;
  output wire s_axis_pose_tready;

  input wire reg_run;
  input wire reg_resync;
  input wire reg_pose_clear;
  input wire [WAIT_W-1:0] reg_pose_wait;
  input wire [AO_MC_NORM_TOL_W-1:0] reg_norm_tol;

  input wire scr_mark_valid;
  input wire [TIME_W-1:0] scr_mark_time;
  input wire scr_valid;
  input wire scr_bank;
  input wire end_bank_release;
  input wire end_release_bank;

  output wire pose_mark_done;
  output reg pose_bank;
  output reg [MATRIX_W-1:0] pose_matrix_0;
  output reg [MATRIX_W-1:0] pose_matrix_1;
  output reg [TRANS_BUS_W-1:0] pose_trans_0;
  output reg [TRANS_BUS_W-1:0] pose_trans_1;
  output reg [AO_PC_W-1:0] pose_count;
  output wire pose_seeded;
  output wire pose_idle;
  output reg [AO_PF_W-1:0] pose_in_force;
  output wire [LEVEL_W-1:0] pose_level;

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  reg pose_ready_en;
  reg [GAP_W-1:0] pose_gap;
  reg [FLIGHT_W-1:0] pose_in_flight;
  reg [LEVEL_W-1:0] pose_queue_level;
  reg [1:0] pose_state;

  wire pose_selecting;
  wire pose_room;
  wire pose_take;
  wire pose_write_s7;

  // RUN = 0 leaves the input open while a mark still selects
  assign pose_selecting = (pose_state == SEL_SCAN) | ((pose_state == SEL_IDLE) & scr_mark_valid);
  assign pose_room = ({1'b0, pose_queue_level} + {{(LEVEL_W + 1 - FLIGHT_W) {1'b0}}, pose_in_flight})
      < {1'b0, LEVEL_FULL};
  assign s_axis_pose_tready = pose_ready_en & (reg_run | pose_selecting) & pose_room &
      (pose_gap == {GAP_W{1'b0}});
  assign pose_take = s_axis_pose_tvalid & s_axis_pose_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_ready_en <= 1'b0;
      pose_gap <= {GAP_W{1'b0}};
    end else begin
      pose_ready_en <= 1'b1;
      if (pose_take) begin
        pose_gap <= GAP_CYCLES;
      end else if (pose_gap != {GAP_W{1'b0}}) begin
        pose_gap <= pose_gap - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Intake stages
  // ---------------------------------------------------------------------------
  // Stage k of the valid chain holds the pose k cycles after its transfer.
  // Poses are at least four cycles apart, so the word register of stage 1
  // and the entry held from stage 5 each hold one pose at a time.
  reg [  STAGES:1] pose_valid_s;
  reg [WORD_W-1:0] pose_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_valid_s <= {STAGES{1'b0}};
    end else begin
      pose_valid_s <= {pose_valid_s[STAGES-1:1], pose_take};
    end
  end

  always @(posedge clk) begin
    if (pose_take) begin
      pose_word_s1 <= s_axis_pose_tdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_in_flight <= {FLIGHT_W{1'b0}};
    end else begin
      pose_in_flight <= pose_in_flight + {{(FLIGHT_W - 1) {1'b0}}, pose_take} -
          {{(FLIGHT_W - 1) {1'b0}}, pose_valid_s[STAGES]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: CRC and kind
  // ---------------------------------------------------------------------------
  wire [CRC_W-1:0] pose_crc_calc_s1;
  wire [QUAT_BUS_W-1:0] pose_quat_s1;

  ao_crc8 #(
      .DATA_W(WORD_W - CRC_W),
      .POLY  (AO_MC_CRC_POLY),
      .INIT  (AO_MC_CRC_INIT)
  ) u_crc (
      .crc_data (pose_word_s1[WORD_W-1:CRC_W]),
      .crc_value(pose_crc_calc_s1)
  );

  assign pose_quat_s1 = pose_word_s1[AO_PW_QW_MSB:AO_PW_QZ_LSB];

  // Check results ride to the decision stage
  reg [DECIDE:2] pose_crc_ok_s;
  reg [DECIDE:2] pose_kind_ok_s;

  always @(posedge clk) begin
    pose_crc_ok_s <= {
      pose_crc_ok_s[DECIDE-1:2], pose_crc_calc_s1 == pose_word_s1[AO_PW_CRC_MSB:AO_PW_CRC_LSB]
    };
    pose_kind_ok_s <= {
      pose_kind_ok_s[DECIDE-1:2], pose_word_s1[AO_PW_KIND_MSB:AO_PW_KIND_LSB] == AO_PW_KIND_POSE
    };
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 6: norm and matrix
  // ---------------------------------------------------------------------------
  wire [  NORM_W-1:0] pose_norm_s6;
  wire [MATRIX_W-1:0] pose_matrix_s6;

  ao_motion_pose_matrix u_matrix (
      .clk         (clk),
      .pm_quat_s1  (pose_quat_s1),
      .pm_load_s5  (pose_valid_s[DECIDE-1]),
      .pm_norm_s6  (pose_norm_s6),
      .pm_matrix_s6(pose_matrix_s6)
  );

  // The rest of the entry is taken from the word register before the next
  // pose can overwrite it.
  reg [TIME_W-1:0] pose_time_s5;
  reg [QUAT_BUS_W-1:0] pose_quat_s5;
  reg [TRANS_BUS_W-1:0] pose_trans_s5;
  reg [SEQ_W-1:0] pose_seq_s5;

  always @(posedge clk) begin
    if (pose_valid_s[HOLD]) begin
      pose_time_s5  <= pose_word_s1[AO_PW_TIME_MSB:AO_PW_TIME_LSB];
      pose_quat_s5  <= pose_quat_s1;
      pose_trans_s5 <= pose_word_s1[AO_PW_TX_MSB:AO_PW_TZ_LSB];
      pose_seq_s5   <= pose_word_s1[AO_PW_SEQ_MSB:AO_PW_SEQ_LSB];
    end
  end

  // Norm bounds follow NORM_TOL, which changes only while the block is idle
  reg  [NORM_W-1:0] pose_norm_high;
  reg  [NORM_W-1:0] pose_norm_low;

  wire [NORM_W-1:0] pose_tolerance;

  assign pose_tolerance = {
    {(NORM_W - AO_MC_NORM_TOL_W - TOL_SHIFT) {1'b0}}, reg_norm_tol, {TOL_SHIFT{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_norm_high <= NORM_ONE;
      pose_norm_low  <= NORM_ONE;
    end else begin
      pose_norm_high <= NORM_ONE + pose_tolerance;
      pose_norm_low  <= NORM_ONE - pose_tolerance;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sequence, order and norm decision
  // ---------------------------------------------------------------------------
  reg pose_seeded_q;
  reg [SEQ_W-1:0] pose_expected;
  reg pose_last_valid;
  reg [TIME_W-1:0] pose_last_time;

  wire pose_valid_s6;
  wire pose_crc_ok_s6;
  wire [SEQ_W-1:0] pose_gap_s6;
  wire [TIME_W-1:0] pose_ahead_s6;
  wire pose_later_s6;
  wire pose_norm_bad_s6;
  wire pose_reject_crc_s6;
  wire pose_reject_format_s6;
  wire pose_reject_order_s6;
  wire pose_reject_norm_s6;
  wire pose_accept_s6;
  wire [SEQ_W-1:0] pose_lost_s6;

  assign pose_valid_s6 = pose_valid_s[DECIDE];
  assign pose_crc_ok_s6 = pose_crc_ok_s[DECIDE];
  assign pose_gap_s6 = pose_seq_s5 - pose_expected;
  assign pose_ahead_s6 = pose_time_s5 - pose_last_time;
  assign pose_later_s6 = ~pose_ahead_s6[TIME_W-1] & (pose_ahead_s6 != {TIME_W{1'b0}});
  assign pose_norm_bad_s6 = (pose_norm_s6 > pose_norm_high) | (pose_norm_s6 < pose_norm_low);

  assign pose_reject_crc_s6 = pose_valid_s6 & ~pose_crc_ok_s6;
  assign pose_reject_format_s6 = pose_valid_s6 & pose_crc_ok_s6 & ~pose_kind_ok_s[DECIDE];
  assign pose_reject_order_s6 = pose_valid_s6 & pose_crc_ok_s6 & pose_kind_ok_s[DECIDE] &
      pose_last_valid & ~pose_later_s6;
  assign pose_reject_norm_s6 = pose_valid_s6 & pose_crc_ok_s6 & pose_kind_ok_s[DECIDE] &
      ~pose_reject_order_s6 & pose_norm_bad_s6;
  assign pose_accept_s6 = pose_valid_s6 & pose_crc_ok_s6 & pose_kind_ok_s[DECIDE] &
      ~pose_reject_order_s6 & ~pose_norm_bad_s6;
  assign pose_lost_s6 = (pose_valid_s6 & pose_crc_ok_s6 & pose_seeded_q) ?
      pose_gap_s6 : {SEQ_W{1'b0}};

  // Sequence rules without stale runs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_seeded_q <= 1'b0;
      pose_expected <= {SEQ_W{1'b0}};
    end else if (reg_resync || reg_pose_clear) begin
      pose_seeded_q <= 1'b0;
      pose_expected <= {SEQ_W{1'b0}};
    end else if (pose_valid_s6) begin
      if (!pose_crc_ok_s6) begin
        if (pose_seeded_q) begin
          pose_expected <= pose_expected + 1'b1;
        end
      end else begin
        pose_seeded_q <= 1'b1;
        pose_expected <= pose_seq_s5 + 1'b1;
      end
    end
  end

  assign pose_seeded = pose_seeded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_last_valid <= 1'b0;
      pose_last_time  <= {TIME_W{1'b0}};
    end else if (reg_pose_clear) begin
      pose_last_valid <= 1'b0;
      pose_last_time  <= {TIME_W{1'b0}};
    end else if (pose_accept_s6) begin
      pose_last_valid <= 1'b1;
      pose_last_time  <= pose_time_s5;
    end
  end

  // Accepted poses wait one stage so that the queue sees them at the stated
  // intake latency.
  reg pose_accept_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_accept_s7 <= 1'b0;
    end else begin
      pose_accept_s7 <= pose_accept_s6;
    end
  end

  assign pose_write_s7 = pose_accept_s7;

  // ---------------------------------------------------------------------------
  // Pose queue
  // ---------------------------------------------------------------------------
  reg [ENTRY_W-1:0] pose_queue[0:DEPTH-1];
  reg [PTR_W-1:0] pose_wr_ptr;
  reg [PTR_W-1:0] pose_rd_ptr;

  wire pose_pop;
  wire [ENTRY_W-1:0] pose_entry_s7;
  wire [ENTRY_W-1:0] pose_head;
  wire pose_head_valid;

  assign pose_entry_s7 = {pose_time_s5, pose_quat_s5, pose_trans_s5, pose_matrix_s6};
  assign pose_head = pose_queue[pose_rd_ptr];
  assign pose_head_valid = pose_queue_level != {LEVEL_W{1'b0}};

  always @(posedge clk) begin
    if (pose_write_s7) begin
      pose_queue[pose_wr_ptr] <= pose_entry_s7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_wr_ptr <= {PTR_W{1'b0}};
      pose_rd_ptr <= {PTR_W{1'b0}};
      pose_queue_level <= {LEVEL_W{1'b0}};
    end else if (reg_pose_clear) begin
      pose_wr_ptr <= {PTR_W{1'b0}};
      pose_rd_ptr <= {PTR_W{1'b0}};
      pose_queue_level <= {LEVEL_W{1'b0}};
    end else begin
      if (pose_write_s7) begin
        pose_wr_ptr <= pose_wr_ptr + 1'b1;
      end
      if (pose_pop) begin
        pose_rd_ptr <= pose_rd_ptr + 1'b1;
      end
      pose_queue_level <= pose_queue_level + {{(LEVEL_W - 1) {1'b0}}, pose_write_s7} -
          {{(LEVEL_W - 1) {1'b0}}, pose_pop};
    end
  end

  assign pose_level = pose_queue_level;

  // ---------------------------------------------------------------------------
  // Bank word counts
  // ---------------------------------------------------------------------------
  reg [BANK_COUNT_W-1:0] pose_bank_count[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank_count
      wire raise = scr_valid & (scr_bank == bank[0]);
      wire lower = end_bank_release & (end_release_bank == bank[0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pose_bank_count[bank] <= {BANK_COUNT_W{1'b0}};
        end else begin
          pose_bank_count[bank] <= pose_bank_count[bank] + {{(BANK_COUNT_W - 1) {1'b0}}, raise} -
              {{(BANK_COUNT_W - 1) {1'b0}}, lower};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Selection at a time mark
  // ---------------------------------------------------------------------------
  reg [WAIT_W-1:0] pose_waited;
  reg pose_cand_valid;
  reg [ENTRY_W-1:0] pose_cand;

  wire [TIME_W-1:0] pose_head_ahead;
  wire pose_head_later;
  wire pose_end_later;
  wire pose_end_wait;
  wire pose_select_end;
  wire pose_other_free;
  wire pose_bank_write;

  assign pose_head_ahead = pose_head[ENTRY_TIME_LSB+:TIME_W] - scr_mark_time;
  assign pose_head_later = ~pose_head_ahead[TIME_W-1] & (pose_head_ahead != {TIME_W{1'b0}});

  assign pose_pop = pose_selecting & pose_head_valid & ~pose_head_later;
  assign pose_end_later = pose_selecting & pose_head_valid & pose_head_later;
  assign pose_end_wait = pose_selecting & ~pose_head_valid & (pose_waited >= reg_pose_wait);
  assign pose_select_end = pose_end_later | pose_end_wait;

  // The mark holds the screen, so no word is issued while the count is read
  assign pose_other_free = pose_bank_count[~pose_bank] == {BANK_COUNT_W{1'b0}};
  assign pose_bank_write = pose_cand_valid & pose_other_free &
      (pose_select_end | (pose_state == SEL_BANK));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_state <= SEL_IDLE;
    end else begin
      case (pose_state)
        SEL_IDLE, SEL_SCAN: begin
          if (pose_select_end) begin
            pose_state <= (pose_cand_valid && !pose_bank_write) ? SEL_BANK : SEL_DONE;
          end else if (pose_selecting) begin
            pose_state <= SEL_SCAN;
          end
        end
        SEL_BANK: begin
          if (pose_bank_write) begin
            pose_state <= SEL_DONE;
          end
        end
        default: pose_state <= SEL_IDLE;
      endcase
    end
  end

  assign pose_mark_done = pose_state == SEL_DONE;

  // Cycles waited with the queue empty, over the whole selection
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_waited <= {WAIT_W{1'b0}};
    end else if (!pose_selecting || pose_select_end) begin
      pose_waited <= {WAIT_W{1'b0}};
    end else if (!pose_head_valid) begin
      pose_waited <= pose_waited + 1'b1;
    end
  end

  // Newest pose popped so far
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_cand_valid <= 1'b0;
    end else if (pose_pop) begin
      pose_cand_valid <= 1'b1;
    end else if (pose_mark_done) begin
      pose_cand_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pose_pop) begin
      pose_cand <= pose_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Pose banks and pose in force
  // ---------------------------------------------------------------------------
  // The word holds x, y, z from the top and the bank from the bottom
  wire [TRANS_BUS_W-1:0] pose_cand_trans;

  genvar axis;
  generate
    for (axis = 0; axis < 3; axis = axis + 1) begin : g_axis
      assign pose_cand_trans[axis*AO_MC_TRANS_W+:AO_MC_TRANS_W] =
          pose_cand[ENTRY_TRANS_LSB+(2-axis)*AO_MC_TRANS_W+:AO_MC_TRANS_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_bank <= 1'b0;
      pose_matrix_0 <= MATRIX_ONE;
      pose_matrix_1 <= MATRIX_ONE;
      pose_trans_0 <= {TRANS_BUS_W{1'b0}};
      pose_trans_1 <= {TRANS_BUS_W{1'b0}};
    end else if (reg_pose_clear) begin
      pose_bank <= 1'b0;
      pose_matrix_0 <= MATRIX_ONE;
      pose_matrix_1 <= MATRIX_ONE;
      pose_trans_0 <= {TRANS_BUS_W{1'b0}};
      pose_trans_1 <= {TRANS_BUS_W{1'b0}};
    end else if (pose_bank_write) begin
      pose_bank <= ~pose_bank;
      if (pose_bank) begin
        pose_matrix_0 <= pose_cand[ENTRY_MATRIX_LSB+:MATRIX_W];
        pose_trans_0  <= pose_cand_trans;
      end else begin
        pose_matrix_1 <= pose_cand[ENTRY_MATRIX_LSB+:MATRIX_W];
        pose_trans_1  <= pose_cand_trans;
      end
    end
  end

  // The registers show the new pose once the mark has left
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_in_force <= POSE_ONE;
    end else if (reg_pose_clear) begin
      pose_in_force <= POSE_ONE;
    end else if (pose_mark_done && pose_cand_valid) begin
      pose_in_force <= pose_cand[ENTRY_TRANS_LSB+:AO_PF_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Counter pulses and idle
  // ---------------------------------------------------------------------------
  reg [AO_PC_W-1:0] pose_count_next;

  always @(*) begin
    pose_count_next                        = {AO_PC_W{1'b0}};
    pose_count_next[AO_PC_RECEIVED]        = pose_take;
    pose_count_next[AO_PC_ACCEPTED]        = pose_accept_s6;
    pose_count_next[AO_PC_CRC]             = pose_reject_crc_s6;
    pose_count_next[AO_PC_FORMAT]          = pose_reject_format_s6;
    pose_count_next[AO_PC_ORDER]           = pose_reject_order_s6;
    pose_count_next[AO_PC_NORM]            = pose_reject_norm_s6;
    pose_count_next[AO_PC_APPLIED]         = pose_mark_done & pose_cand_valid;
    pose_count_next[AO_PC_LATE]            = pose_end_wait & (reg_pose_wait != {WAIT_W{1'b0}});
    pose_count_next[AO_PC_LOST_LSB+:SEQ_W] = pose_lost_s6;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pose_count <= {AO_PC_W{1'b0}};
    end else begin
      pose_count <= pose_count_next;
    end
  end

  assign pose_idle = (pose_state == SEL_IDLE) & ~scr_mark_valid &
      (pose_in_flight == {FLIGHT_W{1'b0}}) & (pose_count == {AO_PC_W{1'b0}});

  // Reserved bits of the pose word
  wire unused_word_s1;
  assign unused_word_s1 = ^pose_word_s1[AO_PW_KIND_LSB-1:AO_PW_QW_MSB+1];

endmodule
