// =============================================================================
// ao_motion_flow_formal.sv : word balance, order and credit proof
// =============================================================================
module ao_motion_flow_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] s_axis_event_tdata,
    input logic         s_axis_event_tvalid,
    input logic         m_axis_event_tready,
    input logic         reg_run,
    input logic         reg_resync,
    input logic [  7:0] reg_ring_count,
    input logic [ 10:0] reg_crystals,
    input logic [  7:0] reg_resync_length,
    input logic         pose_mark_done,
    input logic         pose_bank,
    input logic         pipe_pop,
    input logic         pipe_marker,
    input logic [  1:0] pipe_drop,
    input logic [111:0] pipe_word,
    input logic         track_pick
);

  `include "ao_motion_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int N_W = 10;
  localparam int DEPTH = AO_MC_FIFO_DEPTH;
  localparam int ADDR_W = AO_MC_FIFO_ADDR_W;
  localparam int PIPE_STAGES = AO_MC_PIPE_LATENCY - AO_MC_FORMAT_LATENCY;

  // Tracked word phases
  localparam logic [2:0] T_NONE = 3'd0;
  localparam logic [2:0] T_CHECK = 3'd1;
  localparam logic [2:0] T_ISSUE = 3'd2;
  localparam logic [2:0] T_PIPE = 3'd3;
  localparam logic [2:0] T_FORMAT = 3'd4;
  localparam logic [2:0] T_FIFO = 3'd5;
  localparam logic [2:0] T_COUNT = 3'd6;

  // ---------------------------------------------------------------------------
  // Screen, abstract pipeline and output
  // ---------------------------------------------------------------------------
  logic                    s_axis_event_tready;
  logic                    scr_valid;
  logic                    scr_marker;
  logic                    scr_bank;
  logic [AO_MC_PASS_W-1:0] scr_word;
  logic                    scr_mark_valid;
  logic [            47:0] scr_mark_time;
  logic [     AO_SC_W-1:0] scr_count;
  logic                    scr_seeded;
  logic                    scr_idle;
  logic [             1:0] fmt_credit;
  logic [     AO_FC_W-1:0] fmt_count;
  logic                    fmt_idle;
  logic [           127:0] m_axis_event_tdata;
  logic                    m_axis_event_tvalid;
  logic                    reb_valid;
  logic                    reb_marker;
  logic [AO_MC_PASS_W-1:0] reb_word;

  ao_motion_screen u_screen (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_event_tdata (s_axis_event_tdata),
      .s_axis_event_tvalid(s_axis_event_tvalid),
      .s_axis_event_tready(s_axis_event_tready),
      .reg_run            (reg_run),
      .reg_resync         (reg_resync),
      .reg_ring_count     (reg_ring_count),
      .reg_crystals       (reg_crystals),
      .reg_resync_length  (reg_resync_length),
      .fmt_credit         (fmt_credit),
      .pose_mark_done     (pose_mark_done),
      .pose_bank          (pose_bank),
      .scr_valid          (scr_valid),
      .scr_marker         (scr_marker),
      .scr_bank           (scr_bank),
      .scr_word           (scr_word),
      .scr_mark_valid     (scr_mark_valid),
      .scr_mark_time      (scr_mark_time),
      .scr_count          (scr_count),
      .scr_seeded         (scr_seeded),
      .scr_idle           (scr_idle)
  );

  ao_motion_format u_format (
      .clk                (clk),
      .rst_n              (rst_n),
      .scr_valid          (scr_valid),
      .reb_valid          (reb_valid),
      .reb_marker         (reb_marker),
      .reb_drop           (pipe_drop),
      .reb_word           (reb_word),
      .m_axis_event_tdata (m_axis_event_tdata),
      .m_axis_event_tvalid(m_axis_event_tvalid),
      .m_axis_event_tready(m_axis_event_tready),
      .fmt_credit         (fmt_credit),
      .fmt_count          (fmt_count),
      .fmt_idle           (fmt_idle)
  );

  wire valid_s1 = u_screen.scr_valid_s1;
  wire valid_s2 = u_screen.scr_valid_s2;
  wire commit_s1 = u_screen.scr_commit_s1;
  wire accept_s1 = u_screen.scr_accept_s1;
  wire [7:0] credit = u_screen.scr_credit;
  wire write_s91 = u_format.fmt_write_s91;
  wire drop_s91 = u_format.fmt_drop_s91;
  wire write_s92 = u_format.fmt_write_s92;
  wire drop_s92 = u_format.fmt_drop_s92;
  wire [ADDR_W:0] level = u_format.fmt_level;
  wire out_valid = u_format.fmt_out_valid;
  wire fifo_read = u_format.fmt_read;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire checking = started && rst_n;
  wire take = s_axis_event_tvalid && s_axis_event_tready;
  wire send = m_axis_event_tvalid && m_axis_event_tready;

  // The pose unit releases only a waiting mark
  always_comb begin
    if (pose_mark_done) assume (scr_mark_valid);
  end

  // The FIFO cover task follows no word, so that it reaches the full FIFO
  // within the time limit.
`ifdef AO_FLOW_NO_TRACK
  always_comb assume (!track_pick);
