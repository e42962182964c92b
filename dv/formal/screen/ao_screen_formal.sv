// =============================================================================
// ao_screen_formal.sv : screen outcome and forwarding order proof
// =============================================================================
module ao_screen_formal #(
    parameter int SENS = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] s_axis_event_tdata,
    input logic         s_axis_event_tvalid,
    input logic         ctl_take,
    input logic         ctl_barrier_open,
    input logic [  7:0] reg_ring_count,
    input logic [ 10:0] reg_crystals,
    input logic [  9:0] reg_near_min,
    input logic [  8:0] reg_tof_limit,
    input logic [ 15:0] reg_gate_mask,
    input logic [  7:0] reg_resync_len,
    input logic [ 15:0] reg_subset_next,
    input logic         reg_resync,
    input logic         set_ready,
    input logic         track_pick
);

  `include "ao_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int TOF_W = AO_EV_TOF_MSB - AO_EV_TOF_LSB + 1;
  localparam int TIME_W = AO_MK_TIME_MSB - AO_MK_TIME_LSB + 1;
  localparam int CNT_BUS_W = AO_CNT_COUNT * AO_CNT_ADD_W;
  localparam int PAYLOAD_W = 2 * AO_RING_W + 2 * AO_INDEX_W + TOF_W + AO_MULT_W + AO_ADD_W;
  localparam int OUT_DEPTH = 4;
  localparam int COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                  s_axis_event_tready;
  logic                  scr_valid;
  logic                  scr_marker;
  logic                  scr_marker_bad;
  logic [ AO_RING_W-1:0] scr_ring_a;
  logic [AO_INDEX_W-1:0] scr_index_a;
  logic [ AO_RING_W-1:0] scr_ring_b;
  logic [AO_INDEX_W-1:0] scr_index_b;
  logic [     TOF_W-1:0] scr_tof;
  logic [ AO_MULT_W-1:0] scr_mult;
  logic [  AO_ADD_W-1:0] scr_add;
  logic                  scr_time_valid;
  logic [    TIME_W-1:0] scr_time;
  logic [ CNT_BUS_W-1:0] scr_cnt_add;
  logic                  scr_seeded;
  logic                  scr_busy;

  ao_screen #(
      .SENS(SENS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_event_tdata (s_axis_event_tdata),
      .s_axis_event_tvalid(s_axis_event_tvalid),
      .s_axis_event_tready(s_axis_event_tready),
      .ctl_take           (ctl_take),
      .ctl_barrier_open   (ctl_barrier_open),
      .reg_ring_count     (reg_ring_count),
      .reg_crystals       (reg_crystals),
      .reg_near_min       (reg_near_min),
      .reg_tof_limit      (reg_tof_limit),
      .reg_gate_mask      (reg_gate_mask),
      .reg_resync_len     (reg_resync_len),
      .reg_subset_next    (reg_subset_next),
      .reg_resync         (reg_resync),
      .scr_valid          (scr_valid),
      .set_ready          (set_ready),
      .scr_marker         (scr_marker),
      .scr_marker_bad     (scr_marker_bad),
      .scr_ring_a         (scr_ring_a),
      .scr_index_a        (scr_index_a),
      .scr_ring_b         (scr_ring_b),
      .scr_index_b        (scr_index_b),
      .scr_tof            (scr_tof),
      .scr_mult           (scr_mult),
      .scr_add            (scr_add),
      .scr_time_valid     (scr_time_valid),
      .scr_time           (scr_time),
      .scr_cnt_add        (scr_cnt_add),
      .scr_seeded         (scr_seeded),
      .scr_busy           (scr_busy)
  );

  wire               take = s_axis_event_tvalid && s_axis_event_tready;
  wire               pop = scr_valid && set_ready;
  wire [COUNT_W-1:0] out_count = u_dut.scr_out_count;
  wire [        1:0] out_rd_ptr = u_dut.scr_out_rd_ptr;
  wire               push_s2 = u_dut.scr_push_s2;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  // ---------------------------------------------------------------------------
  // Outcome of the word counted this cycle
  // ---------------------------------------------------------------------------
  logic [9:0] outcome;
  logic       words_add;
  logic       forward_add;

  always_comb begin
    words_add   = scr_cnt_add[AO_CNT_WORDS*AO_CNT_ADD_W];
    outcome[0]  = scr_cnt_add[AO_CNT_ACCEPTED*AO_CNT_ADD_W];
    outcome[1]  = scr_cnt_add[AO_CNT_SUBSET_MARK*AO_CNT_ADD_W];
    outcome[2]  = scr_cnt_add[AO_CNT_TIME_MARK*AO_CNT_ADD_W];
    outcome[3]  = scr_cnt_add[AO_CNT_REJ_CRC*AO_CNT_ADD_W];
    outcome[4]  = scr_cnt_add[AO_CNT_REJ_STALE*AO_CNT_ADD_W];
    outcome[5]  = scr_cnt_add[AO_CNT_REJ_FORMAT*AO_CNT_ADD_W];
    outcome[6]  = scr_cnt_add[AO_CNT_REJ_CRYSTAL*AO_CNT_ADD_W];
    outcome[7]  = scr_cnt_add[AO_CNT_REJ_TOF*AO_CNT_ADD_W];
    outcome[8]  = scr_cnt_add[AO_CNT_REJ_NEAR*AO_CNT_ADD_W];
    outcome[9]  = scr_cnt_add[AO_CNT_REJ_GATE*AO_CNT_ADD_W];
    forward_add = outcome[0] || outcome[1];
  end

  // ---------------------------------------------------------------------------
  // Every word taken is counted once
  // ---------------------------------------------------------------------------
  logic [2:0] take_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_line <= '0;
    else take_line <= {take_line[1:0], take};
  end

  always_comb begin
    if (checking) begin
      assert (words_add == take_line[2]);
      if (words_add)
        assert ($countones(outcome) == 1);
        else assert (outcome == '0);
      if (SENS != 0) assert (!outcome[7]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer holds exactly the words counted as forwarded
  // ---------------------------------------------------------------------------
  // A word is pushed one cycle before its count shows, so the buffer holds the
  // model occupancy plus the count of this cycle.
  logic [COUNT_W-1:0] forward_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) forward_held <= '0;
    else forward_held <= forward_held + COUNT_W'(forward_add) - COUNT_W'(pop);
  end

  always_comb begin
    if (checking) begin
      assert (out_count == forward_held + COUNT_W'(forward_add));
      assert (out_count <= COUNT_W'(OUT_DEPTH));
    end
  end

  // Pointer and stage invariants, which let induction close
  always_comb begin
    if (checking) begin
      assert (2'(u_dut.scr_out_wr_ptr - out_rd_ptr) == 2'(out_count));
      assert (u_dut.scr_valid_s1 == take_line[0]);
      assert (u_dut.scr_valid_s2 == take_line[1]);
      assert (u_dut.scr_in_flight <= COUNT_W'(OUT_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // One tracked word
  // ---------------------------------------------------------------------------
  // The solver picks the word by its take cycle. It is followed through both
  // stages to its count, and through the output buffer if it was pushed.
  logic [AO_EVENT_W-1:0] track_word;
  logic                  track_s1;
  logic                  track_s2;
  logic                  track_count;
  logic                  track_pushed;
  logic                  track_held;
  logic [   COUNT_W-1:0] track_ahead;

  wire                   track_busy = track_s1 || track_s2 || track_count || track_held;
  wire                   track_leaves = track_held && pop && track_ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_s1     <= 1'b0;
      track_s2     <= 1'b0;
      track_count  <= 1'b0;
      track_pushed <= 1'b0;
      track_held   <= 1'b0;
      track_ahead  <= '0;
    end else begin
      track_s1    <= take && track_pick && !track_busy;
      track_s2    <= track_s1;
      track_count <= track_s2;
      if (track_s2) begin
        track_pushed <= push_s2;
        track_held   <= push_s2;
        track_ahead  <= out_count - COUNT_W'(pop);
      end else if (track_leaves) begin
        track_held <= 1'b0;
      end else if (track_held && pop) begin
        track_ahead <= track_ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && !track_busy) track_word <= s_axis_event_tdata;
  end

  // Decode of the tracked word
  wire [1:0] track_kind = track_word[AO_EV_KIND_MSB:AO_EV_KIND_LSB];
  wire [3:0] track_code = track_word[AO_MK_CODE_MSB:AO_MK_CODE_LSB];
  wire track_is_event = track_kind == AO_KIND_EVENT;
  wire track_is_subset = track_kind == AO_KIND_MARKER && track_code == AO_MARK_SUBSET_END;
  wire track_is_time = track_kind == AO_KIND_MARKER && track_code == AO_MARK_TIME;
  wire [PAYLOAD_W-1:0] track_payload = {
    track_word[AO_EV_RING_A_MSB:AO_EV_RING_A_LSB],
    track_word[AO_EV_INDEX_A_MSB:AO_EV_INDEX_A_LSB],
    track_word[AO_EV_RING_B_MSB:AO_EV_RING_B_LSB],
    track_word[AO_EV_INDEX_B_MSB:AO_EV_INDEX_B_LSB],
    track_word[AO_EV_TOF_MSB:AO_EV_TOF_LSB],
    track_word[AO_EV_MULT_MSB:AO_EV_MULT_LSB],
    track_word[AO_EV_ADD_MSB:AO_EV_ADD_LSB]
  };
  wire [PAYLOAD_W-1:0] out_payload = {
    scr_ring_a, scr_index_a, scr_ring_b, scr_index_b, scr_tof, scr_mult, scr_add
  };

  // Held entry, selected by compare to keep undefined bits out of the model
  logic [PAYLOAD_W+1:0] track_entry;

  always_comb begin
    track_entry = '0;
    for (int e = 0; e < OUT_DEPTH; e++) begin
      if (2'(out_rd_ptr + 2'(track_ahead)) == 2'(e)) track_entry = u_dut.scr_out_mem[e];
    end
  end

  always_comb begin
    if (checking) begin
      if (track_s1) assert (u_dut.scr_valid_s1 && u_dut.scr_word_s1 == track_word);
      if (track_s2) assert (u_dut.scr_valid_s2 && u_dut.scr_word_s2 == track_word);
      if (track_count) begin
        assert (words_add);
        assert (forward_add == track_pushed);
        if (outcome[0]) assert (track_is_event);
        if (outcome[1]) assert (track_is_subset);
        if (outcome[2]) assert (track_is_time);
      end
      if (track_held) begin
        assert (track_ahead < out_count);
        assert (track_entry[PAYLOAD_W+1] == track_is_subset);
        assert (track_entry[PAYLOAD_W-1:0] == track_payload);
      end
      if (track_leaves) begin
        assert (scr_marker == track_is_subset);
        assert (out_payload == track_payload);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic track_left;
  logic track_rejected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_left     <= 1'b0;
      track_rejected <= 1'b0;
    end else begin
      if (track_leaves && !scr_marker && track_ahead == '0) track_left <= 1'b1;
      if (track_count && outcome[9]) track_rejected <= 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      cover (track_leaves && scr_marker);
      cover (track_left && track_rejected);
      cover (track_held && track_ahead == COUNT_W'(2) && out_count == COUNT_W'(OUT_DEPTH));
    end
  end

endmodule
