// =============================================================================
// ao_motion_cover.sv : motion corrector test plan cover points at the ports
// =============================================================================
module ao_motion_cover (
    input wire         clk,
    input wire         aresetn,
    input wire [127:0] event_data,
    input wire         event_valid,
    input wire         event_ready,
    input wire [255:0] pose_data,
    input wire         pose_valid,
    input wire         pose_ready,
    input wire [127:0] out_data,
    input wire         out_valid,
    input wire         out_ready,
    input wire [ 11:0] aw_addr,
    input wire         aw_valid,
    input wire         aw_ready,
    input wire [ 31:0] w_data,
    input wire [  3:0] w_strb,
    input wire         w_valid,
    input wire         w_ready,
    input wire [  1:0] b_resp,
    input wire         b_valid,
    input wire         b_ready,
    input wire [ 11:0] ar_addr,
    input wire         ar_valid,
    input wire         ar_ready,
    input wire [ 31:0] r_data,
    input wire [  1:0] r_resp,
    input wire         r_valid,
    input wire         r_ready,
    input wire         irq
);

  `include "ao_motion_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer TIMES_KEPT = 16;
  localparam integer IDLE_GAP = 32;
  localparam integer FULL_CYCLES = 200;
  localparam integer BUSY_CYCLES = 128;

  // ===========================================================================
  // Words taken
  // ===========================================================================
  function automatic [7:0] crc_event(input [127:0] word);
    reg     [7:0] crc;
    integer       k;
    begin
      crc = AO_MC_CRC_INIT;
      for (k = 127; k >= 8; k = k - 1) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[k]) ? AO_MC_CRC_POLY : 8'h00);
      end
      crc_event = crc;
    end
  endfunction

  function automatic [7:0] crc_pose(input [255:0] word);
    reg     [7:0] crc;
    integer       k;
    begin
      crc = AO_MC_CRC_INIT;
      for (k = 255; k >= 8; k = k - 1) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[k]) ? AO_MC_CRC_POLY : 8'h00);
      end
      crc_pose = crc;
    end
  endfunction

  wire event_taken = event_valid && event_ready;
  wire event_good = event_taken && crc_event(event_data) == event_data[AO_MW_CRC_MSB:AO_MW_CRC_LSB];
  wire [1:0] event_kind = event_data[AO_MW_KIND_MSB:AO_MW_KIND_LSB];
  wire [3:0] event_code = event_data[AO_MW_CODE_MSB:AO_MW_CODE_LSB];
  wire time_mark = event_good && event_kind == AO_MW_KIND_MARKER && event_code == AO_MW_CODE_TIME;
  wire [AO_MC_TIME_W-1:0] mark_time = event_data[AO_MW_TIME_MSB:AO_MW_TIME_LSB];

  wire pose_taken = pose_valid && pose_ready;
  wire pose_good = pose_taken && crc_pose(pose_data) == pose_data[AO_PW_CRC_MSB:AO_PW_CRC_LSB];
  wire [AO_MC_TIME_W-1:0] pose_time = pose_data[AO_PW_TIME_MSB:AO_PW_TIME_LSB];

  reg     [AO_MC_TIME_W-1:0] pose_times          [TIMES_KEPT];
  reg     [  TIMES_KEPT-1:0] pose_kept;
  reg                        last_was_mark;
  reg                        mark_behind_event;
  reg                        after_gap;
  integer                    idle;
  integer                    input_full;
  integer                    since_taken;
  reg                        poses_since_mark;
  reg                        pose_at_mark;
  reg                        marks_back_to_back;
  reg                        mark_after_gap;
  integer                    n;

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      pose_kept          <= '0;
      last_was_mark      <= 1'b0;
      mark_behind_event  <= 1'b0;
      after_gap          <= 1'b0;
      idle               <= 0;
      input_full         <= 0;
      since_taken        <= BUSY_CYCLES;
      poses_since_mark   <= 1'b0;
      pose_at_mark       <= 1'b0;
      marks_back_to_back <= 1'b0;
      mark_after_gap     <= 1'b0;
    end else begin
      pose_at_mark       <= 1'b0;
      marks_back_to_back <= 1'b0;
      mark_after_gap     <= 1'b0;

      if (pose_good) begin
        pose_times[0]    <= pose_time;
        for (n = 1; n < TIMES_KEPT; n = n + 1) pose_times[n] <= pose_times[n-1];
        pose_kept        <= {pose_kept[TIMES_KEPT-2:0], 1'b1};
        poses_since_mark <= 1'b1;
      end

      if (event_taken) begin
        idle        <= 0;
        since_taken <= 0;
      end else begin
        if (idle < IDLE_GAP) idle <= idle + 1;
        if (since_taken < BUSY_CYCLES) since_taken <= since_taken + 1;
      end

      // A word taken after an idle gap, then a time mark as the next word
      if (event_good) begin
        last_was_mark     <= time_mark;
        mark_behind_event <= !time_mark && idle >= IDLE_GAP;
        if (time_mark) begin
          marks_back_to_back <= last_was_mark;
          mark_after_gap     <= mark_behind_event;
          poses_since_mark   <= 1'b0;
          for (n = 0; n < TIMES_KEPT; n = n + 1)
            if (pose_kept[n] && pose_times[n] == mark_time) pose_at_mark <= 1'b1;
        end
      end

      // Input held while the output is held, long enough to fill the FIFO
      if (event_valid && !event_ready && out_valid && !out_ready) begin
        if (input_full < FULL_CYCLES) input_full <= input_full + 1;
      end else begin
        input_full <= 0;
      end
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================
  reg [11:0] write_addr;
  reg [31:0] write_data;
  reg [ 3:0] write_strb;
  reg [11:0] read_addr;

  wire write_taken = b_valid && b_ready;
  wire write_okay = write_taken && b_resp == RESP_OKAY;
  wire refused = write_taken && b_resp == RESP_SLVERR;
  wire read_done = r_valid && r_ready && r_resp == RESP_OKAY;
  wire partial_strobe = write_okay && write_strb != 4'hf && write_strb != 4'h0 &&
      write_addr >= AO_MR_CTRL && write_addr <= AO_MR_CONFIG_LAST;

  reg waiting_seen;
  reg waiting_read;
  reg queue_full_seen;

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      waiting_seen <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) write_addr <= aw_addr;
      if (w_valid && w_ready) begin
        write_data <= w_data;
        write_strb <= w_strb;
      end
      if (ar_valid && ar_ready) read_addr <= ar_addr;
      if (read_done && {read_addr[11:2], 2'b00} == AO_MR_STATUS)
        waiting_seen <= r_data[AO_MS_WAITING];
    end
  end

  always @* begin
    waiting_read = read_done && {read_addr[11:2], 2'b00} == AO_MR_STATUS && r_data[AO_MS_WAITING];
    queue_full_seen = read_done && {read_addr[11:2], 2'b00} == AO_MR_STATUS &&
        r_data[AO_MS_LEVEL_LSB+:AO_MC_POSE_LEVEL_W] == AO_MC_POSE_LEVEL_W'(AO_MC_POSE_DEPTH);
  end

  // RUN cleared while the last STATUS read showed a mark waiting
  wire run_cleared_waiting = write_okay && {write_addr[11:2], 2'b00} == AO_MR_CTRL &&
      write_strb[0] && !write_data[AO_MX_RUN] && waiting_seen;

  wire sticky_read = read_done && {read_addr[11:2], 2'b00} == AO_MR_STICKY;

  // Counter reads: a nonzero low word shows that the event happened, and a
  // rise since the last read of the counter is what is counted.
  reg     [11:0] last_read;
  reg            last_read_low;
  reg     [31:0] previous        [AO_CM_COUNT];
  integer        counter;
  reg            counter_low;
  reg            counter_read;
  reg            latch_read;
  reg            counter_rise;

  always @* begin
    counter = (32'(read_addr) - 32'(AO_MR_COUNTER_BASE)) >>> 3;
    counter_low = !read_addr[2];
    counter_read = read_done && read_addr >= AO_MR_COUNTER_BASE && counter < AO_CM_COUNT;
    latch_read = counter_read && !counter_low && last_read_low && last_read == read_addr - 12'd4;
    counter_rise = counter_read && counter_low && r_data != 32'd0 && r_data != previous[counter];
  end

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      last_read_low <= 1'b0;
      for (n = 0; n < AO_CM_COUNT; n = n + 1) previous[n] <= 32'd0;
    end else begin
      if (r_valid && r_ready) begin
        last_read     <= read_addr;
        last_read_low <= counter_read && counter_low;
      end
      if (counter_read && counter_low) previous[counter] <= r_data;
    end
  end

  // ===========================================================================
  // Cover groups
  // ===========================================================================
  covergroup cg_motion_inputs @(posedge clk);
    cp_word: coverpoint {event_kind, event_code} iff (aresetn && event_good && event_kind != 2'b00) {
      bins subset = {{AO_MW_KIND_MARKER, AO_MW_CODE_SUBSET}};
      bins time_mark = {{AO_MW_KIND_MARKER, AO_MW_CODE_TIME}};
    }
    cp_event: coverpoint (event_good && event_kind == AO_MW_KIND_EVENT) iff (aresetn) {
      bins seen = {1'b1};
    }
    cp_event_held: coverpoint (event_valid && !event_ready) iff (aresetn) {bins seen = {1'b1};}
    cp_pose: coverpoint pose_good iff (aresetn) {bins seen = {1'b1};}
    cp_pose_held: coverpoint (pose_valid && !pose_ready) iff (aresetn) {bins seen = {1'b1};}
    cp_marks_back_to_back: coverpoint marks_back_to_back iff (aresetn) {bins seen = {1'b1};}
    cp_mark_after_gap: coverpoint mark_after_gap iff (aresetn) {bins seen = {1'b1};}
    cp_pose_at_mark: coverpoint pose_at_mark iff (aresetn) {bins seen = {1'b1};}
  endgroup

  covergroup cg_motion_outputs @(posedge clk);
    cp_output_stall: coverpoint (out_valid && !out_ready) iff (aresetn) {bins seen = {1'b1};}
    cp_output_word: coverpoint out_data[AO_MW_KIND_MSB:AO_MW_KIND_LSB]
        iff (aresetn && out_valid && out_ready) {
      bins event_word = {AO_MW_KIND_EVENT}; bins marker = {AO_MW_KIND_MARKER};
    }
    cp_fifo_full: coverpoint (input_full == FULL_CYCLES) iff (aresetn) {bins seen = {1'b1};}
  endgroup

  covergroup cg_motion_counters @(posedge clk);
    cp_counter: coverpoint counter iff (aresetn && counter_rise) {
      bins words_received = {AO_CM_WORDS_RECEIVED};
      bins events_written = {AO_CM_EVENTS_WRITTEN};
      bins markers_written = {AO_CM_MARKERS_WRITTEN};
      bins crc = {AO_CM_CRC};
      bins stale = {AO_CM_STALE};
      bins format = {AO_CM_FORMAT};
      bins crystal = {AO_CM_CRYSTAL};
      bins miss = {AO_CM_MISS};
      bins axial = {AO_CM_AXIAL};
      bins tof = {AO_CM_TOF};
      bins words_lost = {AO_CM_WORDS_LOST};
      bins resyncs = {AO_CM_RESYNCS};
      bins time_marks = {AO_CM_TIME_MARKS};
      bins poses_received = {AO_CM_POSES_RECEIVED};
      bins poses_accepted = {AO_CM_POSES_ACCEPTED};
      bins pose_crc = {AO_CM_POSE_CRC};
      bins pose_format = {AO_CM_POSE_FORMAT};
      bins pose_order = {AO_CM_POSE_ORDER};
      bins pose_norm = {AO_CM_POSE_NORM};
      bins poses_lost = {AO_CM_POSES_LOST};
      bins poses_applied = {AO_CM_POSES_APPLIED};
      bins pose_late = {AO_CM_POSE_LATE};
    }
  endgroup

  covergroup cg_motion_control @(posedge clk);
    cp_refused_write: coverpoint refused iff (aresetn) {bins seen = {1'b1};}
    cp_partial_strobe: coverpoint partial_strobe iff (aresetn) {bins seen = {1'b1};}
    cp_latch_read: coverpoint latch_read iff (aresetn) {bins seen = {1'b1};}
    cp_irq: coverpoint irq iff (aresetn) {bins seen = {1'b1};}
    cp_waiting: coverpoint waiting_read iff (aresetn) {bins seen = {1'b1};}
    cp_queue_full: coverpoint queue_full_seen iff (aresetn) {bins seen = {1'b1};}
    cp_run_cleared_waiting: coverpoint run_cleared_waiting iff (aresetn) {bins seen = {1'b1};}
    cp_sticky: coverpoint r_data[AO_MK_W-1:0] iff (aresetn && sticky_read) {
      wildcard bins event_error = {5'b????1};
      wildcard bins pose_error = {5'b???1?};
      wildcard bins pose_late = {5'b??1??};
      wildcard bins saturated = {5'b?1???};
      wildcard bins config_error = {5'b1????};
    }
  endgroup

  // Edges since aresetn rose; the third samples the release cycle
  reg [1:0] since_rise;

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) since_rise <= 2'd0;
    else if (since_rise != 2'd3) since_rise <= since_rise + 2'd1;
  end

  covergroup cg_motion_release @(posedge clk);
    cp_release_offer: coverpoint (aw_valid || w_valid || ar_valid)
        iff (aresetn && since_rise == 2'd2) {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_motion_reset @(negedge aresetn);
    cp_reset_busy: coverpoint (since_taken < BUSY_CYCLES || out_valid) {bins seen = {1'b1};}
    cp_reset_poses: coverpoint poses_since_mark {bins seen = {1'b1};}
  endgroup

  cg_motion_inputs   inputs_cover = new;
  cg_motion_outputs  outputs_cover = new;
  cg_motion_counters counters_cover = new;
  cg_motion_control  control_cover = new;
  cg_motion_release  release_cover = new;
  cg_motion_reset    reset_cover = new;

endmodule

// =============================================================================
// Bind
// =============================================================================
bind ao_motion ao_motion_cover u_motion_cover (
    .clk        (aclk),
    .aresetn    (aresetn),
    .event_data (s_axis_event_tdata),
    .event_valid(s_axis_event_tvalid),
    .event_ready(s_axis_event_tready),
    .pose_data  (s_axis_pose_tdata),
    .pose_valid (s_axis_pose_tvalid),
    .pose_ready (s_axis_pose_tready),
    .out_data   (m_axis_event_tdata),
    .out_valid  (m_axis_event_tvalid),
    .out_ready  (m_axis_event_tready),
    .aw_addr    (s_axil_awaddr),
    .aw_valid   (s_axil_awvalid),
    .aw_ready   (s_axil_awready),
    .w_data     (s_axil_wdata),
    .w_strb     (s_axil_wstrb),
    .w_valid    (s_axil_wvalid),
    .w_ready    (s_axil_wready),
    .b_resp     (s_axil_bresp),
    .b_valid    (s_axil_bvalid),
    .b_ready    (s_axil_bready),
    .ar_addr    (s_axil_araddr),
    .ar_valid   (s_axil_arvalid),
    .ar_ready   (s_axil_arready),
    .r_data     (s_axil_rdata),
    .r_resp     (s_axil_rresp),
    .r_valid    (s_axil_rvalid),
    .r_ready    (s_axil_rready),
    .irq        (irq)
);
