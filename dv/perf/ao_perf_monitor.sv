// =============================================================================
// ao_perf_monitor.sv : event rate, lane and bank counters
// =============================================================================
module ao_perf_monitor #(
    parameter integer LANES = 4,
    parameter integer BANKS = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   event_valid,
    input wire                   event_ready,
    input wire [            1:0] event_kind,
    input wire                   image_valid,
    input wire                   image_ready,
    input wire                   image_last,
    input wire [            2:0] ctl_state,
    input wire                   scr_valid,
    input wire                   set_ready,
    input wire                   set_valid,
    input wire                   set_marker,
    input wire                   ctl_ready,
    input wire [      LANES-1:0] lan_rec_ready,
    input wire [      LANES-1:0] lan_rat_valid,
    input wire [      LANES-1:0] rat_grant,
    input wire [      BANKS-1:0] img_access,
    input wire [      BANKS-1:0] acc_access,
    input wire [LANES*BANKS-1:0] img_request,
    input wire [LANES*BANKS-1:0] acc_request,
    input wire [LANES*BANKS-1:0] img_full,
    input wire [LANES*BANKS-1:0] acc_full
);

  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_SWEEP = 3'd3;
  localparam integer SLOTS = 4;
  localparam integer SLOT_STATES = 8;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The window opens on the first event word taken and closes on the last
  // beat of the first sweep after it. Counters of the event phase stop when
  // that sweep starts.
  longint unsigned cycle;
  longint unsigned first_event;
  longint unsigned last_event;
  longint unsigned sweep_start;
  longint unsigned last_beat;
  bit              started;
  bit              sweeping;
  bit              done;

  wire event_taken = event_valid && event_ready;
  wire beat_taken = image_valid && image_ready;
  wire phase = (started || (event_taken && event_kind == 2'b00)) && !sweeping && !done;

  longint unsigned events;
  longint unsigned words;
  longint unsigned phase_cycles;
  longint unsigned drain_cycles;
  longint unsigned beats;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (event_taken && !done) begin
        if (!started && event_kind == 2'b00) begin
          started     <= 1'b1;
          first_event <= cycle;
        end
        if (started || event_kind == 2'b00) begin
          words <= words + 1;
          if (event_kind == 2'b00) begin
            events     <= events + 1;
            last_event <= cycle;
          end
        end
      end
      if (phase) phase_cycles <= phase_cycles + 1;
      if (phase && ctl_state == STATE_DRAIN) drain_cycles <= drain_cycles + 1;
      if (started && !sweeping && !done && ctl_state == STATE_SWEEP) begin
        sweeping    <= 1'b1;
        sweep_start <= cycle;
      end
      if (sweeping && beat_taken) begin
        beats <= beats + 1;
        if (image_last) begin
          sweeping  <= 1'b0;
          done      <= 1'b1;
          last_beat <= cycle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front end and dispatch
  // ---------------------------------------------------------------------------
  longint unsigned port_stall;
  longint unsigned port_gap;
  longint unsigned setup_stall;
  longint unsigned setup_empty;
  longint unsigned dispatch_wait;
  longint unsigned records;
  longint unsigned ratio_wait;
  longint unsigned ratio_grants;

  always @(posedge clk) begin
    if (rst_n && phase && ctl_state == STATE_RUN) begin
      if (event_valid && !event_ready) port_stall <= port_stall + 1;
      if (!event_valid) port_gap <= port_gap + 1;
      if (scr_valid && !set_ready) setup_stall <= setup_stall + 1;
      if (!set_valid) setup_empty <= setup_empty + 1;
    end
    if (rst_n && phase) begin
      if (set_valid && !set_marker && !ctl_ready) dispatch_wait <= dispatch_wait + 1;
      if (set_valid && !set_marker && ctl_ready) records <= records + 1;
      if (|(lan_rat_valid & ~rat_grant)) ratio_wait <= ratio_wait + 1;
      if (|rat_grant) ratio_grants <= ratio_grants + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank sides
  // ---------------------------------------------------------------------------
  function automatic [BANKS-1:0] requested_banks(input logic [LANES*BANKS-1:0] request);
    requested_banks = '0;
    for (int l = 0; l < LANES; l++) requested_banks |= request[l*BANKS+:BANKS];
  endfunction

  longint unsigned img_accesses;
  longint unsigned acc_accesses;
  longint unsigned img_requested;
  longint unsigned acc_requested;
  longint unsigned img_full_queues;
  longint unsigned acc_full_queues;
  longint unsigned img_full_cycles;
  longint unsigned acc_full_cycles;
  longint unsigned img_total;
  longint unsigned acc_total;

  always @(posedge clk) begin
    if (rst_n && started) begin
      img_total <= img_total + longint'($countones(img_access));
      acc_total <= acc_total + longint'($countones(acc_access));
    end
    if (rst_n && phase) begin
      img_accesses    <= img_accesses + longint'($countones(img_access));
      acc_accesses    <= acc_accesses + longint'($countones(acc_access));
      img_requested   <= img_requested + longint'($countones(requested_banks(img_request)));
      acc_requested   <= acc_requested + longint'($countones(requested_banks(acc_request)));
      img_full_queues <= img_full_queues + longint'($countones(img_full));
      acc_full_queues <= acc_full_queues + longint'($countones(acc_full));
      if (|img_full) img_full_cycles <= img_full_cycles + 1;
      if (|acc_full) acc_full_cycles <= acc_full_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Each stepper cycle is a step, a stall on the step buffer, or idle. Idle is
  // split by whether the stepper's own start queue was empty.
  longint unsigned fwd_step    [LANES];
  longint unsigned fwd_stall   [LANES];
  longint unsigned fwd_idle    [LANES];
  longint unsigned fwd_starved [LANES];
  longint unsigned bwd_step    [LANES];
  longint unsigned bwd_stall   [LANES];
  longint unsigned bwd_idle    [LANES];
  longint unsigned bwd_starved [LANES];
  longint unsigned lane_full   [LANES];
  longint unsigned lane_events [LANES];
  longint unsigned slot_cycles [LANES][SLOT_STATES];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_count
      wire       fwd_active = g_lane[lane].u_lane.g_fwd.u_stepper.stp_active;
      wire       fwd_go = g_lane[lane].u_lane.g_fwd.u_stepper.stp_go;
      wire       fwd_empty = g_lane[lane].u_lane.fwd_queue_empty;
      wire       fwd_start = g_lane[lane].u_lane.fwd_start;
      wire       bwd_active = g_lane[lane].u_lane.u_bwd_stepper.stp_active;
      wire       bwd_go = g_lane[lane].u_lane.u_bwd_stepper.stp_go;
      wire       bwd_empty = g_lane[lane].u_lane.bwd_queue_empty;
      wire [2:0] slot_state[SLOTS];

      int        slots_in  [SLOT_STATES];

      for (genvar slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        assign slot_state[slot] = g_lane[lane].u_lane.slot_state[slot];
      end

      always_comb begin
        for (int state = 0; state < SLOT_STATES; state++) slots_in[state] = 0;
        for (int slot = 0; slot < SLOTS; slot++) slots_in[slot_state[slot]] += 1;
      end

      always @(posedge clk) begin
        if (rst_n && phase) begin
          if (fwd_active && fwd_go) fwd_step[lane] <= fwd_step[lane] + 1;
          if (fwd_active && !fwd_go) fwd_stall[lane] <= fwd_stall[lane] + 1;
          if (!fwd_active) fwd_idle[lane] <= fwd_idle[lane] + 1;
          if (!fwd_active && fwd_empty) fwd_starved[lane] <= fwd_starved[lane] + 1;
          if (bwd_active && bwd_go) bwd_step[lane] <= bwd_step[lane] + 1;
          if (bwd_active && !bwd_go) bwd_stall[lane] <= bwd_stall[lane] + 1;
          if (!bwd_active) bwd_idle[lane] <= bwd_idle[lane] + 1;
          if (!bwd_active && bwd_empty) bwd_starved[lane] <= bwd_starved[lane] + 1;
          if (!lan_rec_ready[lane]) lane_full[lane] <= lane_full[lane] + 1;
          if (fwd_start) lane_events[lane] <= lane_events[lane] + 1;
          for (int state = 0; state < SLOT_STATES; state++) begin
            slot_cycles[lane][state] <= slot_cycles[lane][state] + longint'(slots_in[state]);
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function automatic real ratio(input longint unsigned part, input longint unsigned whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  final begin
    automatic longint unsigned window;
    automatic string names[SLOT_STATES] = '{"free", "queued", "fwd", "sum", "offer", "ratio",
                                            "ready", "bwd"};
    automatic string line;

    window = done ? last_beat - first_event + 1 : 0;
    $display("perf window %0d cycles, %0d events, %0d words, complete %0d", window, events,
             words, done);
    $display("perf cycles_per_event %0.3f", ratio(window, events));
    $display("perf event_phase %0d cycles, drain %0d, sweep %0d, sweep_beats %0d", phase_cycles,
             drain_cycles, done ? last_beat - sweep_start + 1 : 0, beats);
    $display("perf last_event_to_sweep %0d cycles", sweeping || done ? sweep_start - last_event : 0);
    $display("perf image_reads %0d, acc_increments %0d", img_total, acc_total);
    $display("perf image_reads_per_cycle %0.3f", ratio(img_accesses, phase_cycles));
    $display("perf acc_increments_per_cycle %0.3f", ratio(acc_accesses, phase_cycles));
    $display("perf image_requested_banks_per_cycle %0.3f, matched %0.3f", ratio(
             img_requested, phase_cycles), ratio(img_accesses, img_requested));
    $display("perf acc_requested_banks_per_cycle %0.3f, matched %0.3f", ratio(
             acc_requested, phase_cycles), ratio(acc_accesses, acc_requested));
    $display("perf image_full_queues_per_cycle %0.3f, cycles_with_full %0.3f", ratio(
             img_full_queues, phase_cycles), ratio(img_full_cycles, phase_cycles));
    $display("perf acc_full_queues_per_cycle %0.3f, cycles_with_full %0.3f", ratio(
             acc_full_queues, phase_cycles), ratio(acc_full_cycles, phase_cycles));
    $display("perf port_stall %0d, port_gap %0d, setup_stall %0d, setup_empty %0d", port_stall,
             port_gap, setup_stall, setup_empty);
    $display("perf records %0d, dispatch_wait %0d, ratio_grants %0d, ratio_wait %0d", records,
             dispatch_wait, ratio_grants, ratio_wait);
    for (int l = 0; l < LANES; l++) begin
      $display("perf lane %0d events %0d, full %0d", l, lane_events[l], lane_full[l]);
      $display("perf lane %0d fwd step %0d, stall %0d, idle %0d, starved %0d", l, fwd_step[l],
               fwd_stall[l], fwd_idle[l], fwd_starved[l]);
      $display("perf lane %0d bwd step %0d, stall %0d, idle %0d, starved %0d", l, bwd_step[l],
               bwd_stall[l], bwd_idle[l], bwd_starved[l]);
      line = "";
      for (int s = 1; s < SLOT_STATES; s++) begin
        line = {line, $sformatf(" %s %0.1f", names[s], ratio(slot_cycles[l][s], lane_events[l]))};
      end
      $display("perf lane %0d cycles_per_slot_state%s", l, line);
    end
  end

endmodule

bind ao_recon ao_perf_monitor #(
    .LANES(LANES),
    .BANKS(BANKS)
) u_perf_monitor (
    .clk          (aclk),
    .rst_n        (rst_n),
    .event_valid  (s_axis_event_tvalid),
    .event_ready  (s_axis_event_tready),
    .event_kind   (s_axis_event_tdata[127:126]),
    .image_valid  (m_axis_image_tvalid),
    .image_ready  (m_axis_image_tready),
    .image_last   (m_axis_image_tlast),
    .ctl_state    (ctl_state),
    .scr_valid    (scr_valid),
    .set_ready    (set_ready),
    .set_valid    (set_valid),
    .set_marker   (set_marker),
    .ctl_ready    (ctl_ready),
    .lan_rec_ready(lan_rec_ready),
    .lan_rat_valid(lan_rat_valid),
    .rat_grant    (rat_grant),
    .img_access   (arb_img_valid),
    .acc_access   (arb_acc_valid),
    .img_request  (u_img_arbiter.arb_request),
    .acc_request  (u_acc_arbiter.arb_request),
    .img_full     (arb_img_full),
    .acc_full     (arb_acc_full)
);
