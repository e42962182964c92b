// =============================================================================
// ao_lane.v : ray lane with event slots and both passes
// =============================================================================
module ao_lane #(
    parameter integer NX      = 32,
    parameter integer NY      = 32,
    parameter integer NZ      = 16,
    parameter integer BANKS   = 16,
    parameter integer SENS    = 0,
    parameter integer BANK_W  = $clog2(BANKS),
    parameter integer BANK_AW = $clog2(NX * NY * NZ / BANKS)
) (
    clk,
    rst_n,
    ctl_rec_valid,
    ctl_rec,
    lan_rec_ready,
    lan_idle,
    lan_img_valid,
    lan_img_bank,
    lan_img_entry,
    arb_img_full,
    ret_valid,
    ret_entry,
    lan_rat_valid,
    rat_grant,
    lan_rat_entry,
    rat_ret_valid,
    rat_ret_entry,
    lan_acc_valid,
    lan_acc_bank,
    lan_acc_entry,
    arb_acc_full,
    reg_tbl_wr,
    reg_tbl_sel,
    reg_tbl_addr,
    reg_tbl_data,
    reg_tof_en,
    reg_acc_frac
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_rec_valid;
  input wire [AO_REC_W-1:0] ctl_rec;
  output reg lan_rec_ready;
  output reg lan_idle;
  output wire [AO_PORTS-1:0] lan_img_valid;
  output wire [AO_PORTS*BANK_W-1:0] lan_img_bank;
  output wire [AO_PORTS*(BANK_AW+AO_WEIGHT_W+AO_TAG_W)-1:0] lan_img_entry;
  input wire [BANKS-1:0] arb_img_full;
  input wire [AO_PORTS-1:0] ret_valid;
  input wire [AO_PORTS*(AO_WEIGHT_W+AO_TAG_W+AO_VOXEL_W)-1:0] ret_entry;
  output wire lan_rat_valid;
  input wire rat_grant;
  output wire [AO_TAG_W+AO_FSUM_W+AO_MULT_W+AO_ADD_W+AO_LEN_W-1:0] lan_rat_entry;
  input wire rat_ret_valid;
  input wire [AO_TAG_W+AO_MANT_W+AO_SHIFT_W-1:0] rat_ret_entry;
  output wire [AO_PORTS-1:0] lan_acc_valid;
  output wire [AO_PORTS*BANK_W-1:0] lan_acc_bank;
  output wire [AO_PORTS*(BANK_AW+AO_ACC_W)-1:0] lan_acc_entry;
  input wire [BANKS-1:0] arb_acc_full;
  input wire reg_tbl_wr;
  input wire [1:0] reg_tbl_sel;
  input wire [9:0] reg_tbl_addr;
  input wire [31:0] reg_tbl_data;
  input wire reg_tof_en;
  input wire [5:0] reg_acc_frac;

  // -----------------------------------------------------------------------------
  // Constants
  // -----------------------------------------------------------------------------
  localparam integer SLOTS = AO_SLOTS;
  localparam integer CORNERS = AO_PORTS;
  localparam integer IMG_ENTRY_W = BANK_AW + AO_WEIGHT_W + AO_TAG_W;
  localparam integer RAT_W = AO_TAG_W + AO_FSUM_W + AO_MULT_W + AO_ADD_W + AO_LEN_W;
  localparam integer FACTOR_W = AO_MULT_W + AO_ADD_W + AO_LEN_W;
  localparam integer OUT_W = 11;
  localparam integer TOF_IDX_W = 7;

  localparam integer FWD_DEPTH = AO_FWD_STEP_DEPTH;
  localparam integer BWD_DEPTH = AO_BWD_STEP_DEPTH;

  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_QUEUED = 3'd1;
  localparam [2:0] SLOT_FWD = 3'd2;
  localparam [2:0] SLOT_SUM = 3'd3;
  localparam [2:0] SLOT_OFFER = 3'd4;
  localparam [2:0] SLOT_RATIO = 3'd5;
  localparam [2:0] SLOT_READY = 3'd6;
  localparam [2:0] SLOT_BWD = 3'd7;

  integer                  slot;

  // -----------------------------------------------------------------------------
  // Slot storage
  // -----------------------------------------------------------------------------
  reg     [           2:0] slot_state     [0:SLOTS-1];
  reg     [           2:0] slot_state_next[0:SLOTS-1];
  reg     [  AO_REC_W-1:0] slot_rec       [0:SLOTS-1];
  reg     [ AO_MANT_W-1:0] slot_mant      [0:SLOTS-1];
  reg     [AO_SHIFT_W-1:0] slot_shift     [0:SLOTS-1];
  reg     [     SLOTS-1:0] slot_free;
  reg     [     SLOTS-1:0] slot_free_next;
  reg     [  AO_TAG_W-1:0] alloc_tag;

  always @(*) begin
    alloc_tag = {AO_TAG_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      slot_free[slot] = (slot_state[slot] == SLOT_FREE);
      if (slot_free[slot]) begin
        alloc_tag = slot[AO_TAG_W-1:0];
      end
    end
  end

  wire accept = ctl_rec_valid && lan_rec_ready;

  always @(posedge clk) begin
    if (accept) begin
      slot_rec[alloc_tag] <= ctl_rec;
    end
  end

  // -----------------------------------------------------------------------------
  // Pass order queues
  // -----------------------------------------------------------------------------
  wire                fwd_queue_push;
  wire                fwd_queue_pop;
  wire [AO_TAG_W-1:0] fwd_queue_head;
  wire                fwd_queue_empty;
  wire                fwd_queue_full;
  wire                bwd_queue_push;
  wire [AO_TAG_W-1:0] bwd_queue_data;
  wire                bwd_queue_pop;
  wire [AO_TAG_W-1:0] bwd_queue_head;
  wire                bwd_queue_empty;
  wire                bwd_queue_full;

  assign fwd_queue_push = accept && (SENS == 0);

  ao_lane_fifo #(
      .WIDTH(AO_TAG_W),
      .DEPTH(SLOTS)
  ) u_fwd_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (fwd_queue_push),
      .fifo_push_data(alloc_tag),
      .fifo_pop      (fwd_queue_pop),
      .fifo_head     (fwd_queue_head),
      .fifo_empty    (fwd_queue_empty),
      .fifo_full     (fwd_queue_full)
  );

  ao_lane_fifo #(
      .WIDTH(AO_TAG_W),
      .DEPTH(SLOTS)
  ) u_bwd_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (bwd_queue_push),
      .fifo_push_data(bwd_queue_data),
      .fifo_pop      (bwd_queue_pop),
      .fifo_head     (bwd_queue_head),
      .fifo_empty    (bwd_queue_empty),
      .fifo_full     (bwd_queue_full)
  );

  // -----------------------------------------------------------------------------
  // TOF table
  // -----------------------------------------------------------------------------
  wire                        tof_write = reg_tbl_wr && (reg_tbl_sel == AO_TBL_TOF);
  wire [     2*TOF_IDX_W-1:0] tof_index;
  wire [2*AO_TOF_VALUE_W-1:0] tof_value;
  wire [2*AO_TOF_VALUE_W-1:0] tof_next;
  wire                        tof_enable = reg_tof_en && (SENS == 0);

  ao_tof_table #(
      .PORTS  (2),
      .ENTRIES(AO_TOF_ENTRIES),
      .VALUE_W(AO_TOF_VALUE_W)
  ) u_tof_table (
      .clk         (clk),
      .tof_wr_en   (tof_write),
      .tof_wr_index(reg_tbl_addr[TOF_IDX_W-1:0]),
      .tof_wr_data (reg_tbl_data[AO_TOF_VALUE_W-1:0]),
      .tof_rd_index(tof_index),
      .tof_rd_value(tof_value),
      .tof_rd_next (tof_next)
  );

  // -----------------------------------------------------------------------------
  // Forward pass
  // -----------------------------------------------------------------------------
  wire                      fwd_start;
  wire                      fwd_busy;
  wire                      fwd_done_valid;
  wire [      AO_TAG_W-1:0] fwd_done_tag;
  wire                      fwd_done_last;
  wire                      offer_valid;
  wire [      AO_TAG_W-1:0] offer_tag;
  wire                      offer_load;
  wire [      AO_TAG_W-1:0] offer_pick;
  wire [   SLOTS*OUT_W-1:0] fwd_outstanding;
  wire [         SLOTS-1:0] slot_summing;
  wire [SLOTS*FACTOR_W-1:0] slot_factors;
  wire                      scale_write;
  wire [      AO_TAG_W-1:0] scale_write_tag;
  wire [     AO_MANT_W-1:0] scale_write_mant;
  wire [    AO_SHIFT_W-1:0] scale_write_shift;

  genvar factor_slot;
  generate
    for (factor_slot = 0; factor_slot < SLOTS; factor_slot = factor_slot + 1) begin : g_factors
      assign slot_summing[factor_slot] = (slot_state[factor_slot] == SLOT_SUM);
      assign slot_factors[factor_slot*FACTOR_W+:FACTOR_W] =
          slot_rec[factor_slot][AO_REC_MULT_LSB+:FACTOR_W];
    end
  endgenerate

  generate
    if (SENS == 0) begin : g_fwd
      wire                            stp_ready;
      wire                            stp_issue;
      wire                            stp_out_valid;
      wire [            AO_TAG_W-1:0] stp_out_tag;
      wire                            stp_out_last;
      wire [            AO_PORTS-1:0] stp_out_mask;
      wire [     AO_PORTS*BANK_W-1:0] stp_out_bank;
      wire [    AO_PORTS*BANK_AW-1:0] stp_out_addr;
      wire [AO_PORTS*AO_WEIGHT_W-1:0] stp_out_weight;
      wire                            iss_room;
      wire                            iss_empty;
      wire [     AO_PORTS*BANK_W-1:0] iss_push_bank;
      wire [    AO_PORTS*BANK_AW-1:0] iss_push_addr;
      wire [AO_PORTS*AO_WEIGHT_W-1:0] iss_push_weight;
      wire                            stp_busy;
      wire [            AO_PORTS-1:0] fwd_push_valid;
      wire [            AO_TAG_W-1:0] fwd_push_tag;

      assign fwd_start     = stp_ready && !fwd_queue_empty;
      assign fwd_queue_pop = fwd_start;

      ao_stepper #(
          .NX     (NX),
          .NY     (NY),
          .NZ     (NZ),
          .BANKS  (BANKS),
          .BANK_W (BANK_W),
          .BANK_AW(BANK_AW)
      ) u_stepper (
          .clk           (clk),
          .rst_n         (rst_n),
          .stp_start     (fwd_start),
          .stp_rec       (slot_rec[fwd_queue_head]),
          .stp_tag       (fwd_queue_head),
          .stp_go        (iss_room),
          .stp_tof_en    (tof_enable),
          .stp_ready     (stp_ready),
          .stp_issue     (stp_issue),
          .stp_busy      (stp_busy),
          .stp_tof_index (tof_index[0+:TOF_IDX_W]),
          .stp_tof_value (tof_value[0+:AO_TOF_VALUE_W]),
          .stp_tof_next  (tof_next[0+:AO_TOF_VALUE_W]),
          .stp_out_valid (stp_out_valid),
          .stp_out_tag   (stp_out_tag),
          .stp_out_last  (stp_out_last),
          .stp_out_mask  (stp_out_mask),
          .stp_out_bank  (stp_out_bank),
          .stp_out_addr  (stp_out_addr),
          .stp_out_weight(stp_out_weight)
      );

      ao_lane_issue #(
          .BANKS  (BANKS),
          .BANK_W (BANK_W),
          .BANK_AW(BANK_AW),
          .DATA_W (AO_WEIGHT_W),
          .DEPTH  (FWD_DEPTH)
      ) u_issue (
          .clk           (clk),
          .rst_n         (rst_n),
          .iss_reserve   (stp_issue),
          .iss_room      (iss_room),
          .iss_in_valid  (stp_out_valid),
          .iss_in_tag    (stp_out_tag),
          .iss_in_last   (stp_out_last),
          .iss_in_mask   (stp_out_mask),
          .iss_in_bank   (stp_out_bank),
          .iss_in_addr   (stp_out_addr),
          .iss_in_data   (stp_out_weight),
          .iss_full      (arb_img_full),
          .iss_push_valid(fwd_push_valid),
          .iss_push_bank (iss_push_bank),
          .iss_push_addr (iss_push_addr),
          .iss_push_data (iss_push_weight),
          .iss_push_tag  (fwd_push_tag),
          .iss_done_valid(fwd_done_valid),
          .iss_done_tag  (fwd_done_tag),
          .iss_done_last (fwd_done_last),
          .iss_empty     (iss_empty)
      );

      assign fwd_busy      = stp_busy || !iss_empty;
      assign lan_img_valid = fwd_push_valid;
      assign lan_img_bank  = iss_push_bank;

      genvar push_corner;
      for (
          push_corner = 0; push_corner < CORNERS; push_corner = push_corner + 1
      ) begin : g_img_entry
        assign lan_img_entry[push_corner*IMG_ENTRY_W+:IMG_ENTRY_W] = {
          fwd_push_tag,
          iss_push_weight[push_corner*AO_WEIGHT_W+:AO_WEIGHT_W],
          iss_push_addr[push_corner*BANK_AW+:BANK_AW]
        };
      end

      // ---------------------------------------------------------------------------
      // Forward sums and ratio request
      // ---------------------------------------------------------------------------
      ao_lane_fsum #(
          .SLOTS(SLOTS),
          .OUT_W(OUT_W)
      ) u_fsum (
          .clk             (clk),
          .rst_n           (rst_n),
          .fsum_clear      (accept),
          .fsum_clear_tag  (alloc_tag),
          .fsum_push_valid (fwd_push_valid),
          .fsum_push_tag   (fwd_push_tag),
          .ret_valid       (ret_valid),
          .ret_entry       (ret_entry),
          .fsum_summing    (slot_summing),
          .fsum_factors    (slot_factors),
          .rat_grant       (rat_grant),
          .fsum_rat_valid  (offer_valid),
          .fsum_rat_entry  (lan_rat_entry),
          .fsum_offer_load (offer_load),
          .fsum_offer_pick (offer_pick),
          .fsum_offer_tag  (offer_tag),
          .fsum_outstanding(fwd_outstanding)
      );

      assign lan_rat_valid     = offer_valid;
      assign bwd_queue_push    = rat_ret_valid;
      assign bwd_queue_data    = rat_ret_entry[0+:AO_TAG_W];
      assign scale_write       = rat_ret_valid;
      assign scale_write_tag   = rat_ret_entry[0+:AO_TAG_W];
      assign scale_write_mant  = rat_ret_entry[AO_TAG_W+:AO_MANT_W];
      assign scale_write_shift = rat_ret_entry[AO_TAG_W+AO_MANT_W+:AO_SHIFT_W];

      wire unused_sens_inputs = &{1'b0, reg_acc_frac};
    end else begin : g_no_fwd
      assign fwd_start               = 1'b0;
      assign fwd_queue_pop           = 1'b0;
      assign fwd_busy                = 1'b0;
      assign fwd_done_valid          = 1'b0;
      assign fwd_done_tag            = {AO_TAG_W{1'b0}};
      assign fwd_done_last           = 1'b0;
      assign fwd_outstanding         = {(SLOTS * OUT_W) {1'b0}};
      assign offer_valid             = 1'b0;
      assign offer_tag               = {AO_TAG_W{1'b0}};
      assign offer_load              = 1'b0;
      assign offer_pick              = {AO_TAG_W{1'b0}};
      assign lan_img_valid           = {AO_PORTS{1'b0}};
      assign lan_img_bank            = {(AO_PORTS * BANK_W) {1'b0}};
      assign lan_img_entry           = {(AO_PORTS * IMG_ENTRY_W) {1'b0}};
      assign lan_rat_valid           = 1'b0;
      assign lan_rat_entry           = {RAT_W{1'b0}};
      assign tof_index[0+:TOF_IDX_W] = {TOF_IDX_W{1'b0}};

      // ---------------------------------------------------------------------------
      // Sens scale from mult and length
      // ---------------------------------------------------------------------------
      wire                scale_valid;
      wire [AO_TAG_W-1:0] scale_tag;

      ao_lane_scale u_scale (
          .clk            (clk),
          .rst_n          (rst_n),
          .scale_in_valid (accept),
          .scale_in_tag   (alloc_tag),
          .scale_in_mult  (ctl_rec[AO_REC_MULT_LSB+:AO_MULT_W]),
          .scale_in_len   (ctl_rec[AO_REC_LEN_LSB+:AO_LEN_W]),
          .reg_acc_frac   (reg_acc_frac),
          .scale_out_valid(scale_valid),
          .scale_out_tag  (scale_tag),
          .scale_out_mant (scale_write_mant),
          .scale_out_shift(scale_write_shift)
      );

      assign bwd_queue_push  = scale_valid;
      assign bwd_queue_data  = scale_tag;
      assign scale_write     = scale_valid;
      assign scale_write_tag = scale_tag;

      wire unused_recon_inputs = &{1'b0, arb_img_full, ret_valid, ret_entry, rat_grant,
                                   rat_ret_valid, rat_ret_entry, reg_tof_en, fwd_queue_head,
                                   fwd_queue_full, fwd_queue_empty, slot_summing, slot_factors,
                                   tof_value[0+:AO_TOF_VALUE_W], tof_next[0+:AO_TOF_VALUE_W]};
    end
  endgenerate

  // -----------------------------------------------------------------------------
  // Scale of each event
  // -----------------------------------------------------------------------------
  wire [AO_TAG_W-1:0] rat_ret_tag = rat_ret_entry[0+:AO_TAG_W];

  always @(posedge clk) begin
    if (scale_write) begin
      slot_mant[scale_write_tag]  <= scale_write_mant;
      slot_shift[scale_write_tag] <= scale_write_shift;
    end
  end

  // -----------------------------------------------------------------------------
  // Backward pass
  // -----------------------------------------------------------------------------
  wire                            bwd_stp_ready;
  wire                            bwd_stp_issue;
  wire                            bwd_stp_busy;
  wire                            bwd_start;
  wire                            bwd_room;
  wire                            bwd_empty;
  wire                            bwd_out_valid;
  wire [            AO_TAG_W-1:0] bwd_out_tag;
  wire                            bwd_out_last;
  wire [            AO_PORTS-1:0] bwd_out_mask;
  wire [     AO_PORTS*BANK_W-1:0] bwd_out_bank;
  wire [    AO_PORTS*BANK_AW-1:0] bwd_out_addr;
  wire [AO_PORTS*AO_WEIGHT_W-1:0] bwd_out_weight;
  wire                            bwd_done_valid;
  wire [            AO_TAG_W-1:0] bwd_done_tag;
  wire                            bwd_done_last;

  assign bwd_start     = bwd_stp_ready && !bwd_queue_empty;
  assign bwd_queue_pop = bwd_start;

  ao_stepper #(
      .NX     (NX),
      .NY     (NY),
      .NZ     (NZ),
      .BANKS  (BANKS),
      .BANK_W (BANK_W),
      .BANK_AW(BANK_AW)
  ) u_bwd_stepper (
      .clk           (clk),
      .rst_n         (rst_n),
      .stp_start     (bwd_start),
      .stp_rec       (slot_rec[bwd_queue_head]),
      .stp_tag       (bwd_queue_head),
      .stp_go        (bwd_room),
      .stp_tof_en    (tof_enable),
      .stp_ready     (bwd_stp_ready),
      .stp_issue     (bwd_stp_issue),
      .stp_busy      (bwd_stp_busy),
      .stp_tof_index (tof_index[TOF_IDX_W+:TOF_IDX_W]),
      .stp_tof_value (tof_value[AO_TOF_VALUE_W+:AO_TOF_VALUE_W]),
      .stp_tof_next  (tof_next[AO_TOF_VALUE_W+:AO_TOF_VALUE_W]),
      .stp_out_valid (bwd_out_valid),
      .stp_out_tag   (bwd_out_tag),
      .stp_out_last  (bwd_out_last),
      .stp_out_mask  (bwd_out_mask),
      .stp_out_bank  (bwd_out_bank),
      .stp_out_addr  (bwd_out_addr),
      .stp_out_weight(bwd_out_weight)
  );

  // -----------------------------------------------------------------------------
  // Increments and accumulator pushes
  // -----------------------------------------------------------------------------
  ao_lane_inc #(
      .BANKS  (BANKS),
      .BANK_W (BANK_W),
      .BANK_AW(BANK_AW),
      .DEPTH  (BWD_DEPTH)
  ) u_inc (
      .clk           (clk),
      .rst_n         (rst_n),
      .inc_reserve   (bwd_stp_issue),
      .inc_room      (bwd_room),
      .inc_in_valid  (bwd_out_valid),
      .inc_in_tag    (bwd_out_tag),
      .inc_in_last   (bwd_out_last),
      .inc_in_mask   (bwd_out_mask),
      .inc_in_bank   (bwd_out_bank),
      .inc_in_addr   (bwd_out_addr),
      .inc_in_weight (bwd_out_weight),
      .inc_mant      (slot_mant[bwd_out_tag]),
      .inc_shift     (slot_shift[bwd_out_tag]),
      .inc_full      (arb_acc_full),
      .inc_push_valid(lan_acc_valid),
      .inc_push_bank (lan_acc_bank),
      .inc_push_entry(lan_acc_entry),
      .inc_done_valid(bwd_done_valid),
      .inc_done_tag  (bwd_done_tag),
      .inc_done_last (bwd_done_last),
      .inc_empty     (bwd_empty)
  );

  // -----------------------------------------------------------------------------
  // Slot states
  // -----------------------------------------------------------------------------
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_state_next[slot] = slot_state[slot];
      case (slot_state[slot])
        SLOT_FREE: begin
          if (accept && (alloc_tag == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_QUEUED;
          end
        end
        SLOT_QUEUED: begin
          if ((SENS != 0) && bwd_queue_push && (bwd_queue_data == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_READY;
          end else if (fwd_start && (fwd_queue_head == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_FWD;
          end
        end
        SLOT_FWD: begin
          if (fwd_done_valid && fwd_done_last && (fwd_done_tag == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_SUM;
          end
        end
        SLOT_SUM: begin
          if (offer_load && (offer_pick == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_OFFER;
          end
        end
        SLOT_OFFER: begin
          if (rat_grant && offer_valid && (offer_tag == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_RATIO;
          end
        end
        SLOT_RATIO: begin
          if (rat_ret_valid && (rat_ret_tag == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_READY;
          end
        end
        SLOT_READY: begin
          if (bwd_start && (bwd_queue_head == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_BWD;
          end
        end
        default: begin
          if (bwd_done_valid && bwd_done_last && (bwd_done_tag == slot[AO_TAG_W-1:0])) begin
            slot_state_next[slot] = SLOT_FREE;
          end
        end
      endcase
      slot_free_next[slot] = (slot_state_next[slot] == SLOT_FREE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_state[slot] <= SLOT_FREE;
      end
      lan_rec_ready <= 1'b0;
      lan_idle      <= 1'b1;
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_state[slot] <= slot_state_next[slot];
      end
      lan_rec_ready <= |slot_free_next;
      lan_idle      <= &slot_free_next;
    end
  end

  // Only the checker reads these.
  wire unused_status = &{1'b0, fwd_busy, bwd_stp_busy, bwd_empty, bwd_queue_full,
                         fwd_queue_full, fwd_outstanding};

  // Table words carry the TOF value in their low bits only.
  wire unused_table_bits = &{1'b0, reg_tbl_addr[9:TOF_IDX_W], reg_tbl_data[31:AO_TOF_VALUE_W]};

endmodule
