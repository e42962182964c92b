// =============================================================================
// ao_lane_checker.sv : lane handshakes, pushes and slot invariants
// =============================================================================
module ao_lane_checker #(
    parameter integer NX          = 32,
    parameter integer NY          = 32,
    parameter integer NZ          = 16,
    parameter integer BANKS       = 16,
    parameter integer BANK_W      = 4,
    parameter integer BANK_AW     = 10,
    parameter integer SENS        = 0,
    parameter integer REC_W       = 317,
    parameter integer STEPS_LSB   = 10,
    parameter integer PLANE_W     = 8,
    // Largest supported values, so the bounds below hold for every build
    parameter integer LANES       = 4,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer RAM_LATENCY = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctl_rec_valid,
    input logic                      lan_rec_ready,
    input logic [         REC_W-1:0] ctl_rec,
    input logic                      lan_idle,
    input logic [               3:0] lan_img_valid,
    input logic [      4*BANK_W-1:0] lan_img_bank,
    input logic [4*(BANK_AW+27)-1:0] lan_img_entry,
    input logic [         BANKS-1:0] arb_img_full,
    input logic [               3:0] ret_valid,
    input logic [          4*43-1:0] ret_entry,
    input logic                      lan_rat_valid,
    input logic                      rat_grant,
    input logic [             114:0] lan_rat_entry,
    input logic                      rat_ret_valid,
    input logic [               1:0] rat_ret_tag,
    input logic [               3:0] lan_acc_valid,
    input logic [      4*BANK_W-1:0] lan_acc_bank,
    input logic [4*(BANK_AW+32)-1:0] lan_acc_entry,
    input logic [         BANKS-1:0] arb_acc_full,
    input logic [               2:0] slot_state_0,
    input logic [               2:0] slot_state_1,
    input logic [               2:0] slot_state_2,
    input logic [               2:0] slot_state_3,
    input logic [              10:0] out_count_0,
    input logic [              10:0] out_count_1,
    input logic [              10:0] out_count_2,
    input logic [              10:0] out_count_3,
    input logic                      fwd_busy,
    input logic                      bwd_stp_busy,
    input logic                      bwd_empty,
    input logic                      fwd_queue_push,
    input logic                      fwd_queue_pop,
    input logic                      fwd_queue_full,
    input logic                      fwd_queue_empty,
    input logic                      bwd_queue_push,
    input logic                      bwd_queue_pop,
    input logic                      bwd_queue_full,
    input logic                      bwd_queue_empty,
    input logic                      bwd_fifo_push,
    input logic                      bwd_fifo_full,
    input logic [               1:0] alloc_tag,
    input logic                      fwd_start,
    input logic [               1:0] fwd_queue_head,
    input logic                      fwd_done_valid,
    input logic                      fwd_done_last,
    input logic [               1:0] fwd_done_tag,
    input logic                      bwd_start,
    input logic [               1:0] bwd_queue_head,
    input logic                      bwd_done_valid,
    input logic                      bwd_done_last,
    input logic [               1:0] bwd_done_tag
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_QUEUED = 3'd1;
  localparam logic [2:0] SLOT_RATIO = 3'd5;
  localparam logic [2:0] SLOT_READY = 3'd6;
  localparam int IMG_W = BANK_AW + 27;
  localparam int ACC_W = BANK_AW + 32;

  // Sens scale: three multiply stages, the normalize and the output register
  localparam int SCALE_LATENCY = 4 + AO_FNORM_LATENCY;

  logic [ 2:0] slot_state[4];
  logic [10:0] out_count [4];

  assign slot_state = '{slot_state_0, slot_state_1, slot_state_2, slot_state_3};
  assign out_count  = '{out_count_0, out_count_1, out_count_2, out_count_3};

  wire all_free = (slot_state_0 == SLOT_FREE) && (slot_state_1 == SLOT_FREE) &&
      (slot_state_2 == SLOT_FREE) && (slot_state_3 == SLOT_FREE);
  wire any_free = (slot_state_0 == SLOT_FREE) || (slot_state_1 == SLOT_FREE) ||
      (slot_state_2 == SLOT_FREE) || (slot_state_3 == SLOT_FREE);

  // ---------------------------------------------------------------------------
  // Record handshake
  // ---------------------------------------------------------------------------
  a_ready_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lan_rec_ready |-> any_free);

  a_record_has_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_rec_valid && lan_rec_ready |->
                   ctl_rec[STEPS_LSB+:PLANE_W] != '0);

  a_idle_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lan_idle |-> all_free && !fwd_busy && !bwd_stp_busy && bwd_empty);

  // ---------------------------------------------------------------------------
  // Ratio handshake
  // ---------------------------------------------------------------------------
  a_ratio_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lan_rat_valid && !rat_grant |=> lan_rat_valid && $stable(
      lan_rat_entry
  ));

  a_grant_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) rat_grant |-> lan_rat_valid);

  if (SENS == 0) begin : g_recon
    a_return_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rat_ret_valid |-> slot_state[rat_ret_tag] == SLOT_RATIO);
  end else begin : g_sens
    a_no_ratio_in_sens :
    assert property (@(posedge clk) disable iff (!rst_n) !lan_rat_valid);
  end

  // ---------------------------------------------------------------------------
  // Order queues
  // ---------------------------------------------------------------------------
  a_fwd_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_queue_push |-> !fwd_queue_full);

  a_fwd_queue_data :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_queue_pop |-> !fwd_queue_empty);

  a_bwd_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_queue_push |-> !bwd_queue_full);

  a_bwd_queue_data :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_queue_pop |-> !bwd_queue_empty);

  a_bwd_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_fifo_push |-> !bwd_fifo_full);

  // ---------------------------------------------------------------------------
  // Pushes and returns per port
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < 4; port++) begin : g_port
    wire [BANK_W-1:0] img_bank = lan_img_bank[port*BANK_W+:BANK_W];
    wire [BANK_W-1:0] acc_bank = lan_acc_bank[port*BANK_W+:BANK_W];
    wire [24:0] img_weight = lan_img_entry[port*IMG_W+BANK_AW+:25];
    wire [31:0] acc_inc = lan_acc_entry[port*ACC_W+BANK_AW+:32];
    wire [1:0] ret_tag = ret_entry[port*43+25+:2];

    a_img_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lan_img_valid[port] |-> !arb_img_full[img_bank]);

    a_acc_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lan_acc_valid[port] |-> !arb_acc_full[acc_bank]);

    a_img_weight_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lan_img_valid[port] |-> img_weight != 25'd0 && img_weight <= 25'h100_0000);

    a_acc_inc_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) lan_acc_valid[port] |-> acc_inc != 32'd0);

    if (SENS == 0) begin : g_return
      a_return_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ret_valid[port] |-> out_count[ret_tag] != 11'd0);
    end

    for (genvar other = port + 1; other < 4; other++) begin : g_pair
      a_img_one_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lan_img_valid[port] && lan_img_valid[other] |->
                       img_bank != lan_img_bank[other*BANK_W+:BANK_W]);

      a_acc_one_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lan_acc_valid[port] && lan_acc_valid[other] |->
                       acc_bank != lan_acc_bank[other*BANK_W+:BANK_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Life of each slot
  // ---------------------------------------------------------------------------
  // Every event of a record is counted from its accept. The event and the
  // state it must find are registered together and compared a cycle later.
  localparam int SLOTS = 4;

  wire  [      1:0] img_tag = lan_img_entry[BANK_AW+25+:2];
  wire  [      1:0] rat_tag = lan_rat_entry[1:0];

  logic [SLOTS-1:0] live;
  logic [      1:0] fwd_starts                             [SLOTS];
  logic [SLOTS-1:0] fwd_ended;
  logic [      1:0] ratio_grants                           [SLOTS];
  logic [      1:0] ratio_returns                          [SLOTS];
  logic [      1:0] bwd_starts                             [SLOTS];
  logic [SLOTS-1:0] bwd_ended;
  logic [     10:0] reads_out                              [SLOTS];

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    wire accept_here = ctl_rec_valid && lan_rec_ready && alloc_tag == 2'(s);
    wire fwd_start_here = fwd_start && fwd_queue_head == 2'(s);
    wire img_push_here = lan_img_valid != '0 && img_tag == 2'(s);
    wire fwd_end_here = fwd_done_valid && fwd_done_last && fwd_done_tag == 2'(s);
    wire offer_here = lan_rat_valid && rat_tag == 2'(s);
    wire grant_here = rat_grant && offer_here;
    wire ratio_return_here = rat_ret_valid && rat_ret_tag == 2'(s);
    wire bwd_start_here = bwd_start && bwd_queue_head == 2'(s);
    wire bwd_end_here = bwd_done_valid && bwd_done_last && bwd_done_tag == 2'(s);
    wire freed_here = live[s] && slot_state[s] == SLOT_FREE;
    wire [2:0] pushed = 3'(lan_img_valid[0]) + 3'(lan_img_valid[1])
        + 3'(lan_img_valid[2]) + 3'(lan_img_valid[3]);
    logic [2:0] returned;

    always_comb begin
      returned = '0;
      for (int p = 0; p < 4; p++) begin
        if (ret_valid[p] && ret_entry[p*43+25+:2] == 2'(s)) returned = returned + 1'b1;
      end
    end

    logic accept_q;
    logic accept_free_q;
    logic fwd_start_q;
    logic fwd_start_ok_q;
    logic img_push_q;
    logic img_push_ok_q;
    logic fwd_end_q;
    logic fwd_end_ok_q;
    logic offer_q;
    logic offer_ok_q;
    logic bwd_start_q;
    logic bwd_start_ok_q;
    logic bwd_end_q;
    logic bwd_end_ok_q;
    logic freed_q;
    logic freed_ok_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live[s]          <= 1'b0;
        fwd_starts[s]    <= '0;
        fwd_ended[s]     <= 1'b0;
        ratio_grants[s]  <= '0;
        ratio_returns[s] <= '0;
        bwd_starts[s]    <= '0;
        bwd_ended[s]     <= 1'b0;
        reads_out[s]     <= '0;
        accept_q         <= 1'b0;
        fwd_start_q      <= 1'b0;
        img_push_q       <= 1'b0;
        fwd_end_q        <= 1'b0;
        offer_q          <= 1'b0;
        bwd_start_q      <= 1'b0;
        bwd_end_q        <= 1'b0;
        freed_q          <= 1'b0;
      end else begin
        // Events checked against the state they find
        accept_q <= accept_here;
        accept_free_q <= !live[s] || freed_here;
        fwd_start_q <= live[s] && !freed_here && fwd_start_here;
        fwd_start_ok_q <= fwd_starts[s] == '0;
        img_push_q <= live[s] && !freed_here && img_push_here;
        img_push_ok_q <= fwd_starts[s] == 2'd1 && !fwd_ended[s];
        fwd_end_q <= live[s] && !freed_here && fwd_end_here;
        fwd_end_ok_q <= fwd_starts[s] == 2'd1 && !fwd_ended[s];
        offer_q <= live[s] && !freed_here && offer_here;
        offer_ok_q <= fwd_ended[s] && reads_out[s] == '0 && ratio_grants[s] == '0;
        bwd_start_q <= live[s] && !freed_here && bwd_start_here;
        bwd_start_ok_q <= bwd_starts[s] == '0 && (SENS != 0 || ratio_returns[s] == 2'd1);
        bwd_end_q <= live[s] && !freed_here && bwd_end_here;
        bwd_end_ok_q <= bwd_starts[s] == 2'd1 && !bwd_ended[s];
        freed_q <= freed_here;
        freed_ok_q     <= bwd_starts[s] == 2'd1 && bwd_ended[s] && (SENS != 0 ||
            (fwd_starts[s] == 2'd1 && fwd_ended[s] &&
             ratio_grants[s] == 2'd1 && ratio_returns[s] == 2'd1));

        // Reads outstanding, whatever the slot state
        reads_out[s] <= reads_out[s] - 11'(returned) + ((img_tag == 2'(s)) ? 11'(pushed) : '0);

        // Counts since the accept
        if (accept_here) begin
          live[s]          <= 1'b1;
          fwd_starts[s]    <= '0;
          fwd_ended[s]     <= 1'b0;
          ratio_grants[s]  <= '0;
          ratio_returns[s] <= '0;
          bwd_starts[s]    <= '0;
          bwd_ended[s]     <= 1'b0;
        end else if (freed_here) begin
          live[s] <= 1'b0;
        end else if (live[s]) begin
          if (fwd_start_here && fwd_starts[s] != '1) fwd_starts[s] <= fwd_starts[s] + 1'b1;
          if (fwd_end_here) fwd_ended[s] <= 1'b1;
          if (grant_here && ratio_grants[s] != '1) ratio_grants[s] <= ratio_grants[s] + 1'b1;
          if (ratio_return_here && ratio_returns[s] != '1) begin
            ratio_returns[s] <= ratio_returns[s] + 1'b1;
          end
          if (bwd_start_here && bwd_starts[s] != '1) bwd_starts[s] <= bwd_starts[s] + 1'b1;
          if (bwd_end_here) bwd_ended[s] <= 1'b1;
        end
      end
    end

    a_slot_owned_once :
    assert property (@(posedge clk) disable iff (!rst_n) accept_q |-> accept_free_q);

    a_forward_once :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_start_q |-> fwd_start_ok_q);

    a_read_in_forward :
    assert property (@(posedge clk) disable iff (!rst_n) img_push_q |-> img_push_ok_q);

    a_forward_ends_once :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_end_q |-> fwd_end_ok_q);

    a_ratio_after_forward :
    assert property (@(posedge clk) disable iff (!rst_n) offer_q |-> offer_ok_q);

    a_backward_once :
    assert property (@(posedge clk) disable iff (!rst_n) bwd_start_q |-> bwd_start_ok_q);

    a_backward_ends_once :
    assert property (@(posedge clk) disable iff (!rst_n) bwd_end_q |-> bwd_end_ok_q);

    a_free_after_passes :
    assert property (@(posedge clk) disable iff (!rst_n) freed_q |-> freed_ok_q);

    if (SENS != 0) begin : g_sens_scale
      a_scale_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept_here |-> ##SCALE_LATENCY slot_state[s] == SLOT_QUEUED
                          ##1 slot_state[s] == SLOT_READY);
    end
  end

  // ---------------------------------------------------------------------------
  // Pass service order
  // ---------------------------------------------------------------------------
  // Each pass serves its records in start order. Image reads and done flags
  // belong to the oldest record in service, and the last done flag ends it.
  logic [1:0] fwd_served                                   [SLOTS];
  logic [1:0] bwd_served                                   [SLOTS];
  logic [2:0] fwd_in_service;
  logic [2:0] bwd_in_service;
  logic       read_push_q;
  logic       read_push_ok_q;
  logic       fwd_done_q;
  logic       fwd_done_ok_q;
  logic       bwd_done_q;
  logic       bwd_done_ok_q;

  wire        fwd_finish = fwd_done_valid && fwd_done_last;
  wire        bwd_finish = bwd_done_valid && bwd_done_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_in_service <= '0;
      bwd_in_service <= '0;
      read_push_q    <= 1'b0;
      fwd_done_q     <= 1'b0;
      bwd_done_q     <= 1'b0;
    end else begin
      fwd_in_service <= fwd_in_service + 3'(fwd_start) - 3'(fwd_finish && fwd_in_service != '0);
      bwd_in_service <= bwd_in_service + 3'(bwd_start) - 3'(bwd_finish && bwd_in_service != '0);
      read_push_q    <= lan_img_valid != '0;
      read_push_ok_q <= fwd_in_service != '0 && img_tag == fwd_served[0];
      fwd_done_q     <= fwd_done_valid;
      fwd_done_ok_q  <= fwd_in_service != '0 && fwd_done_tag == fwd_served[0];
      bwd_done_q     <= bwd_done_valid;
      bwd_done_ok_q  <= bwd_in_service != '0 && bwd_done_tag == bwd_served[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e + 1 < SLOTS; e++) begin
      if (fwd_finish) fwd_served[e] <= fwd_served[e+1];
      if (bwd_finish) bwd_served[e] <= bwd_served[e+1];
    end
    if (fwd_start && int'(fwd_in_service) - int'(fwd_finish) < SLOTS) begin
      fwd_served[2'(fwd_in_service-3'(fwd_finish))] <= fwd_queue_head;
    end
    if (bwd_start && int'(bwd_in_service) - int'(bwd_finish) < SLOTS) begin
      bwd_served[2'(bwd_in_service-3'(bwd_finish))] <= bwd_queue_head;
    end
  end

  a_service_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fwd_in_service) <= SLOTS && int'(bwd_in_service) <= SLOTS);

  a_read_oldest_record :
  assert property (@(posedge clk) disable iff (!rst_n) read_push_q |-> read_push_ok_q);

  a_forward_done_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done_q |-> fwd_done_ok_q);

  a_backward_done_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_done_q |-> bwd_done_ok_q);

  // ---------------------------------------------------------------------------
  // Completion bound
  // ---------------------------------------------------------------------------
  // The neighbours keep the bounds that their proofs give, and every accepted
  // record frees its slot within COMPLETE_BOUND cycles of its accept.
  localparam int CLASS_BANKS = BANKS / 4;
  localparam int HEAD_WAIT = LANES + CLASS_BANKS - 1
      + (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2;
  localparam int STEPS_MAX = (NX > NY) ? ((NX > NZ) ? NX : NZ) : ((NY > NZ) ? NY : NZ);
  localparam int STEP_TIME = 4 * (HEAD_WAIT + 1);
  localparam int FWD_PIPE = AO_STEP_LATENCY;
  localparam int BWD_PIPE = AO_STEP_LATENCY + AO_INC_LATENCY;
  localparam int FWD_END = FWD_PIPE + 2 + STEPS_MAX * (STEP_TIME + 1);
  localparam int BWD_END = BWD_PIPE + 2 + STEPS_MAX * (STEP_TIME + 1);
  localparam int READ_BOUND = QUEUE_DEPTH * HEAD_WAIT + RAM_LATENCY + 2;
  localparam int SUM_LATENCY = AO_FSUM_LATENCY;
  localparam int RATIO_LATENCY = 8 + AO_FNORM_LATENCY + 2 * AO_FMUL_LATENCY + AO_RECIP_LATENCY;
  localparam int COMPLETE_BOUND = SLOTS * (FWD_END + 1) + READ_BOUND + SUM_LATENCY
      + (SLOTS * LANES + 1) + (RATIO_LATENCY + 1) + SLOTS * (BWD_END + 1);
  localparam int AGE_W = $clog2(COMPLETE_BOUND + 2);

  logic [AGE_W-1:0] img_full_run[BANKS];
  logic [AGE_W-1:0] acc_full_run[BANKS];
  logic [AGE_W-1:0] fwd_oldest_age;
  logic [AGE_W-1:0] bwd_oldest_age;
  logic [AGE_W-1:0] offer_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        img_full_run[b] <= '0;
        acc_full_run[b] <= '0;
      end
      fwd_oldest_age <= '0;
      bwd_oldest_age <= '0;
      offer_wait     <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        img_full_run[b] <= arb_img_full[b] ? img_full_run[b] + 1'b1 : '0;
        acc_full_run[b] <= arb_acc_full[b] ? acc_full_run[b] + 1'b1 : '0;
      end
      fwd_oldest_age <= (fwd_in_service == '0 || fwd_finish) ? '0 : fwd_oldest_age + 1'b1;
      bwd_oldest_age <= (bwd_in_service == '0 || bwd_finish) ? '0 : bwd_oldest_age + 1'b1;
      offer_wait     <= (lan_rat_valid && !rat_grant) ? offer_wait + 1'b1 : '0;
    end
  end

  // Bounds kept by the neighbours
  for (genvar b = 0; b < BANKS; b++) begin : g_full
    // The sens build has no image arbiter and ties its full flags high
    if (SENS == 0) begin : g_image
      a_img_full_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_img_full[b] |-> img_full_run[b] < AGE_W'(HEAD_WAIT));
    end

    a_acc_full_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_acc_full[b] |-> acc_full_run[b] < AGE_W'(HEAD_WAIT));
  end

  a_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      lan_rat_valid && offer_wait >= AGE_W'(LANES - 1) |-> rat_grant);

  // Bounds kept by the passes
  a_forward_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_in_service == '0 && !fwd_queue_empty |-> fwd_start);

  a_backward_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_in_service == '0 && !bwd_queue_empty |-> bwd_start);

  a_forward_oldest_age :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_oldest_age < AGE_W'(FWD_END));

  a_backward_oldest_age :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_oldest_age < AGE_W'(BWD_END));

  // Read returns, ratio latency and completion per slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_age
    logic [AGE_W-1:0] push_age;
    logic [AGE_W-1:0] ratio_age;
    logic             ratio_busy;
    logic [AGE_W-1:0] record_age;

    wire              push_here = lan_img_valid != '0 && img_tag == 2'(s);
    wire              grant_here = rat_grant && lan_rat_valid && rat_tag == 2'(s);
    wire              return_here = rat_ret_valid && rat_ret_tag == 2'(s);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_age   <= '1;
        ratio_age  <= '0;
        ratio_busy <= 1'b0;
        record_age <= '0;
      end else begin
        if (push_here) push_age <= AGE_W'(1);
        else if (push_age != '1) push_age <= push_age + 1'b1;
        if (grant_here) begin
          ratio_busy <= 1'b1;
          ratio_age  <= AGE_W'(1);
        end else if (return_here) begin
          ratio_busy <= 1'b0;
          ratio_age  <= '0;
        end else if (ratio_busy) begin
          ratio_age <= ratio_age + 1'b1;
        end
        if (ctl_rec_valid && lan_rec_ready && alloc_tag == 2'(s)) record_age <= '0;
        else if (live[s] && slot_state[s] != SLOT_FREE) record_age <= record_age + 1'b1;
      end
    end

    if (SENS == 0) begin : g_recon
      a_read_return_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          push_age > AGE_W'(READ_BOUND) |-> reads_out[s] == '0);

      a_ratio_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          return_here == (ratio_busy && ratio_age == AGE_W'(RATIO_LATENCY)));
    end

    a_complete_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        live[s] |-> record_age < AGE_W'(COMPLETE_BOUND));
  end

endmodule

bind ao_lane ao_lane_checker #(
    .NX       (NX),
    .NY       (NY),
    .NZ       (NZ),
    .BANKS    (BANKS),
    .BANK_W   (BANK_W),
    .BANK_AW  (BANK_AW),
    .SENS     (SENS),
    .REC_W    (AO_REC_W),
    .STEPS_LSB(AO_REC_STEPS_LSB),
    .PLANE_W  (AO_PLANE_W)
) u_lane_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rec_valid  (ctl_rec_valid),
    .lan_rec_ready  (lan_rec_ready),
    .ctl_rec        (ctl_rec),
    .lan_idle       (lan_idle),
    .lan_img_valid  (lan_img_valid),
    .lan_img_bank   (lan_img_bank),
    .lan_img_entry  (lan_img_entry),
    .arb_img_full   (arb_img_full),
    .ret_valid      (ret_valid),
    .ret_entry      (ret_entry),
    .lan_rat_valid  (lan_rat_valid),
    .rat_grant      (rat_grant),
    .lan_rat_entry  (lan_rat_entry),
    .rat_ret_valid  (rat_ret_valid),
    .rat_ret_tag    (rat_ret_tag),
    .lan_acc_valid  (lan_acc_valid),
    .lan_acc_bank   (lan_acc_bank),
    .lan_acc_entry  (lan_acc_entry),
    .arb_acc_full   (arb_acc_full),
    .slot_state_0   (slot_state[0]),
    .slot_state_1   (slot_state[1]),
    .slot_state_2   (slot_state[2]),
    .slot_state_3   (slot_state[3]),
    .out_count_0    (fwd_outstanding[0*OUT_W+:OUT_W]),
    .out_count_1    (fwd_outstanding[1*OUT_W+:OUT_W]),
    .out_count_2    (fwd_outstanding[2*OUT_W+:OUT_W]),
    .out_count_3    (fwd_outstanding[3*OUT_W+:OUT_W]),
    .fwd_busy       (fwd_busy),
    .bwd_stp_busy   (bwd_stp_busy),
    .bwd_empty      (bwd_empty),
    .fwd_queue_push (fwd_queue_push),
    .fwd_queue_pop  (fwd_queue_pop),
    .fwd_queue_full (fwd_queue_full),
    .fwd_queue_empty(fwd_queue_empty),
    .bwd_queue_push (bwd_queue_push),
    .bwd_queue_pop  (bwd_queue_pop),
    .bwd_queue_full (bwd_queue_full),
    .bwd_queue_empty(bwd_queue_empty),
    .bwd_fifo_push  (u_inc.u_issue.iss_in_valid),
    .bwd_fifo_full  (u_inc.u_issue.iss_fifo_full),
    .alloc_tag      (alloc_tag),
    .fwd_start      (fwd_start),
    .fwd_queue_head (fwd_queue_head),
    .fwd_done_valid (fwd_done_valid),
    .fwd_done_last  (fwd_done_last),
    .fwd_done_tag   (fwd_done_tag),
    .bwd_start      (bwd_start),
    .bwd_queue_head (bwd_queue_head),
    .bwd_done_valid (bwd_done_valid),
    .bwd_done_last  (bwd_done_last),
    .bwd_done_tag   (bwd_done_tag)
);
