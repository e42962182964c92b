// =============================================================================
// ao_screen.v : event word screen and sequence check
// =============================================================================

module ao_screen #(
    parameter integer SENS = 0
) (
    clk,
    rst_n,
    s_axis_event_tdata,
    s_axis_event_tvalid,
    s_axis_event_tready,
    ctl_take,
    ctl_barrier_open,
    reg_ring_count,
    reg_crystals,
    reg_near_min,
    reg_tof_limit,
    reg_gate_mask,
    reg_resync_len,
    reg_subset_next,
    reg_resync,
    scr_valid,
    set_ready,
    scr_marker,
    scr_marker_bad,
    scr_ring_a,
    scr_index_a,
    scr_ring_b,
    scr_index_b,
    scr_tof,
    scr_mult,
    scr_add,
    scr_time_valid,
    scr_time,
    scr_cnt_add,
    scr_seeded,
    scr_busy
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer SEQ_W = AO_EV_SEQ_MSB - AO_EV_SEQ_LSB + 1;
  localparam integer CRC_W = AO_EV_CRC_MSB - AO_EV_CRC_LSB + 1;
  localparam integer CRC_DATA_W = AO_EVENT_W - CRC_W;
  localparam integer KIND_W = AO_EV_KIND_MSB - AO_EV_KIND_LSB + 1;
  localparam integer CODE_W = AO_MK_CODE_MSB - AO_MK_CODE_LSB + 1;
  localparam integer TOF_W = AO_EV_TOF_MSB - AO_EV_TOF_LSB + 1;
  localparam integer TOF_LIMIT_W = TOF_W - 1;
  localparam integer GATE_W = AO_EV_GATE_MSB - AO_EV_GATE_LSB + 1;
  localparam integer GATES = 1 << GATE_W;
  localparam integer SUBSET_W = AO_MK_SUBSET_MSB - AO_MK_SUBSET_LSB + 1;
  localparam integer TIME_W = AO_MK_TIME_MSB - AO_MK_TIME_LSB + 1;
  localparam integer RING_COUNT_W = AO_RING_W + 1;
  localparam integer CRYSTALS_W = AO_INDEX_W + 1;
  localparam integer CNT_BUS_W = AO_CNT_COUNT * AO_CNT_ADD_W;

  // Output buffer holds every word in flight, so the pipeline never stalls
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_PTR_W = 2;
  localparam integer OUT_COUNT_W = 3;
  localparam integer OUT_W = 2 + 2 * AO_RING_W + 2 * AO_INDEX_W + TOF_W + AO_MULT_W + AO_ADD_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_EVENT_W-1:0] s_axis_event_tdata;
  input wire s_axis_event_tvalid;
  output wire s_axis_event_tready;

  input wire ctl_take;
  input wire ctl_barrier_open;

  input wire [RING_COUNT_W-1:0] reg_ring_count;
  input wire [CRYSTALS_W-1:0] reg_crystals;
  input wire [AO_INDEX_W-1:0] reg_near_min;
  input wire [TOF_LIMIT_W-1:0] reg_tof_limit;
  input wire [GATES-1:0] reg_gate_mask;
  input wire [SEQ_W-1:0] reg_resync_len;
  input wire [SUBSET_W-1:0] reg_subset_next;
  input wire reg_resync;

  output wire scr_valid;
  input wire set_ready;
  output wire scr_marker;
  output wire scr_marker_bad;
  output wire [AO_RING_W-1:0] scr_ring_a;
  output wire [AO_INDEX_W-1:0] scr_index_a;
  output wire [AO_RING_W-1:0] scr_ring_b;
  output wire [AO_INDEX_W-1:0] scr_index_b;
  output wire [TOF_W-1:0] scr_tof;
  output wire [AO_MULT_W-1:0] scr_mult;
  output wire [AO_ADD_W-1:0] scr_add;

  output reg scr_time_valid;
  output reg [TIME_W-1:0] scr_time;
  output reg [CNT_BUS_W-1:0] scr_cnt_add;
  output wire scr_seeded;
  output wire scr_busy;

  // ---------------------------------------------------------------------------
  // Stream handshake and barrier
  // ---------------------------------------------------------------------------
  reg scr_ready_en;
  reg scr_barrier;
  reg scr_valid_s1;
  reg scr_valid_s2;
  reg [OUT_COUNT_W-1:0] scr_out_count;

  wire [OUT_COUNT_W-1:0] scr_in_flight;
  wire scr_room;
  wire scr_take;
  wire scr_take_marker;
  wire scr_reopen_s2;

  assign scr_in_flight = scr_out_count + {{(OUT_COUNT_W - 1) {1'b0}}, scr_valid_s1} +
      {{(OUT_COUNT_W - 1) {1'b0}}, scr_valid_s2};
  assign scr_room = scr_in_flight < OUT_DEPTH[OUT_COUNT_W-1:0];
  assign s_axis_event_tready = scr_ready_en & ctl_take & ~scr_barrier & scr_room;
  assign scr_take = s_axis_event_tvalid & s_axis_event_tready;

  // Close the barrier on anything that looks like a subset end, before the
  // word is checked. A word that then fails reopens it.
  assign scr_take_marker = scr_take &
      (s_axis_event_tdata[AO_EV_KIND_MSB:AO_EV_KIND_LSB] == AO_KIND_MARKER) &
      (s_axis_event_tdata[AO_MK_CODE_MSB:AO_MK_CODE_LSB] == AO_MARK_SUBSET_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_ready_en <= 1'b0;
    end else begin
      scr_ready_en <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_barrier <= 1'b0;
    end else if (scr_take_marker) begin
      scr_barrier <= 1'b1;
    end else if (ctl_barrier_open || scr_reopen_s2) begin
      scr_barrier <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: CRC tree and field checks
  // ---------------------------------------------------------------------------
  reg [AO_EVENT_W-1:0] scr_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_valid_s1 <= 1'b0;
    end else begin
      scr_valid_s1 <= scr_take;
    end
  end

  always @(posedge clk) begin
    if (scr_take) begin
      scr_word_s1 <= s_axis_event_tdata;
    end
  end

  wire [CRC_DATA_W-1:0] scr_crc_data_s1;
  wire [CRC_W-1:0] scr_crc_calc_s1;
  wire scr_crc_ok_s1;

  assign scr_crc_data_s1 = scr_word_s1[AO_EVENT_W-1:CRC_W];

  ao_crc8 #(
      .DATA_W(CRC_DATA_W),
      .POLY  (AO_CRC_POLY),
      .INIT  (AO_CRC_INIT)
  ) u_crc (
      .crc_data (scr_crc_data_s1),
      .crc_value(scr_crc_calc_s1)
  );

  assign scr_crc_ok_s1 = scr_crc_calc_s1 == scr_word_s1[AO_EV_CRC_MSB:AO_EV_CRC_LSB];

  // Word decode
  wire [KIND_W-1:0] scr_kind_s1;
  wire [CODE_W-1:0] scr_code_s1;
  wire scr_is_event_s1;
  wire scr_is_subset_s1;
  wire scr_is_time_s1;
  wire scr_format_bad_s1;

  assign scr_kind_s1 = scr_word_s1[AO_EV_KIND_MSB:AO_EV_KIND_LSB];
  assign scr_code_s1 = scr_word_s1[AO_MK_CODE_MSB:AO_MK_CODE_LSB];
  assign scr_is_event_s1 = scr_kind_s1 == AO_KIND_EVENT;
  assign scr_is_subset_s1 = (scr_kind_s1 == AO_KIND_MARKER) & (scr_code_s1 == AO_MARK_SUBSET_END);
  assign scr_is_time_s1 = (scr_kind_s1 == AO_KIND_MARKER) & (scr_code_s1 == AO_MARK_TIME);
  assign scr_format_bad_s1 = ~scr_is_event_s1 & ~scr_is_subset_s1 & ~scr_is_time_s1;

  // Crystal range
  wire [AO_RING_W-1:0] scr_ring_a_s1;
  wire [AO_RING_W-1:0] scr_ring_b_s1;
  wire [AO_INDEX_W-1:0] scr_index_a_s1;
  wire [AO_INDEX_W-1:0] scr_index_b_s1;
  wire scr_crystal_bad_s1;

  assign scr_ring_a_s1 = scr_word_s1[AO_EV_RING_A_MSB:AO_EV_RING_A_LSB];
  assign scr_ring_b_s1 = scr_word_s1[AO_EV_RING_B_MSB:AO_EV_RING_B_LSB];
  assign scr_index_a_s1 = scr_word_s1[AO_EV_INDEX_A_MSB:AO_EV_INDEX_A_LSB];
  assign scr_index_b_s1 = scr_word_s1[AO_EV_INDEX_B_MSB:AO_EV_INDEX_B_LSB];
  assign scr_crystal_bad_s1 = ({1'b0, scr_ring_a_s1} >= reg_ring_count) |
      ({1'b0, scr_ring_b_s1} >= reg_ring_count) |
      ({1'b0, scr_index_a_s1} >= reg_crystals) |
      ({1'b0, scr_index_b_s1} >= reg_crystals);

  // TOF range, absent in the sens build
  wire [TOF_W-1:0] scr_tof_s1;
  wire [TOF_W-1:0] scr_tof_mag_s1;
  wire scr_tof_bad_s1;

  assign scr_tof_s1 = scr_word_s1[AO_EV_TOF_MSB:AO_EV_TOF_LSB];
  assign scr_tof_mag_s1 = scr_tof_s1[TOF_W-1] ? (~scr_tof_s1 + 1'b1) : scr_tof_s1;
  assign scr_tof_bad_s1 = (SENS == 0) && (scr_tof_mag_s1 > {1'b0, reg_tof_limit});

  // In-ring distance, finished in stage 2
  wire [AO_INDEX_W-1:0] scr_distance_s1;

  assign scr_distance_s1 = (scr_index_a_s1 >= scr_index_b_s1) ?
      (scr_index_a_s1 - scr_index_b_s1) : (scr_index_b_s1 - scr_index_a_s1);

  // Gate and subset index
  wire scr_gate_bad_s1;
  wire scr_subset_bad_s1;

  assign scr_gate_bad_s1   = ~reg_gate_mask[scr_word_s1[AO_EV_GATE_MSB:AO_EV_GATE_LSB]];
  assign scr_subset_bad_s1 = scr_word_s1[AO_MK_SUBSET_MSB:AO_MK_SUBSET_LSB] != reg_subset_next;

  // ---------------------------------------------------------------------------
  // Stage 2: sequence rules and reject priority
  // ---------------------------------------------------------------------------
  reg [AO_EVENT_W-1:0] scr_word_s2;
  reg scr_crc_ok_s2;
  reg scr_is_event_s2;
  reg scr_is_subset_s2;
  reg scr_is_time_s2;
  reg scr_format_bad_s2;
  reg scr_crystal_bad_s2;
  reg scr_tof_bad_s2;
  reg scr_gate_bad_s2;
  reg scr_subset_bad_s2;
  reg [AO_INDEX_W-1:0] scr_distance_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_valid_s2 <= 1'b0;
    end else begin
      scr_valid_s2 <= scr_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (scr_valid_s1) begin
      scr_word_s2 <= scr_word_s1;
      scr_crc_ok_s2 <= scr_crc_ok_s1;
      scr_is_event_s2 <= scr_is_event_s1;
      scr_is_subset_s2 <= scr_is_subset_s1;
      scr_is_time_s2 <= scr_is_time_s1;
      scr_format_bad_s2 <= scr_format_bad_s1;
      scr_crystal_bad_s2 <= scr_crystal_bad_s1;
      scr_tof_bad_s2 <= scr_tof_bad_s1;
      scr_gate_bad_s2 <= scr_gate_bad_s1;
      scr_subset_bad_s2 <= scr_subset_bad_s1;
      scr_distance_s2 <= scr_distance_s1;
    end
  end

  // Sequence state
  reg scr_seeded_q;
  reg [SEQ_W-1:0] scr_expected;
  reg [SEQ_W-1:0] scr_run_len;
  reg [SEQ_W-1:0] scr_run_follow;

  wire [SEQ_W-1:0] scr_seq_s2;
  wire [SEQ_W-1:0] scr_seq_next_s2;
  wire [SEQ_W-1:0] scr_gap_s2;
  wire scr_behind_s2;
  wire scr_run_continues_s2;
  wire scr_resync_s2;
  wire scr_stale_s2;
  wire scr_in_order_s2;

  assign scr_seq_s2 = scr_word_s2[AO_EV_SEQ_MSB:AO_EV_SEQ_LSB];
  assign scr_seq_next_s2 = scr_seq_s2 + 1'b1;
  assign scr_gap_s2 = scr_seq_s2 - scr_expected;
  assign scr_behind_s2 = scr_gap_s2[SEQ_W-1];
  assign scr_run_continues_s2 = (scr_run_len != {SEQ_W{1'b0}}) & (scr_seq_s2 == scr_run_follow);

  // A stale word resynchronizes when it would grow its run past RESYNC_LENGTH
  assign scr_resync_s2 = scr_valid_s2 & scr_crc_ok_s2 & scr_seeded_q & scr_behind_s2 &
      scr_run_continues_s2 & (scr_run_len >= reg_resync_len);
  assign scr_stale_s2 = scr_valid_s2 & scr_crc_ok_s2 & scr_seeded_q & scr_behind_s2 &
      ~scr_resync_s2;
  assign scr_in_order_s2 = scr_valid_s2 & scr_crc_ok_s2 & ~scr_stale_s2;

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
    end else if (scr_valid_s2) begin
      if (!scr_crc_ok_s2) begin
        if (scr_seeded_q) begin
          scr_expected <= scr_expected + 1'b1;
        end
      end else if (scr_stale_s2) begin
        scr_run_len <= scr_run_continues_s2 ? (scr_run_len + 1'b1) : {{(SEQ_W - 1) {1'b0}}, 1'b1};
        scr_run_follow <= scr_seq_next_s2;
      end else begin
        scr_seeded_q <= 1'b1;
        scr_expected <= scr_seq_next_s2;
        scr_run_len  <= {SEQ_W{1'b0}};
      end
    end
  end

  assign scr_seeded = scr_seeded_q;

  // Near pair, from the registered distance
  wire [CRYSTALS_W-1:0] scr_wrap_distance_s2;
  wire scr_near_s2;

  assign scr_wrap_distance_s2 = reg_crystals - {1'b0, scr_distance_s2};
  assign scr_near_s2 = (scr_distance_s2 < reg_near_min) |
      (scr_wrap_distance_s2 < {1'b0, reg_near_min});

  // Reject priority
  wire scr_checked_s2;
  wire scr_event_s2;
  wire scr_reject_crc_s2;
  wire scr_reject_format_s2;
  wire scr_reject_crystal_s2;
  wire scr_reject_tof_s2;
  wire scr_reject_near_s2;
  wire scr_reject_gate_s2;
  wire scr_accept_s2;
  wire scr_subset_s2;
  wire scr_time_s2;
  wire scr_push_s2;
  wire [SEQ_W-1:0] scr_lost_s2;

  assign scr_checked_s2 = scr_in_order_s2 & ~scr_format_bad_s2;
  assign scr_event_s2 = scr_checked_s2 & scr_is_event_s2;
  assign scr_reject_crc_s2 = scr_valid_s2 & ~scr_crc_ok_s2;
  assign scr_reject_format_s2 = scr_in_order_s2 & scr_format_bad_s2;
  assign scr_reject_crystal_s2 = scr_event_s2 & scr_crystal_bad_s2;
  assign scr_reject_tof_s2 = scr_event_s2 & ~scr_crystal_bad_s2 & scr_tof_bad_s2;
  assign scr_reject_near_s2 = scr_event_s2 & ~scr_crystal_bad_s2 & ~scr_tof_bad_s2 & scr_near_s2;
  assign scr_reject_gate_s2 = scr_event_s2 & ~scr_crystal_bad_s2 & ~scr_tof_bad_s2 &
      ~scr_near_s2 & scr_gate_bad_s2;
  assign scr_accept_s2 = scr_event_s2 & ~scr_crystal_bad_s2 & ~scr_tof_bad_s2 & ~scr_near_s2 &
      ~scr_gate_bad_s2;
  assign scr_subset_s2 = scr_checked_s2 & scr_is_subset_s2;
  assign scr_time_s2 = scr_checked_s2 & scr_is_time_s2;
  assign scr_push_s2 = scr_accept_s2 | scr_subset_s2;
  assign scr_lost_s2 = (scr_in_order_s2 & scr_seeded_q & ~scr_behind_s2) ?
      scr_gap_s2 : {SEQ_W{1'b0}};

  assign scr_reopen_s2 = scr_valid_s2 & scr_is_subset_s2 & ~scr_subset_s2;

  // ---------------------------------------------------------------------------
  // Stage 3: counter increments and time mark
  // ---------------------------------------------------------------------------
  reg [CNT_BUS_W-1:0] scr_cnt_next_s2;

  always @(*) begin
    scr_cnt_next_s2                                  = {CNT_BUS_W{1'b0}};
    scr_cnt_next_s2[AO_CNT_WORDS*AO_CNT_ADD_W]       = scr_valid_s2;
    scr_cnt_next_s2[AO_CNT_ACCEPTED*AO_CNT_ADD_W]    = scr_accept_s2;
    scr_cnt_next_s2[AO_CNT_REJ_CRC*AO_CNT_ADD_W]     = scr_reject_crc_s2;
    scr_cnt_next_s2[AO_CNT_REJ_STALE*AO_CNT_ADD_W]   = scr_stale_s2;
    scr_cnt_next_s2[AO_CNT_REJ_FORMAT*AO_CNT_ADD_W]  = scr_reject_format_s2;
    scr_cnt_next_s2[AO_CNT_REJ_CRYSTAL*AO_CNT_ADD_W] = scr_reject_crystal_s2;
    scr_cnt_next_s2[AO_CNT_REJ_TOF*AO_CNT_ADD_W]     = scr_reject_tof_s2;
    scr_cnt_next_s2[AO_CNT_REJ_NEAR*AO_CNT_ADD_W]    = scr_reject_near_s2;
    scr_cnt_next_s2[AO_CNT_REJ_GATE*AO_CNT_ADD_W]    = scr_reject_gate_s2;
    scr_cnt_next_s2[AO_CNT_LOST*AO_CNT_ADD_W+:SEQ_W] = scr_lost_s2;
    scr_cnt_next_s2[AO_CNT_SUBSET_MARK*AO_CNT_ADD_W] = scr_subset_s2;
    scr_cnt_next_s2[AO_CNT_TIME_MARK*AO_CNT_ADD_W]   = scr_time_s2;
    scr_cnt_next_s2[AO_CNT_RESYNC*AO_CNT_ADD_W]      = scr_resync_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_cnt_add <= {CNT_BUS_W{1'b0}};
      scr_time_valid <= 1'b0;
    end else begin
      scr_cnt_add <= scr_cnt_next_s2;
      scr_time_valid <= scr_time_s2;
    end
  end

  always @(posedge clk) begin
    if (scr_time_s2) begin
      scr_time <= scr_word_s2[AO_MK_TIME_MSB:AO_MK_TIME_LSB];
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer to setup
  // ---------------------------------------------------------------------------
  reg [OUT_W-1:0] scr_out_mem[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] scr_out_wr_ptr;
  reg [OUT_PTR_W-1:0] scr_out_rd_ptr;

  wire [OUT_W-1:0] scr_entry_s2;
  wire [OUT_W-1:0] scr_out_head;
  wire scr_pop;

  assign scr_entry_s2 = {
    scr_subset_s2,
    scr_subset_s2 & scr_subset_bad_s2,
    scr_word_s2[AO_EV_RING_A_MSB:AO_EV_RING_A_LSB],
    scr_word_s2[AO_EV_INDEX_A_MSB:AO_EV_INDEX_A_LSB],
    scr_word_s2[AO_EV_RING_B_MSB:AO_EV_RING_B_LSB],
    scr_word_s2[AO_EV_INDEX_B_MSB:AO_EV_INDEX_B_LSB],
    scr_word_s2[AO_EV_TOF_MSB:AO_EV_TOF_LSB],
    scr_word_s2[AO_EV_MULT_MSB:AO_EV_MULT_LSB],
    scr_word_s2[AO_EV_ADD_MSB:AO_EV_ADD_LSB]
  };

  assign scr_valid = scr_out_count != {OUT_COUNT_W{1'b0}};
  assign scr_pop = scr_valid & set_ready;

  always @(posedge clk) begin
    if (scr_push_s2) begin
      scr_out_mem[scr_out_wr_ptr] <= scr_entry_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_out_wr_ptr <= {OUT_PTR_W{1'b0}};
      scr_out_rd_ptr <= {OUT_PTR_W{1'b0}};
      scr_out_count  <= {OUT_COUNT_W{1'b0}};
    end else begin
      if (scr_push_s2) begin
        scr_out_wr_ptr <= scr_out_wr_ptr + 1'b1;
      end
      if (scr_pop) begin
        scr_out_rd_ptr <= scr_out_rd_ptr + 1'b1;
      end
      if (scr_push_s2 && !scr_pop) begin
        scr_out_count <= scr_out_count + 1'b1;
      end else if (!scr_push_s2 && scr_pop) begin
        scr_out_count <= scr_out_count - 1'b1;
      end
    end
  end

  assign scr_out_head = scr_out_mem[scr_out_rd_ptr];
  assign {scr_marker, scr_marker_bad, scr_ring_a, scr_index_a, scr_ring_b, scr_index_b, scr_tof,
          scr_mult, scr_add} = scr_out_head;

  assign scr_busy = scr_valid_s1 | scr_valid_s2 | scr_valid;

  // Kind and CRC are spent in stage 1
  wire unused_fields;
  assign unused_fields = ^{scr_word_s2[AO_EV_KIND_MSB:AO_EV_KIND_LSB],
                           scr_word_s2[AO_EV_CRC_MSB:AO_EV_CRC_LSB]};

endmodule