`endif

  // ---------------------------------------------------------------------------
  // Counts of the path
  // ---------------------------------------------------------------------------
  logic [N_W-1:0] issued;
  logic [N_W-1:0] popped;
  logic [N_W-1:0] written;
  logic [N_W-1:0] stored;
  logic [N_W-1:0] read;
  logic [N_W-1:0] sent;
  logic [N_W-1:0] received;
  logic [N_W-1:0] finished;

  wire [N_W-1:0] pipe_count = issued - popped;
  wire [3:0] rejects = scr_count[AO_SC_CRYSTAL:AO_SC_CRC];
  wire [2:0] drops = fmt_count[AO_FC_TOF:AO_FC_MISS];
  wire [1:0] outputs = fmt_count[AO_FC_MARKERS:AO_FC_EVENTS];
  wire [N_W-1:0] finished_now = N_W'($countones(rejects)) + N_W'($countones(fmt_count));

  assign reb_valid = pipe_pop && (pipe_count != '0);

  // The pipeline holds a word in each of its stages up to the rebin output,
  // so with all of them full the oldest must leave.
  always_comb begin
    if (pipe_count >= N_W'(PIPE_STAGES)) assume (pipe_pop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued   <= '0;
      popped   <= '0;
      written  <= '0;
      stored   <= '0;
      read     <= '0;
      sent     <= '0;
      received <= '0;
      finished <= '0;
    end else begin
      issued   <= issued + N_W'(scr_valid);
      popped   <= popped + N_W'(reb_valid);
      written  <= written + N_W'(reb_valid && (reb_marker || pipe_drop == AO_MC_DROP_NONE));
      stored   <= stored + N_W'(write_s92);
      read     <= read + N_W'(fifo_read);
      sent     <= sent + N_W'(send);
      received <= received + N_W'(scr_count[AO_SC_WORDS]);
      finished <= finished + finished_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // The solver picks one word at its take and follows it to its count.
  logic [2:0] phase;
  logic [127:0] tracked;
  logic [N_W-1:0] place;
  logic [1:0] stage;
  logic dropped;
  logic [1:0] drop_class;
  logic [127:0] stored_word;
  logic from_screen;

  wire tracked_marker = tracked[AO_MW_KIND_MSB:AO_MW_KIND_LSB] == AO_MW_KIND_MARKER;
  wire tracked_time = tracked_marker &&
      (tracked[AO_MW_CODE_MSB:AO_MW_CODE_LSB] == AO_MW_CODE_TIME);
  wire tracked_at_pop = (phase == T_PIPE) && (popped == place);

  assign reb_word = tracked_at_pop ? tracked[127:16] : pipe_word;
  assign reb_marker = tracked_at_pop ? tracked_marker : pipe_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= T_NONE;
      tracked     <= '0;
      place       <= '0;
      stage       <= '0;
      dropped     <= 1'b0;
      drop_class  <= '0;
      stored_word <= '0;
      from_screen <= 1'b0;
    end else begin
      case (phase)
        T_NONE: begin
          if (track_pick && take) begin
            phase   <= T_CHECK;
            tracked <= s_axis_event_tdata;
          end
        end
        T_CHECK: begin
          if (commit_s1) begin
            phase       <= accept_s1 ? T_ISSUE : T_COUNT;
            from_screen <= 1'b1;
          end
        end
        T_ISSUE: begin
          if (scr_valid) begin
            phase <= T_PIPE;
            place <= issued;
          end
        end
        T_PIPE: begin
          if (reb_valid && tracked_at_pop) begin
            phase       <= T_FORMAT;
            stage       <= 2'd1;
            dropped     <= !tracked_marker && (pipe_drop != AO_MC_DROP_NONE);
            drop_class  <= pipe_drop;
            place       <= written;
            from_screen <= 1'b0;
          end
        end
        T_FORMAT: begin
          stage <= stage + 1'b1;
          if (stage == 2'd2) begin
            phase       <= dropped ? T_COUNT : T_FIFO;
            stored_word <= u_format.fmt_word_s92;
          end
        end
        T_FIFO: begin
          if (send && (sent == place)) phase <= T_COUNT;
        end
        default: phase <= T_NONE;
      endcase
    end
  end

  wire [119:0] expected_body = {tracked[127:16], place[7:0]};

  always_comb begin
    if (checking) begin
      // Every word taken is counted once when it is received
      if (phase == T_CHECK) assert (valid_s1 && (u_screen.scr_word_s1 == tracked));
      if (phase == T_ISSUE) begin
        assert (valid_s2 && (u_screen.scr_word_s2 == tracked[127:16]));
        assert (u_screen.scr_marker_s2 == tracked_marker);
        assert (u_screen.scr_time_s2 == tracked_time);
      end
      if (phase == T_PIPE) assert (10'(place - popped) < pipe_count);
      if (phase == T_FORMAT && stage == 2'd1) begin
        assert (dropped ? (drop_s91 && !write_s91) : (write_s91 && !drop_s91));
        if (!dropped) assert (u_format.fmt_body_s91 == expected_body);
        if (dropped) assert (u_format.fmt_drop_class_s91 == drop_class);
      end
      if (phase == T_FORMAT && stage == 2'd2) begin
        assert (dropped ? (drop_s92 && !write_s92) : (write_s92 && !drop_s92));
        if (!dropped) assert (u_format.fmt_word_s92[127:8] == expected_body);
        if (!dropped) assert (stored == place);
        if (dropped) assert (u_format.fmt_drop_class_s92 == drop_class);
      end
      if (phase == T_FORMAT) assert (stage != 2'd0 && stage != 2'd3);
      if (phase == T_FORMAT || phase == T_FIFO) assert (!from_screen);
      if (phase == T_ISSUE || phase == T_PIPE) assert (from_screen);
      if (phase == T_FIFO) assert (!dropped);
      // A stored word leaves once, in its place, with its own fields
      if (phase == T_FIFO) begin
        assert (10'(place - read) < 10'(level) || (place == read - 1'b1 && out_valid));
        assert (10'(place - sent) < 10'(stored - sent));
`ifndef AO_FLOW_NO_TRACK
        if (10'(place - read) < 10'(level))
          assert (u_format.u_fifo.g_array.array_q[place[ADDR_W-1:0]] == stored_word);
