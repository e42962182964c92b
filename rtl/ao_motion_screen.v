// =============================================================================
// ao_motion_screen.v : motion corrector event screen and issue credit
// =============================================================================

module ao_motion_screen (
    clk,
    rst_n,
    s_axis_event_tdata,
    s_axis_event_tvalid,
    s_axis_event_tready,
    reg_run,
    reg_resync,
    reg_ring_count,
    reg_crystals,
    reg_resync_length,
    fmt_credit,
    pose_mark_done,
    pose_bank,
    scr_valid,
    scr_marker,
    scr_bank,
    scr_word,
    scr_mark_valid,
    scr_mark_time,
    scr_count,
    scr_seeded,
    scr_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = AO_MC_EVENT_W;
  localparam integer CRC_W = AO_MC_CRC_W;
  localparam integer CRC_DATA_W = WORD_W - CRC_W;
  localparam integer SEQ_W = AO_MC_SEQ_W;
  localparam integer PASS_W = AO_MC_PASS_W;
  localparam integer PASS_LSB = WORD_W - PASS_W;
  localparam integer TIME_W = AO_MC_TIME_W;
  localparam integer KIND_W = AO_MW_KIND_MSB - AO_MW_KIND_LSB + 1;
  localparam integer CODE_W = AO_MW_CODE_MSB - AO_MW_CODE_LSB + 1;

  // Credit counts the free output FIFO entries not yet claimed by a word
  localparam integer CREDIT_W = AO_MC_FIFO_ADDR_W + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = AO_MC_FIFO_DEPTH[CREDIT_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [WORD_W-1:0] s_axis_event_tdata;
  input wire s_axis_event_tvalid;
  output wire s_axis_event_tready;

  input wire reg_run;
  input wire reg_resync;
  input wire [AO_MC_RCOUNT_W-1:0] reg_ring_count;
  input wire [AO_MC_CCOUNT_W-1:0] reg_crystals;
  input wire [AO_MC_RESYNC_W-1:0] reg_resync_length;

  input wire [1:0] fmt_credit;
  input wire pose_mark_done;
  input wire pose_bank;

  output wire scr_valid;
  output wire scr_marker;
  output wire scr_bank;
  output wire [PASS_W-1:0] scr_word;
  output wire scr_mark_valid;
  output reg [TIME_W-1:0] scr_mark_time;
  output reg [AO_SC_W-1:0] scr_count;
  output wire scr_seeded;
  output wire scr_idle;

  // ---------------------------------------------------------------------------
  // Input handshake and credit
  // ---------------------------------------------------------------------------
  reg scr_ready_en;
  reg [CREDIT_W-1:0] scr_credit;
  reg scr_valid_s1;
  reg [WORD_W-1:0] scr_word_s1;
  reg scr_valid_s2;
  reg scr_marker_s2;
  reg scr_time_s2;
  reg [PASS_W-1:0] scr_word_s2;

  wire scr_mark_wait;
  wire scr_take;
  wire scr_commit_s1;
  wire scr_accept_s1;
  wire scr_return_s1;

  // A time mark in stage 0 holds the screen until the pose unit releases it
  assign scr_mark_wait = scr_valid_s2 & scr_time_s2 & ~pose_mark_done;

  assign s_axis_event_tready = scr_ready_en & reg_run & (scr_credit != {CREDIT_W{1'b0}}) &
      ~scr_mark_wait;
  assign scr_take = s_axis_event_tvalid & s_axis_event_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_ready_en <= 1'b0;
    end else begin
      scr_ready_en <= 1'b1;
    end
  end

  // A word claims its entry when taken, and a rejected word gives it back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_credit <= CREDIT_FULL;
    end else begin
      scr_credit <= scr_credit - {{(CREDIT_W - 1) {1'b0}}, scr_take} +
          {{(CREDIT_W - 2) {1'b0}}, fmt_credit} + {{(CREDIT_W - 1) {1'b0}}, scr_return_s1};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: CRC, decode and range checks
  // ---------------------------------------------------------------------------
  assign scr_commit_s1 = scr_valid_s1 & ~scr_mark_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_valid_s1 <= 1'b0;
    end else if (!scr_mark_wait) begin
      scr_valid_s1 <= scr_take;
    end
  end

  always @(posedge clk) begin
    if (scr_take) begin
      scr_word_s1 <= s_axis_event_tdata;
    end
  end

  wire [CRC_W-1:0] scr_crc_calc_s1;
  wire scr_crc_ok_s1;

  ao_crc8 #(
      .DATA_W(CRC_DATA_W),
      .POLY  (AO_MC_CRC_POLY),
      .INIT  (AO_MC_CRC_INIT)
  ) u_crc (
      .crc_data (scr_word_s1[WORD_W-1:CRC_W]),
      .crc_value(scr_crc_calc_s1)
  );

  assign scr_crc_ok_s1 = scr_crc_calc_s1 == scr_word_s1[AO_MW_CRC_MSB:AO_MW_CRC_LSB];

  // Word decode
  wire [KIND_W-1:0] scr_kind_s1;
  wire [CODE_W-1:0] scr_code_s1;
  wire scr_is_event_s1;
  wire scr_is_marker_s1;
  wire scr_is_time_s1;
  wire scr_format_bad_s1;

  assign scr_kind_s1 = scr_word_s1[AO_MW_KIND_MSB:AO_MW_KIND_LSB];
  assign scr_code_s1 = scr_word_s1[AO_MW_CODE_MSB:AO_MW_CODE_LSB];
  assign scr_is_event_s1 = scr_kind_s1 == AO_MW_KIND_EVENT;
  assign scr_is_marker_s1 = (scr_kind_s1 == AO_MW_KIND_MARKER) &
      ((scr_code_s1 == AO_MW_CODE_SUBSET) | (scr_code_s1 == AO_MW_CODE_TIME));
  assign scr_is_time_s1 = (scr_kind_s1 == AO_MW_KIND_MARKER) & (scr_code_s1 == AO_MW_CODE_TIME);
  assign scr_format_bad_s1 = ~scr_is_event_s1 & ~scr_is_marker_s1;

  // Crystal range
  wire [AO_MC_RING_W-1:0] scr_ring_a_s1;
  wire [AO_MC_RING_W-1:0] scr_ring_b_s1;
  wire [AO_MC_INDEX_W-1:0] scr_index_a_s1;
  wire [AO_MC_INDEX_W-1:0] scr_index_b_s1;
  wire scr_crystal_bad_s1;

  assign scr_ring_a_s1 = scr_word_s1[AO_MW_RING_A_MSB:AO_MW_RING_A_LSB];
  assign scr_ring_b_s1 = scr_word_s1[AO_MW_RING_B_MSB:AO_MW_RING_B_LSB];
  assign scr_index_a_s1 = scr_word_s1[AO_MW_INDEX_A_MSB:AO_MW_INDEX_A_LSB];
  assign scr_index_b_s1 = scr_word_s1[AO_MW_INDEX_B_MSB:AO_MW_INDEX_B_LSB];
  assign scr_crystal_bad_s1 = ({1'b0, scr_ring_a_s1} >= reg_ring_count) |
      ({1'b0, scr_ring_b_s1} >= reg_ring_count) |
      ({1'b0, scr_index_a_s1} >= reg_crystals) |
      ({1'b0, scr_index_b_s1} >= reg_crystals);

  // ---------------------------------------------------------------------------
  // Stage 1: sequence rules
  // ---------------------------------------------------------------------------
  reg scr_seeded_q;
  reg [SEQ_W-1:0] scr_expected;
  reg [SEQ_W-1:0] scr_run_len;
  reg [SEQ_W-1:0] scr_run_follow;

  wire [SEQ_W-1:0] scr_seq_s1;
  wire [SEQ_W-1:0] scr_seq_next_s1;
  wire [SEQ_W-1:0] scr_gap_s1;
  wire scr_behind_s1;
  wire scr_run_continues_s1;
  wire scr_resync_s1;
  wire scr_stale_s1;
  wire scr_in_order_s1;

  assign scr_seq_s1 = scr_word_s1[AO_MW_SEQ_MSB:AO_MW_SEQ_LSB];
  assign scr_seq_next_s1 = scr_seq_s1 + 1'b1;
  assign scr_gap_s1 = scr_seq_s1 - scr_expected;
  assign scr_behind_s1 = scr_gap_s1[SEQ_W-1];
  assign scr_run_continues_s1 = (scr_run_len != {SEQ_W{1'b0}}) & (scr_seq_s1 == scr_run_follow);

  // A stale word resynchronizes when it would grow its run past RESYNC_LENGTH
  assign scr_resync_s1 = scr_commit_s1 & scr_crc_ok_s1 & scr_seeded_q & scr_behind_s1 &
      scr_run_continues_s1 & (scr_run_len >= reg_resync_length);
  assign scr_stale_s1 = scr_commit_s1 & scr_crc_ok_s1 & scr_seeded_q & scr_behind_s1 &
      ~scr_resync_s1;
  assign scr_in_order_s1 = scr_commit_s1 & scr_crc_ok_s1 & ~scr_stale_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_seeded_q <= 1'b0;
      scr_expected <= {SEQ_W{1'b0}};
      scr_run_len <= {SEQ_W{1'b0}};
      scr_run_follow <= {SEQ_W{1'b0}};
    end else if (reg_resync) begin
      scr_seeded_q <= 1'b0;
      scr_expected <= {SEQ_W{1'b0}};
      scr_run_len  <= {SEQ_W{1'b0}};
    end else if (scr_commit_s1) begin
      if (!scr_crc_ok_s1) begin
        if (scr_seeded_q) begin
          scr_expected <= scr_expected + 1'b1;
        end
      end else if (scr_stale_s1) begin
        scr_run_len <= scr_run_continues_s1 ? (scr_run_len + 1'b1) : {{(SEQ_W - 1) {1'b0}}, 1'b1};
        scr_run_follow <= scr_seq_next_s1;
      end else begin
        scr_seeded_q <= 1'b1;
        scr_expected <= scr_seq_next_s1;
        scr_run_len  <= {SEQ_W{1'b0}};
      end
    end
  end

  assign scr_seeded = scr_seeded_q;

  // ---------------------------------------------------------------------------
  // Stage 1: reject priority
  // ---------------------------------------------------------------------------
  wire scr_reject_crc_s1;
  wire scr_reject_format_s1;
  wire scr_reject_crystal_s1;
  wire scr_time_mark_s1;
  wire [SEQ_W-1:0] scr_lost_s1;

  assign scr_reject_crc_s1 = scr_commit_s1 & ~scr_crc_ok_s1;
  assign scr_reject_format_s1 = scr_in_order_s1 & scr_format_bad_s1;
  assign scr_reject_crystal_s1 = scr_in_order_s1 & scr_is_event_s1 & scr_crystal_bad_s1;
  assign scr_accept_s1 = scr_in_order_s1 &
      ((scr_is_event_s1 & ~scr_crystal_bad_s1) | scr_is_marker_s1);
  assign scr_time_mark_s1 = scr_in_order_s1 & scr_is_time_s1;
  assign scr_return_s1 = scr_commit_s1 & ~scr_accept_s1;
  assign scr_lost_s1 = (scr_in_order_s1 & scr_seeded_q & ~scr_behind_s1) ?
      scr_gap_s1 : {SEQ_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Stage 0: issue to the pipeline
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_valid_s2  <= 1'b0;
      scr_marker_s2 <= 1'b0;
      scr_time_s2   <= 1'b0;
    end else if (!scr_mark_wait) begin
      scr_valid_s2  <= scr_accept_s1;
      scr_marker_s2 <= scr_accept_s1 & scr_is_marker_s1;
      scr_time_s2   <= scr_time_mark_s1;
    end
  end

  always @(posedge clk) begin
    if (scr_accept_s1) begin
      scr_word_s2 <= scr_word_s1[WORD_W-1:PASS_LSB];
    end
  end

  // Time of the last accepted mark, also MARK_TIME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_mark_time <= {TIME_W{1'b0}};
    end else if (scr_time_mark_s1) begin
      scr_mark_time <= scr_word_s1[AO_MW_TIME_MSB:AO_MW_TIME_LSB];
    end
  end

  assign scr_valid = scr_valid_s2 & ~scr_mark_wait;
  assign scr_marker = scr_marker_s2;
  assign scr_bank = pose_bank;
  assign scr_word = scr_word_s2;
  assign scr_mark_valid = scr_valid_s2 & scr_time_s2;

  // ---------------------------------------------------------------------------
  // Counter pulses and idle
  // ---------------------------------------------------------------------------
  reg [AO_SC_W-1:0] scr_count_next;

  always @(*) begin
    scr_count_next                        = {AO_SC_W{1'b0}};
    scr_count_next[AO_SC_WORDS]           = scr_take;
    scr_count_next[AO_SC_CRC]             = scr_reject_crc_s1;
    scr_count_next[AO_SC_STALE]           = scr_stale_s1;
    scr_count_next[AO_SC_FORMAT]          = scr_reject_format_s1;
    scr_count_next[AO_SC_CRYSTAL]         = scr_reject_crystal_s1;
    scr_count_next[AO_SC_RESYNCS]         = scr_resync_s1;
    scr_count_next[AO_SC_TIME_MARKS]      = scr_time_mark_s1;
    scr_count_next[AO_SC_LOST_LSB+:SEQ_W] = scr_lost_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_count <= {AO_SC_W{1'b0}};
    end else begin
      scr_count <= scr_count_next;
    end
  end

  assign scr_idle = ~scr_valid_s1 & ~scr_valid_s2 & (scr_count == {AO_SC_W{1'b0}});

endmodule
