// =============================================================================
// ao_lane_formal.sv : lane slot life proof on one tracked record
// =============================================================================
module ao_lane_formal #(
    parameter int NX          = 4,
    parameter int NY          = 4,
    parameter int NZ          = 2,
    parameter int BANKS       = 4,
    parameter int BANK_W      = $clog2(BANKS),
    parameter int BANK_AW     = $clog2(NX * NY * NZ / BANKS),
    parameter int LANES       = 2,
    parameter int QUEUE_DEPTH = 4,
    parameter int RAM_LATENCY = 1,
    parameter int ABSTRACT    = 0,
    parameter int COMPLETE    = 0,
    // Record width of the shared formats, checked below
    parameter int REC_W       = 317
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ctl_rec_valid,
    input logic [REC_W-1:0] ctl_rec,
    input logic [BANKS-1:0] arb_img_full,
    input logic [      3:0] ret_valid,
    input logic [ 4*43-1:0] ret_entry,
    input logic             rat_grant,
    input logic             rat_ret_valid,
    input logic [     32:0] rat_ret_entry,
    input logic [BANKS-1:0] arb_acc_full,
    input logic             reg_tbl_wr,
    input logic [      1:0] reg_tbl_sel,
    input logic [      9:0] reg_tbl_addr,
    input logic [     31:0] reg_tbl_data,
    input logic             reg_tof_en,
    input logic [      5:0] reg_acc_frac,
    input logic             track_pick
);

  `include "ao_defs.vh"

  if (REC_W != AO_REC_W) begin : g_format_check
    $error("harness record width does not match ao_defs.vh");
  end

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int IMG_ENTRY_W = BANK_AW + AO_WEIGHT_W + AO_TAG_W;
  localparam int RET_W = AO_WEIGHT_W + AO_TAG_W + AO_VOXEL_W;
  localparam int RAT_W = AO_TAG_W + AO_FSUM_W + AO_MULT_W + AO_ADD_W + AO_LEN_W;
  localparam int OUT_W = 11;
  localparam logic [2:0] SLOT_FREE = 3'd0;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                                   lan_rec_ready;
  logic                                   lan_idle;
  logic [                   AO_PORTS-1:0] lan_img_valid;
  logic [            AO_PORTS*BANK_W-1:0] lan_img_bank;
  logic [       AO_PORTS*IMG_ENTRY_W-1:0] lan_img_entry;
  logic                                   lan_rat_valid;
  logic [                      RAT_W-1:0] lan_rat_entry;
  logic [                   AO_PORTS-1:0] lan_acc_valid;
  logic [            AO_PORTS*BANK_W-1:0] lan_acc_bank;
  logic [AO_PORTS*(BANK_AW+AO_ACC_W)-1:0] lan_acc_entry;

  ao_lane #(
      .NX     (NX),
      .NY     (NY),
      .NZ     (NZ),
      .BANKS  (BANKS),
      .SENS   (0),
      .BANK_W (BANK_W),
      .BANK_AW(BANK_AW)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_rec_valid(ctl_rec_valid),
      .ctl_rec      (ctl_rec),
      .lan_rec_ready(lan_rec_ready),
      .lan_idle     (lan_idle),
      .lan_img_valid(lan_img_valid),
      .lan_img_bank (lan_img_bank),
      .lan_img_entry(lan_img_entry),
      .arb_img_full (arb_img_full),
      .ret_valid    (ret_valid),
      .ret_entry    (ret_entry),
      .lan_rat_valid(lan_rat_valid),
      .rat_grant    (rat_grant),
      .lan_rat_entry(lan_rat_entry),
      .rat_ret_valid(rat_ret_valid),
      .rat_ret_entry(rat_ret_entry),
      .lan_acc_valid(lan_acc_valid),
      .lan_acc_bank (lan_acc_bank),
      .lan_acc_entry(lan_acc_entry),
      .arb_acc_full (arb_acc_full),
      .reg_tbl_wr   (reg_tbl_wr),
      .reg_tbl_sel  (reg_tbl_sel),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_data (reg_tbl_data),
      .reg_tof_en   (reg_tof_en),
      .reg_acc_frac (reg_acc_frac)
  );

  wire                 accept = ctl_rec_valid && lan_rec_ready;
  wire  [AO_TAG_W-1:0] img_tag = lan_img_entry[BANK_AW+AO_WEIGHT_W+:AO_TAG_W];
  wire  [AO_TAG_W-1:0] rat_tag = lan_rat_entry[0+:AO_TAG_W];
  wire  [AO_TAG_W-1:0] rat_ret_tag = rat_ret_entry[0+:AO_TAG_W];

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic                started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire              checking = started && rst_n;

  // ---------------------------------------------------------------------------
  // Image reads outstanding per tag
  // ---------------------------------------------------------------------------
  // A return names a read pushed in an earlier cycle and not yet returned.
  // Returns may come back in any order and on any port.
  logic [OUT_W-1:0] reads_out                   [AO_SLOTS];
  logic [      2:0] reads_pushed;
  logic [      2:0] reads_back                  [AO_SLOTS];

  always_comb begin
    reads_pushed = 3'($countones(lan_img_valid));
    for (int s = 0; s < AO_SLOTS; s++) begin
      reads_back[s] = '0;
      for (int p = 0; p < AO_PORTS; p++) begin
        if (ret_valid[p] && ret_entry[p*RET_W+AO_WEIGHT_W+:AO_TAG_W] == AO_TAG_W'(s)) begin
          reads_back[s] = reads_back[s] + 1'b1;
        end
      end
      assume (OUT_W'(reads_back[s]) <= reads_out[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < AO_SLOTS; s++) reads_out[s] <= '0;
    end else begin
      for (int s = 0; s < AO_SLOTS; s++) begin
        reads_out[s] <= reads_out[s] - OUT_W'(reads_back[s])
            + ((img_tag == AO_TAG_W'(s)) ? OUT_W'(reads_pushed) : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ratio unit
  // ---------------------------------------------------------------------------
  // A grant needs a request, and a ratio comes back only for a granted tag.
  logic [AO_SLOTS-1:0] ratio_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_busy <= '0;
    end else begin
      for (int s = 0; s < AO_SLOTS; s++) begin
        if (rat_grant && rat_tag == AO_TAG_W'(s)) ratio_busy[s] <= 1'b1;
        else if (rat_ret_valid && rat_ret_tag == AO_TAG_W'(s)) ratio_busy[s] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rat_grant) assume (lan_rat_valid);
    if (rat_ret_valid) assume (ratio_busy[rat_ret_tag]);
  end

  // Setup never sends a record without steps
  always_comb begin
    if (ctl_rec_valid) assume (ctl_rec[AO_REC_STEPS_LSB+:AO_PLANE_W] != '0);
  end

  // ---------------------------------------------------------------------------
  // Tracked record
  // ---------------------------------------------------------------------------
  // The solver picks the record by its accept cycle. Each event of its life is
  // counted, and the counts are checked when its slot is freed.
  logic [AO_TAG_W-1:0] track_tag;
  logic track_live;
  logic [1:0] fwd_starts;
  logic fwd_ended;
  logic [1:0] ratio_grants;
  logic [1:0] ratio_returns;
  logic [1:0] bwd_starts;
  logic bwd_ended;

  wire [2:0] track_state = u_dut.slot_state[track_tag];
  wire track_fwd_start = u_dut.fwd_start && u_dut.fwd_queue_head == track_tag;
  wire track_img_push = lan_img_valid != '0 && img_tag == track_tag;
  wire track_fwd_end = u_dut.fwd_done_valid && u_dut.fwd_done_last
      && u_dut.fwd_done_tag == track_tag;
  wire track_offer = lan_rat_valid && rat_tag == track_tag;
  wire track_grant = rat_grant && track_offer;
  wire track_ratio_return = rat_ret_valid && rat_ret_tag == track_tag;
  wire track_bwd_start = u_dut.bwd_start && u_dut.bwd_queue_head == track_tag;
  wire track_bwd_end = u_dut.bwd_done_valid && u_dut.bwd_done_last
      && u_dut.bwd_done_tag == track_tag;
  wire track_freed = track_live && track_state == SLOT_FREE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_tag     <= '0;
      track_live    <= 1'b0;
      fwd_starts    <= '0;
      fwd_ended     <= 1'b0;
      ratio_grants  <= '0;
      ratio_returns <= '0;
      bwd_starts    <= '0;
      bwd_ended     <= 1'b0;
    end else if (!track_live || track_freed) begin
      track_live    <= accept && track_pick && !track_live;
      track_tag     <= u_dut.alloc_tag;
      fwd_starts    <= '0;
      fwd_ended     <= 1'b0;
      ratio_grants  <= '0;
      ratio_returns <= '0;
      bwd_starts    <= '0;
      bwd_ended     <= 1'b0;
    end else begin
      if (track_fwd_start && fwd_starts != '1) fwd_starts <= fwd_starts + 1'b1;
      if (track_fwd_end) fwd_ended <= 1'b1;
      if (track_grant && ratio_grants != '1) ratio_grants <= ratio_grants + 1'b1;
      if (track_ratio_return && ratio_returns != '1) ratio_returns <= ratio_returns + 1'b1;
      if (track_bwd_start && bwd_starts != '1) bwd_starts <= bwd_starts + 1'b1;
      if (track_bwd_end) bwd_ended <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of the tracked record
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking && track_live && !track_freed) begin
      assert (!(accept && u_dut.alloc_tag == track_tag));
      if (track_fwd_start) assert (fwd_starts == '0);
      if (track_img_push) assert (fwd_starts == 2'd1 && !fwd_ended);
      if (track_fwd_end) assert (fwd_starts == 2'd1 && !fwd_ended);
      if (track_offer) assert (fwd_ended && reads_out[track_tag] == '0 && ratio_grants == '0);
      if (track_bwd_start) assert (ratio_returns == 2'd1 && bwd_starts == '0);
      if (track_bwd_end) assert (bwd_starts == 2'd1 && !bwd_ended);
    end
    if (checking && track_freed) begin
      assert (fwd_starts == 2'd1 && fwd_ended);
      assert (ratio_grants == 2'd1 && ratio_returns == 2'd1);
      assert (bwd_starts == 2'd1 && bwd_ended);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot invariants, which let induction close
  // ---------------------------------------------------------------------------
  // Each order queue holds exactly the slots waiting for its pass, the offer
  // register holds the one slot in OFFER, and only slots in FWD or SUM have
  // reads in flight.
  localparam logic [2:0] SLOT_QUEUED = 3'd1;
  localparam logic [2:0] SLOT_FWD = 3'd2;
  localparam logic [2:0] SLOT_SUM = 3'd3;
  localparam logic [2:0] SLOT_OFFER = 3'd4;
  localparam logic [2:0] SLOT_RATIO = 3'd5;
  localparam logic [2:0] SLOT_READY = 3'd6;
  localparam logic [2:0] SLOT_BWD = 3'd7;

  logic [AO_SLOTS-1:0] in_fwd_queue;
  logic [AO_SLOTS-1:0] in_bwd_queue;
  logic [AO_SLOTS-1:0] is_queued;
  logic [AO_SLOTS-1:0] is_ready;

  always_comb begin
    for (int s = 0; s < AO_SLOTS; s++) begin
      in_fwd_queue[s] = 1'b0;
      in_bwd_queue[s] = 1'b0;
      for (int e = 0; e < AO_SLOTS; e++) begin
        if (3'(e) < u_dut.u_fwd_queue.fifo_count
            && u_dut.u_fwd_queue.fifo_mem[2'(u_dut.u_fwd_queue.fifo_read_ptr + 2'(e))]
            == AO_TAG_W'(s)) begin
          in_fwd_queue[s] = 1'b1;
        end
        if (3'(e) < u_dut.u_bwd_queue.fifo_count
            && u_dut.u_bwd_queue.fifo_mem[2'(u_dut.u_bwd_queue.fifo_read_ptr + 2'(e))]
            == AO_TAG_W'(s)) begin
          in_bwd_queue[s] = 1'b1;
        end
      end
      is_queued[s] = u_dut.slot_state[s] == SLOT_QUEUED;
      is_ready[s]  = u_dut.slot_state[s] == SLOT_READY;
    end
  end

  always_comb begin
    if (checking) begin
      assert (in_fwd_queue == is_queued);
      assert (in_bwd_queue == is_ready);
      assert (u_dut.u_fwd_queue.fifo_count == 3'($countones(is_queued)));
      assert (u_dut.u_bwd_queue.fifo_count == 3'($countones(is_ready)));
      assert (2'(u_dut.u_fwd_queue.fifo_write_ptr - u_dut.u_fwd_queue.fifo_read_ptr)
          == 2'(u_dut.u_fwd_queue.fifo_count));
      assert (2'(u_dut.u_bwd_queue.fifo_write_ptr - u_dut.u_bwd_queue.fifo_read_ptr)
          == 2'(u_dut.u_bwd_queue.fifo_count));
      if (lan_rec_ready) assert (u_dut.slot_free != '0);
      assert (lan_idle == (u_dut.slot_free == '1));
      for (int s = 0; s < AO_SLOTS; s++) begin
        assert ((u_dut.slot_state[s] == SLOT_OFFER)
            == (lan_rat_valid && u_dut.offer_tag == AO_TAG_W'(s)));
        assert (ratio_busy[s] == (u_dut.slot_state[s] == SLOT_RATIO));
        assert (reads_out[s] == u_dut.g_fwd.u_fsum.out_count[s]);
        if (u_dut.slot_state[s] != SLOT_FWD && u_dut.slot_state[s] != SLOT_SUM) begin
          assert (reads_out[s] == '0);
          assert (u_dut.g_fwd.u_fsum.ret_match_a[s*AO_PORTS+:AO_PORTS] == '0);
          assert (!u_dut.g_fwd.u_fsum.pending[s]);
        end
      end
    end
  end

  // Counts of the tracked record follow its slot state
  always_comb begin
    if (checking && track_live && !track_freed) begin
      case (track_state)
        SLOT_QUEUED: assert (fwd_starts == '0 && !fwd_ended && ratio_grants == '0);
        SLOT_FWD: assert (fwd_starts == 2'd1 && !fwd_ended && ratio_grants == '0);
        SLOT_SUM, SLOT_OFFER: assert (fwd_starts == 2'd1 && fwd_ended && ratio_grants == '0);
        SLOT_RATIO: assert (fwd_starts == 2'd1 && fwd_ended && ratio_grants == 2'd1);
        SLOT_READY, SLOT_BWD: begin
          assert (fwd_starts == 2'd1 && fwd_ended && ratio_grants == 2'd1);
        end
        default: assert (1'b0);
      endcase
      if (track_state != SLOT_READY && track_state != SLOT_BWD) begin
        assert (ratio_returns == '0 && bwd_starts == '0 && !bwd_ended);
      end else begin
        assert (ratio_returns == 2'd1 && !bwd_ended);
        assert (bwd_starts == ((track_state == SLOT_BWD) ? 2'd1 : 2'd0));
      end
    end
    if (checking && !track_live) begin
      assert (fwd_starts == '0 && !fwd_ended && ratio_grants == '0 && ratio_returns == '0);
      assert (bwd_starts == '0 && !bwd_ended);
    end
  end

  // ---------------------------------------------------------------------------
  // Abstract step engines
  // ---------------------------------------------------------------------------
  // With ABSTRACT set, the script cuts the stepper ready flags, the image
  // pushes and the done flags of both passes. Each pass is then any in-order
  // engine: it serves the records in start order, pushes reads only for the
  // oldest record in service and ends that record with its last done flag.
  if (ABSTRACT != 0) begin : g_engines
    logic [AO_TAG_W-1:0] fwd_served                                            [AO_SLOTS];
    logic [AO_TAG_W-1:0] bwd_served                                            [AO_SLOTS];
    logic [         2:0] fwd_count;
    logic [         2:0] bwd_count;

    wire                 fwd_pop = u_dut.fwd_done_valid && u_dut.fwd_done_last;
    wire                 bwd_pop = u_dut.bwd_done_valid && u_dut.bwd_done_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fwd_count <= '0;
        bwd_count <= '0;
      end else begin
        fwd_count <= fwd_count + 3'(u_dut.fwd_start) - 3'(fwd_pop);
        bwd_count <= bwd_count + 3'(u_dut.bwd_start) - 3'(bwd_pop);
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < AO_SLOTS; e++) begin
        if (fwd_pop && e + 1 < AO_SLOTS) fwd_served[e] <= fwd_served[e+1];
        if (bwd_pop && e + 1 < AO_SLOTS) bwd_served[e] <= bwd_served[e+1];
      end
      if (u_dut.fwd_start) fwd_served[3'(fwd_count)-3'(fwd_pop)] <= u_dut.fwd_queue_head;
      if (u_dut.bwd_start) bwd_served[3'(bwd_count)-3'(bwd_pop)] <= u_dut.bwd_queue_head;
    end

    always_comb begin
      if (lan_img_valid != '0) assume (fwd_count != '0 && img_tag == fwd_served[0]);
      if (u_dut.fwd_done_valid) assume (fwd_count != '0 && u_dut.fwd_done_tag == fwd_served[0]);
      if (u_dut.bwd_done_valid) assume (bwd_count != '0 && u_dut.bwd_done_tag == bwd_served[0]);
      if (u_dut.fwd_start) assume (fwd_count < 3'(AO_SLOTS) || fwd_pop);
      if (u_dut.bwd_start) assume (bwd_count < 3'(AO_SLOTS) || bwd_pop);
    end

    logic [AO_SLOTS-1:0] in_fwd_service;
    logic [AO_SLOTS-1:0] in_bwd_service;
    logic [AO_SLOTS-1:0] is_fwd;
    logic [AO_SLOTS-1:0] is_bwd;

    always_comb begin
      for (int s = 0; s < AO_SLOTS; s++) begin
        in_fwd_service[s] = 1'b0;
        in_bwd_service[s] = 1'b0;
        for (int e = 0; e < AO_SLOTS; e++) begin
          if (3'(e) < fwd_count && fwd_served[e] == AO_TAG_W'(s)) in_fwd_service[s] = 1'b1;
          if (3'(e) < bwd_count && bwd_served[e] == AO_TAG_W'(s)) in_bwd_service[s] = 1'b1;
        end
        is_fwd[s] = u_dut.slot_state[s] == SLOT_FWD;
        is_bwd[s] = u_dut.slot_state[s] == SLOT_BWD;
      end
    end

    always_comb begin
      if (checking) begin
        assert (in_fwd_service == is_fwd);
        assert (in_bwd_service == is_bwd);
        assert (fwd_count == 3'($countones(is_fwd)));
        assert (bwd_count == 3'($countones(is_bwd)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion bound
  // ---------------------------------------------------------------------------
  // With COMPLETE set, the abstract passes and the neighbours keep the bounds
  // that their own proofs give: the oldest-record bound of the engine tasks
  // and a stepper that is ready with no record in service, the arbiter entry
  // wait plus the read path for image reads, the rotating grant and the fixed
  // pipeline of the ratio unit.
  localparam int CLASS_BANKS = BANKS / AO_PORTS;
  localparam int HEAD_WAIT = LANES + CLASS_BANKS - 1
      + (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2;
  localparam int STEPS_MAX = (NX > NY) ? ((NX > NZ) ? NX : NZ) : ((NY > NZ) ? NY : NZ);
  localparam int STEP_TIME = AO_PORTS * (HEAD_WAIT + 1);
  localparam int FWD_PIPE = AO_STEP_LATENCY;
  localparam int BWD_PIPE = AO_STEP_LATENCY + AO_INC_LATENCY;
  localparam int FWD_END = FWD_PIPE + 2 + STEPS_MAX * (STEP_TIME + 1);
  localparam int BWD_END = BWD_PIPE + 2 + STEPS_MAX * (STEP_TIME + 1);
  localparam int READ_BOUND = QUEUE_DEPTH * HEAD_WAIT + RAM_LATENCY + 2;
  localparam int SUM_LATENCY = AO_FSUM_LATENCY;
  localparam int RATIO_LATENCY = 8 + AO_FNORM_LATENCY + 2 * AO_FMUL_LATENCY + AO_RECIP_LATENCY;
  localparam int FWD_MAX = AO_SLOTS * (FWD_END + 1);
  localparam int SUM_MAX = READ_BOUND + SUM_LATENCY;
  localparam int OFFER_MAX = AO_SLOTS * LANES + 1;
  localparam int RATIO_MAX = RATIO_LATENCY + 1;
  localparam int BWD_MAX = AO_SLOTS * (BWD_END + 1);
  localparam int COMPLETE_BOUND = FWD_MAX + SUM_MAX + OFFER_MAX + RATIO_MAX + BWD_MAX;
  localparam int AGE_W = $clog2(COMPLETE_BOUND + 2);

  if (ABSTRACT != 0 && COMPLETE != 0) begin : g_complete
    logic [   AGE_W-1:0] fwd_oldest_age;
    logic [   AGE_W-1:0] bwd_oldest_age;
    logic [   AGE_W-1:0] offer_wait;
    logic [   AGE_W-1:0] push_age                                              [AO_SLOTS];
    logic [   AGE_W-1:0] ratio_age                                             [AO_SLOTS];
    logic [   AGE_W-1:0] track_age;
    logic                ratio_due;
    logic [AO_TAG_W-1:0] due_tag;

    wire                 fwd_ready = u_dut.g_fwd.stp_ready;
    wire                 bwd_ready = u_dut.bwd_stp_ready;
    wire                 fwd_pop = u_dut.fwd_done_valid && u_dut.fwd_done_last;
    wire                 bwd_pop = u_dut.bwd_done_valid && u_dut.bwd_done_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fwd_oldest_age <= '0;
        bwd_oldest_age <= '0;
        offer_wait     <= '0;
        track_age      <= '0;
        for (int s = 0; s < AO_SLOTS; s++) begin
          push_age[s]  <= '1;
          ratio_age[s] <= '0;
        end
      end else begin
        fwd_oldest_age <= (g_engines.fwd_count == '0 || fwd_pop) ? '0 : fwd_oldest_age + 1'b1;
        bwd_oldest_age <= (g_engines.bwd_count == '0 || bwd_pop) ? '0 : bwd_oldest_age + 1'b1;
        offer_wait <= (lan_rat_valid && !rat_grant) ? offer_wait + 1'b1 : '0;
        track_age <= (track_live && !track_freed) ? track_age + 1'b1 : '0;
        for (int s = 0; s < AO_SLOTS; s++) begin
          if (lan_img_valid != '0 && img_tag == AO_TAG_W'(s)) push_age[s] <= AGE_W'(1);
          else if (push_age[s] != '1) push_age[s] <= push_age[s] + 1'b1;
          if (rat_grant && rat_tag == AO_TAG_W'(s)) ratio_age[s] <= AGE_W'(1);
          else if (ratio_busy[s]) ratio_age[s] <= ratio_age[s] + 1'b1;
          else ratio_age[s] <= '0;
        end
      end
    end

    // Environment bounds
    always_comb begin
      ratio_due = 1'b0;
      due_tag   = '0;
      for (int s = 0; s < AO_SLOTS; s++) begin
        if (ratio_busy[s] && ratio_age[s] == AGE_W'(RATIO_LATENCY)) begin
          ratio_due = 1'b1;
          due_tag   = AO_TAG_W'(s);
        end
        if (push_age[s] > AGE_W'(READ_BOUND)) assume (reads_out[s] == '0);
      end
      assume (rat_ret_valid == ratio_due);
      if (ratio_due) assume (rat_ret_tag == due_tag);
      if (lan_rat_valid && offer_wait >= AGE_W'(LANES - 1)) assume (rat_grant);
      if (g_engines.fwd_count == '0) assume (fwd_ready);
      if (g_engines.bwd_count == '0) assume (bwd_ready);
      assume (fwd_oldest_age < AGE_W'(FWD_END));
      assume (bwd_oldest_age < AGE_W'(BWD_END));
    end

    // -------------------------------------------------------------------------
    // Remaining time of the tracked record
    // -------------------------------------------------------------------------
    // A bound on the cycles the record still needs, which drops by at least
    // one every cycle. In a pass, each record ahead of it in pass order, and
    // the record itself, costs one oldest-record bound and one more cycle if
    // not yet started, less the age of the oldest. At the ratio offer,
    // each other slot can go ahead of it once, because a slot granted in
    // that time is still in RATIO when the wait ends (RATIO_LATENCY is
    // larger than OFFER_MAX).
    logic [AGE_W-1:0] sum_age;
    logic [AGE_W-1:0] wait_age;
    logic [AO_SLOTS-1:0] passed;
    int fwd_ahead;
    int fwd_unstarted;
    int bwd_ahead;
    int bwd_unstarted;
    int others;
    int fwd_left;
    int bwd_left;
    int offer_left;
    int time_left;

    wire track_complete = u_dut.g_fwd.u_fsum.complete[track_tag];
    wire track_waiting = track_live && !track_freed
        && ((track_state == SLOT_SUM && track_complete) || track_state == SLOT_OFFER);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_age  <= '0;
        wait_age <= '0;
        passed   <= '0;
      end else begin
        sum_age  <= track_fwd_end ? '0 : sum_age + 1'b1;
        wait_age <= track_waiting ? wait_age + 1'b1 : '0;
        for (int x = 0; x < AO_SLOTS; x++) begin
          if (!track_waiting) passed[x] <= 1'b0;
          else if (rat_grant && rat_tag == AO_TAG_W'(x) && track_tag != AO_TAG_W'(x)) begin
            passed[x] <= 1'b1;
          end
        end
      end
    end

    always_comb begin
      fwd_ahead     = 0;
      fwd_unstarted = 0;
      bwd_ahead     = 0;
      bwd_unstarted = 0;
      others        = 0;
      for (int e = 0; e < AO_SLOTS; e++) begin
        if (track_state == SLOT_FWD && 3'(e) < g_engines.fwd_count
            && g_engines.fwd_served[e] == track_tag) begin
          fwd_ahead = e + 1;
        end
        if (track_state == SLOT_QUEUED && 3'(e) < u_dut.u_fwd_queue.fifo_count
            && u_dut.u_fwd_queue.fifo_mem[2'(u_dut.u_fwd_queue.fifo_read_ptr + 2'(e))]
            == track_tag) begin
          fwd_unstarted = e + 1;
          fwd_ahead     = int'(g_engines.fwd_count) + e + 1;
        end
        if (track_state == SLOT_BWD && 3'(e) < g_engines.bwd_count
            && g_engines.bwd_served[e] == track_tag) begin
          bwd_ahead = e + 1;
        end
        if (track_state == SLOT_READY && 3'(e) < u_dut.u_bwd_queue.fifo_count
            && u_dut.u_bwd_queue.fifo_mem[2'(u_dut.u_bwd_queue.fifo_read_ptr + 2'(e))]
            == track_tag) begin
          bwd_unstarted = e + 1;
          bwd_ahead     = int'(g_engines.bwd_count) + e + 1;
        end
        if (AO_TAG_W'(e) != track_tag && !passed[e]
            && !(lan_rat_valid && u_dut.offer_tag == AO_TAG_W'(e))) begin
          others = others + 1;
        end
      end

      fwd_left = fwd_unstarted + fwd_ahead * FWD_END
          - ((g_engines.fwd_count != '0) ? int'(fwd_oldest_age) : 0);
      bwd_left = bwd_unstarted + bwd_ahead * BWD_END
          - ((g_engines.bwd_count != '0) ? int'(bwd_oldest_age) : 0);
      if (track_state == SLOT_OFFER) offer_left = LANES - int'(offer_wait);
      else offer_left = (lan_rat_valid ? LANES - int'(offer_wait) : 1) + (others + 1) * LANES;

      case (track_state)
        SLOT_QUEUED, SLOT_FWD: time_left = fwd_left + SUM_MAX + OFFER_MAX + RATIO_MAX + BWD_MAX;
        SLOT_SUM: begin
          if (track_complete) time_left = offer_left + RATIO_MAX + BWD_MAX;
          else time_left = SUM_MAX - 1 - int'(sum_age) + OFFER_MAX + RATIO_MAX + BWD_MAX;
        end
        SLOT_OFFER: time_left = offer_left + RATIO_MAX + BWD_MAX;
        SLOT_RATIO: time_left = RATIO_MAX - int'(ratio_age[track_tag]) + BWD_MAX;
        default: time_left = bwd_left;
      endcase
    end

    // The slot of the tracked record is free again at most COMPLETE_BOUND
    // cycles after its accept.
    always_comb begin
      if (checking && track_live) begin
        assert (track_age <= AGE_W'(COMPLETE_BOUND - 1));
        if (!track_freed) assert (int'(track_age) + time_left <= COMPLETE_BOUND - 1);
      end
    end

    // Support for induction
    always_comb begin
      if (checking) begin
        for (int x = 0; x < AO_SLOTS; x++) begin
          if (ratio_busy[x]) assert (ratio_age[x] != '0 && ratio_age[x] <= AGE_W'(RATIO_LATENCY));
          for (int y = x + 1; y < AO_SLOTS; y++) begin
            if (ratio_busy[x] && ratio_busy[y]) assert (ratio_age[x] != ratio_age[y]);
          end
          if (passed[x]) begin
            assert (u_dut.slot_state[x] == SLOT_RATIO && ratio_age[x] <= wait_age);
          end
        end
        if (lan_rat_valid) assert (offer_wait < AGE_W'(LANES));
        if (track_live && !track_freed && track_state == SLOT_SUM && !track_complete) begin
          assert (sum_age <= AGE_W'(SUM_MAX - 2));
          assert (push_age[track_tag] > sum_age);
        end
        if (track_waiting) assert (int'(wait_age) + offer_left <= OFFER_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic [AO_SLOTS-1:0] other_busy;

  always_comb begin
    for (int s = 0; s < AO_SLOTS; s++) begin
      other_busy[s] = AO_TAG_W'(s) != track_tag && u_dut.slot_state[s] != SLOT_FREE;
    end
  end

  always_comb begin
    if (checking) begin
      cover (track_freed);
      cover (track_freed && other_busy != '0);
      cover (track_offer && other_busy != '0 && reads_out[~track_tag] != '0);
    end
  end

endmodule