`endif
        if (place == read - 1'b1) assert (m_axis_event_tdata == stored_word);
        if (sent == place && m_axis_event_tvalid) assert (m_axis_event_tdata == stored_word);
        assert (stored_word[127:8] == expected_body);
      end
      // Its count comes once, in exactly one class
      if (phase == T_COUNT && from_screen)
        assert ((rejects != '0) && ((rejects & (rejects - 1'b1)) == '0));
      if (phase == T_COUNT && !from_screen && dropped)
        assert (drops == (3'b001 << (drop_class - 1'b1)));
      if (phase == T_COUNT && !from_screen && !dropped)
        assert (outputs[tracked_marker]);
    end
  end

  // ---------------------------------------------------------------------------
  // Balance, credit and FIFO
  // ---------------------------------------------------------------------------
  wire [N_W-1:0] held = N_W'(valid_s1) + N_W'(valid_s2) + pipe_count +
      N_W'(write_s91 || drop_s91) + N_W'(write_s92 || drop_s92) + N_W'(level) + N_W'(out_valid);
  wire [N_W-1:0] claimed = N_W'(credit) + N_W'(valid_s1) + N_W'(valid_s2) + pipe_count +
      N_W'(write_s91 || drop_s91) + N_W'(write_s92 || drop_s92) + N_W'(level) + N_W'(fmt_credit);

  always_comb begin
    if (checking) begin
      // Counter balance, section 10.3 of the specification
      if (scr_idle && fmt_idle && (pipe_count == '0)) assert (received == finished);
      assert (received + N_W'(scr_count[AO_SC_WORDS]) == finished + finished_now + held);
      assert ((rejects & (rejects - 1'b1)) == '0);
      assert ((drops & (drops - 1'b1)) == '0);
      // Credit is never below zero nor above the depth, and the FIFO never
      // takes a word while full
      assert (claimed == N_W'(DEPTH));
      assert (credit <= 8'(DEPTH));
      assert (level <= (ADDR_W + 1)'(DEPTH));
      if (take) assert (credit != '0);
      if (write_s92) assert (level < (ADDR_W + 1)'(DEPTH));
      // Induction: pointers and counts agree with the format unit
      assert (u_format.fmt_wr_ptr == stored[ADDR_W-1:0]);
      assert (u_format.fmt_rd_ptr == read[ADDR_W-1:0]);
      assert (N_W'(level) == stored - read);
      assert (N_W'(out_valid) == read - sent);
      assert (u_format.fmt_seq == written[7:0]);
      assert (written == stored + N_W'(write_s91) + N_W'(write_s92));
      assert (u_format.fmt_in_flight == 7'(pipe_count + N_W'(write_s91 || drop_s91) +
                                           N_W'(write_s92 || drop_s92)));
      assert (pipe_count <= N_W'(PIPE_STAGES));
      if (valid_s2 && u_screen.scr_time_s2) assert (u_screen.scr_marker_s2);
      assert (scr_mark_valid == (valid_s2 && u_screen.scr_time_s2));
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
`ifdef AO_FLOW_NO_TRACK
      cover (level == (ADDR_W + 1)'(DEPTH));
`else
      cover (phase == T_COUNT && !from_screen && !dropped);
      cover (phase == T_COUNT && dropped);
      cover (phase == T_COUNT && from_screen);
      cover (scr_mark_valid && !pose_mark_done && s_axis_event_tvalid && valid_s1);
`endif
    end
  end

endmodule
