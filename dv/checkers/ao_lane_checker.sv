// =============================================================================
// ao_lane_checker.sv : lane handshakes, pushes and slot invariants
// =============================================================================
module ao_lane_checker #(
    parameter integer BANKS   = 16,
    parameter integer BANK_W  = 4,
    parameter integer BANK_AW = 10,
    parameter integer SENS    = 0,
    parameter integer REC_W   = 269,
    parameter integer STEPS_LSB = 10,
    parameter integer PLANE_W = 8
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
    input logic                      bwd_fifo_full
);

  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_RATIO = 3'd5;
  localparam int IMG_W = BANK_AW + 27;
  localparam int ACC_W = BANK_AW + 32;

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

endmodule

bind ao_lane ao_lane_checker #(
    .BANKS  (BANKS),
    .BANK_W (BANK_W),
    .BANK_AW(BANK_AW),
    .SENS   (SENS),
    .REC_W  (AO_REC_W),
    .STEPS_LSB(AO_REC_STEPS_LSB),
    .PLANE_W(AO_PLANE_W)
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
    .bwd_fifo_full  (u_inc.u_issue.iss_fifo_full)
);
