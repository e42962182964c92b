// =============================================================================
// ao_setup.v : LOR setup, endpoints to ray record
// =============================================================================
module ao_setup #(
    parameter integer NX          = 128,
    parameter integer NY          = 128,
    parameter integer NZ          = 96,
    parameter integer RAM_LATENCY = 2,
    parameter integer SENS        = 0
) (
    clk,
    rst_n,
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
    reg_tbl_wr,
    reg_tbl_sel,
    reg_tbl_addr,
    reg_tbl_data,
    reg_tof_en,
    reg_tof_bin,
    reg_tof_window,
    reg_tof_scale,
    set_valid,
    ctl_ready,
    set_marker,
    set_marker_bad,
    set_rec,
    set_empty_pulse,
    set_busy
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TOF_BIN_W = 10;

  input clk;
  input rst_n;
  input scr_valid;
  output set_ready;
  input scr_marker;
  input scr_marker_bad;
  input [AO_RING_W-1:0] scr_ring_a;
  input [AO_INDEX_W-1:0] scr_index_a;
  input [AO_RING_W-1:0] scr_ring_b;
  input [AO_INDEX_W-1:0] scr_index_b;
  input [TOF_BIN_W-1:0] scr_tof;
  input [AO_MULT_W-1:0] scr_mult;
  input [AO_ADD_W-1:0] scr_add;
  input reg_tbl_wr;
  input [1:0] reg_tbl_sel;
  input [AO_INDEX_W-1:0] reg_tbl_addr;
  input [AO_AXIL_DATA_W-1:0] reg_tbl_data;
  input reg_tof_en;
  input [AO_TOFREG_W-1:0] reg_tof_bin;
  input [AO_TOFREG_W-1:0] reg_tof_window;
  input [AO_TOFREG_W-1:0] reg_tof_scale;
  output set_valid;
  input ctl_ready;
  output set_marker;
  output set_marker_bad;
  output [AO_REC_W-1:0] set_rec;
  output set_empty_pulse;
  output set_busy;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer CW = AO_COORD_W;
  localparam integer DW = AO_COORD_W + 1;
  localparam integer MW = AO_MANT_W;
  localparam integer EW = AO_EXP_W;
  localparam integer PW = AO_PLANE_W;
  localparam integer SW = AO_SLOPE_W;
  localparam integer BW = 24;
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_C_W = TOF_BIN_W + AO_TOFREG_W;
  localparam integer FIFO_DEPTH = 32;
  localparam integer FIFO_AW = 5;
  localparam integer FIFO_W = AO_REC_W + 2;
  localparam integer CREDIT_W = FIFO_AW + 1;
  localparam integer LAST = 44;

  // Carried fields live in circular buffers written once an event. Events
  // are at least two cycles apart, so a buffer read last at stage R after a
  // write into stage W needs (R - W + 1) / 2 entries, rounded up. Every read
  // is registered into the stage after it.
  localparam integer EARLY_DEPTH = 6;
  localparam integer MID_DEPTH = 11;
  localparam integer LONG_DEPTH = 20;
  localparam integer SLOPE_DEPTH = 8;
  localparam integer LENGTH_DEPTH = 4;
  localparam integer EARLY_SLOT_W = 3;
  localparam integer MID_SLOT_W = 4;
  localparam integer LONG_SLOT_W = 5;
  localparam integer SLOPE_SLOT_W = 3;
  localparam integer LENGTH_SLOT_W = 2;

  localparam integer EARLY_W = MW + EW + DW + 2 * (DW + 1) + 2 * PW;
  localparam integer FSW = AO_SLOPE_FINE_W;
  localparam integer PLANE_W = 2 * CW;
  localparam integer TAIL_W = 2 + AO_MULT_W + AO_ADD_W + 2;

  wire tof_on = (SENS == 0) && reg_tof_en;

  // ===========================================================================
  // Intake and credits
  // ===========================================================================
  // Every event taken holds an output FIFO entry until it is popped or
  // dropped, so the pipeline never needs to stall.
  reg ready_q;
  reg [CREDIT_W-1:0] credit_q;

  wire take = scr_valid && ready_q;
  wire fifo_pop;
  wire drop;
  wire [CREDIT_W-1:0] credit_next = credit_q + {{(CREDIT_W - 1) {1'b0}}, take}
                                  - {{(CREDIT_W - 1) {1'b0}}, fifo_pop}
                                  - {{(CREDIT_W - 1) {1'b0}}, drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= 1'b0;
      credit_q <= {CREDIT_W{1'b0}};
    end else begin
      ready_q  <= !take && (credit_next < FIFO_DEPTH[CREDIT_W-1:0]);
      credit_q <= credit_next;
    end
  end

  assign set_ready = ready_q;
  assign set_busy  = (credit_q != {CREDIT_W{1'b0}});

  // ===========================================================================
  // Endpoint lookup, stage 1
  // ===========================================================================
  wire ept_valid;
  wire [CW-1:0] xa_s1;
  wire [CW-1:0] ya_s1;
  wire [CW-1:0] za_s1;
  wire [CW-1:0] xb_s1;
  wire [CW-1:0] yb_s1;
  wire [CW-1:0] zb_s1;
  wire marker_s1;
  wire marker_bad_s1;
  wire [TOF_BIN_W-1:0] tof_s1;
  wire [AO_MULT_W-1:0] mult_s1;
  wire [AO_ADD_W-1:0] add_s1;

  ao_setup_endpoint #(
      .RAM_LATENCY(RAM_LATENCY)
  ) u_endpoint (
      .clk              (clk),
      .rst_n            (rst_n),
      .ept_take         (take),
      .scr_marker       (scr_marker),
      .scr_marker_bad   (scr_marker_bad),
      .scr_ring_a       (scr_ring_a),
      .scr_index_a      (scr_index_a),
      .scr_ring_b       (scr_ring_b),
      .scr_index_b      (scr_index_b),
      .scr_tof          (scr_tof),
      .scr_mult         (scr_mult),
      .scr_add          (scr_add),
      .reg_tbl_wr       (reg_tbl_wr),
      .reg_tbl_sel      (reg_tbl_sel),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_coord    (reg_tbl_data[CW-1:0]),
      .ept_valid        (ept_valid),
      .ept_xa_s1        (xa_s1),
      .ept_ya_s1        (ya_s1),
      .ept_za_s1        (za_s1),
      .ept_xb_s1        (xb_s1),
      .ept_yb_s1        (yb_s1),
      .ept_zb_s1        (zb_s1),
      .ept_marker_s1    (marker_s1),
      .ept_marker_bad_s1(marker_bad_s1),
      .ept_tof_s1       (tof_s1),
      .ept_mult_s1      (mult_s1),
      .ept_add_s1       (add_s1)
  );

  // ===========================================================================
  // Stage valids
  // ===========================================================================
  reg [LAST:1] valid_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {LAST{1'b0}};
    end else begin
      valid_s <= {valid_s[LAST-1:1], ept_valid};
    end
  end

  // ===========================================================================
  // Direction and dominant axis, stages 2 to 4
  // ===========================================================================
  wire [MW-1:0] du_mant_s4;
  wire [EW-1:0] du_exp_s4;
  wire [MW-1:0] dv_mant_s4;
  wire [EW-1:0] dv_exp_s4;
  wire [MW-1:0] dw_mant_s4;
  wire [EW-1:0] dw_exp_s4;
  wire dv_zero_s4;
  wire dw_zero_s4;
  wire degenerate_s4;
  wire [1:0] axis_s4;
  wire neg_s4;
  wire flip_v_s4;
  wire flip_w_s4;
  wire [CW-1:0] ua_s4;
  wire [CW-1:0] va_s4;
  wire [CW-1:0] wa_s4;
  wire [UM2_W-1:0] um2_s4;
  wire [DW-1:0] span_s4;
  wire [DW:0] xv_s4;
  wire [DW:0] xw_s4;
  wire [PW-1:0] nu_last_s4;
  wire [PW-1:0] nv_s4;
  wire [PW-1:0] nw_s4;
  wire [TOF_C_W-1:0] tof_c_s4;
  wire [TOF_C_W:0] tof_cn_s4;

  ao_setup_axis #(
      .NX(NX),
      .NY(NY),
      .NZ(NZ)
  ) u_axis (
      .clk              (clk),
      .dir_xa_s1        (xa_s1),
      .dir_ya_s1        (ya_s1),
      .dir_za_s1        (za_s1),
      .dir_xb_s1        (xb_s1),
      .dir_yb_s1        (yb_s1),
      .dir_zb_s1        (zb_s1),
      .dir_tof_s1       (tof_s1),
      .reg_tof_bin      (reg_tof_bin),
      .dir_du_mant_s4   (du_mant_s4),
      .dir_du_exp_s4    (du_exp_s4),
      .dir_span_s4      (span_s4),
      .dir_dv_mant_s4   (dv_mant_s4),
      .dir_dv_exp_s4    (dv_exp_s4),
      .dir_dw_mant_s4   (dw_mant_s4),
      .dir_dw_exp_s4    (dw_exp_s4),
      .dir_dv_zero_s4   (dv_zero_s4),
      .dir_dw_zero_s4   (dw_zero_s4),
      .dir_degenerate_s4(degenerate_s4),
      .dir_axis_s4      (axis_s4),
      .dir_neg_s4       (neg_s4),
      .dir_flip_v_s4    (flip_v_s4),
      .dir_flip_w_s4    (flip_w_s4),
      .dir_ua_s4        (ua_s4),
      .dir_va_s4        (va_s4),
      .dir_wa_s4        (wa_s4),
      .dir_um2_s4       (um2_s4),
      .dir_xv_s4        (xv_s4),
      .dir_xw_s4        (xw_s4),
      .dir_nu_last_s4   (nu_last_s4),
      .dir_nv_s4        (nv_s4),
      .dir_nw_s4        (nw_s4),
      .dir_tof_c_s4     (tof_c_s4),
      .dir_tof_cn_s4    (tof_cn_s4)
  );

  // Event fields beside the direction
  reg marker_s2;
  reg marker_s3;
  reg marker_s4;
  reg marker_bad_s2;
  reg marker_bad_s3;
  reg marker_bad_s4;
  reg [AO_MULT_W-1:0] mult_s2;
  reg [AO_MULT_W-1:0] mult_s3;
  reg [AO_MULT_W-1:0] mult_s4;
  reg [AO_ADD_W-1:0] add_s2;
  reg [AO_ADD_W-1:0] add_s3;
  reg [AO_ADD_W-1:0] add_s4;

  always @(posedge clk) begin
    marker_s2     <= marker_s1;
    marker_s3     <= marker_s2;
    marker_s4     <= marker_s3;
    marker_bad_s2 <= marker_bad_s1;
    marker_bad_s3 <= marker_bad_s2;
    marker_bad_s4 <= marker_bad_s3;
    mult_s2       <= mult_s1;
    mult_s3       <= mult_s2;
    mult_s4       <= mult_s3;
    add_s2        <= add_s1;
    add_s3        <= add_s2;
    add_s4        <= add_s3;
  end

  wire early_empty_s4 = !marker_s4 && degenerate_s4;

  // ===========================================================================
  // Carry slots
  // ===========================================================================
  // Each slot travels with its event from the write stage to the last read.
  reg [EARLY_SLOT_W-1:0] early_ptr;
  reg [MID_SLOT_W-1:0] mid_ptr;
  reg [LONG_SLOT_W-1:0] long_ptr;
  reg [SLOPE_SLOT_W-1:0] slope_ptr;
  reg [LENGTH_SLOT_W-1:0] length_ptr;
  reg [EARLY_SLOT_W-1:0] early_slot[5:15];
  reg [MID_SLOT_W-1:0] mid_slot[5:26];
  reg [LONG_SLOT_W-1:0] long_slot[5:LAST-1];
  reg [SLOPE_SLOT_W-1:0] slope_slot[30:LAST-1];
  reg [LENGTH_SLOT_W-1:0] length_slot[37:LAST-1];

  wire carry_write = valid_s[4];
  wire slope_write = valid_s[29];
  wire length_write = valid_s[36];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_ptr  <= {EARLY_SLOT_W{1'b0}};
      mid_ptr    <= {MID_SLOT_W{1'b0}};
      long_ptr   <= {LONG_SLOT_W{1'b0}};
      slope_ptr  <= {SLOPE_SLOT_W{1'b0}};
      length_ptr <= {LENGTH_SLOT_W{1'b0}};
    end else begin
      if (carry_write) begin
        early_ptr <= (early_ptr == EARLY_DEPTH[EARLY_SLOT_W-1:0] - 1'b1) ? {EARLY_SLOT_W{1'b0}}
                                                                          : early_ptr + 1'b1;
        mid_ptr   <= (mid_ptr == MID_DEPTH[MID_SLOT_W-1:0] - 1'b1) ? {MID_SLOT_W{1'b0}}
                                                                    : mid_ptr + 1'b1;
        long_ptr  <= (long_ptr == LONG_DEPTH[LONG_SLOT_W-1:0] - 1'b1) ? {LONG_SLOT_W{1'b0}}
                                                                       : long_ptr + 1'b1;
      end
      if (slope_write) begin
        slope_ptr <= (slope_ptr == SLOPE_DEPTH[SLOPE_SLOT_W-1:0] - 1'b1) ? {SLOPE_SLOT_W{1'b0}}
                                                                          : slope_ptr + 1'b1;
      end
      if (length_write) begin
        length_ptr <= (length_ptr == LENGTH_DEPTH[LENGTH_SLOT_W-1:0] - 1'b1)
                    ? {LENGTH_SLOT_W{1'b0}} : length_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : slot_shift
    integer stage;
    early_slot[5]   <= early_ptr;
    mid_slot[5]     <= mid_ptr;
    long_slot[5]    <= long_ptr;
    slope_slot[30]  <= slope_ptr;
    length_slot[37] <= length_ptr;
    for (stage = 6; stage <= 15; stage = stage + 1) early_slot[stage] <= early_slot[stage-1];
    for (stage = 6; stage <= 26; stage = stage + 1) mid_slot[stage] <= mid_slot[stage-1];
    for (stage = 6; stage <= LAST - 1; stage = stage + 1) long_slot[stage] <= long_slot[stage-1];
    for (stage = 31; stage <= LAST - 1; stage = stage + 1) slope_slot[stage] <= slope_slot[stage-1];
    for (stage = 38; stage <= LAST - 1; stage = stage + 1)
    length_slot[stage] <= length_slot[stage-1];
  end

  // ===========================================================================
  // Carried fields
  // ===========================================================================
  wire [EARLY_W-1:0] early_read;
  wire [1:0] flips_read;
  wire [1:0] zeros_read;
  wire [PW-1:0] nu_last_read;
  wire [TOF_C_W:0] tof_cn_read;
  wire [2*PLANE_W-1:0] plane_reads;
  wire [2*CW-1:0] ua_reads;
  wire [2*UM2_W-1:0] um2_reads;
  wire neg_read;
  wire early_empty_read;
  wire [TOF_C_W-1:0] tof_c_read;
  wire [TAIL_W-1:0] tail_read;

  ao_setup_carry #(
      .WIDTH(EARLY_W),
      .DEPTH(EARLY_DEPTH),
      .READS(1)
  ) u_carry_early (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(early_ptr),
      .cb_wr_data({du_mant_s4, du_exp_s4, span_s4, xv_s4, xw_s4, nv_s4, nw_s4}),
      .cb_rd_slot(early_slot[15]),
      .cb_rd_data(early_read)
  );

  ao_setup_carry #(
      .WIDTH(2),
      .DEPTH(MID_DEPTH),
      .READS(1)
  ) u_carry_flips (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(mid_ptr),
      .cb_wr_data({flip_v_s4, flip_w_s4}),
      .cb_rd_slot(mid_slot[21]),
      .cb_rd_data(flips_read)
  );

  ao_setup_carry #(
      .WIDTH(2),
      .DEPTH(MID_DEPTH),
      .READS(1)
  ) u_carry_zeros (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(mid_ptr),
      .cb_wr_data({dv_zero_s4, dw_zero_s4}),
      .cb_rd_slot(mid_slot[23]),
      .cb_rd_data(zeros_read)
  );

  ao_setup_carry #(
      .WIDTH(PW),
      .DEPTH(MID_DEPTH),
      .READS(1)
  ) u_carry_nu (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(mid_ptr),
      .cb_wr_data(nu_last_s4),
      .cb_rd_slot(mid_slot[25]),
      .cb_rd_data(nu_last_read)
  );

  ao_setup_carry #(
      .WIDTH(TOF_C_W + 1),
      .DEPTH(MID_DEPTH),
      .READS(1)
  ) u_carry_tof_cn (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(mid_ptr),
      .cb_wr_data(tof_cn_s4),
      .cb_rd_slot(mid_slot[26]),
      .cb_rd_data(tof_cn_read)
  );

  ao_setup_carry #(
      .WIDTH(PLANE_W),
      .DEPTH(LONG_DEPTH),
      .READS(2)
  ) u_carry_plane (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data({va_s4, wa_s4}),
      .cb_rd_slot({long_slot[38], long_slot[15]}),
      .cb_rd_data(plane_reads)
  );

  ao_setup_carry #(
      .WIDTH(CW),
      .DEPTH(LONG_DEPTH),
      .READS(2)
  ) u_carry_ua (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data(ua_s4),
      .cb_rd_slot({long_slot[34], long_slot[21]}),
      .cb_rd_data(ua_reads)
  );

  ao_setup_carry #(
      .WIDTH(UM2_W),
      .DEPTH(LONG_DEPTH),
      .READS(2)
  ) u_carry_um2 (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data(um2_s4),
      .cb_rd_slot({long_slot[34], long_slot[29]}),
      .cb_rd_data(um2_reads)
  );

  ao_setup_carry #(
      .WIDTH(1),
      .DEPTH(LONG_DEPTH),
      .READS(1)
  ) u_carry_neg (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data(neg_s4),
      .cb_rd_slot(long_slot[34]),
      .cb_rd_data(neg_read)
  );

  ao_setup_carry #(
      .WIDTH(1),
      .DEPTH(LONG_DEPTH),
      .READS(1)
  ) u_carry_empty (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data(early_empty_s4),
      .cb_rd_slot(long_slot[33]),
      .cb_rd_data(early_empty_read)
  );

  ao_setup_carry #(
      .WIDTH(TOF_C_W),
      .DEPTH(LONG_DEPTH),
      .READS(1)
  ) u_carry_tof_c (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data(tof_c_s4),
      .cb_rd_slot(long_slot[38]),
      .cb_rd_data(tof_c_read)
  );

  ao_setup_carry #(
      .WIDTH(TAIL_W),
      .DEPTH(LONG_DEPTH),
      .READS(1)
  ) u_carry_tail (
      .clk       (clk),
      .cb_wr_en  (carry_write),
      .cb_wr_slot(long_ptr),
      .cb_wr_data({marker_s4, marker_bad_s4, mult_s4, add_s4, axis_s4}),
      .cb_rd_slot(long_slot[LAST-1]),
      .cb_rd_data(tail_read)
  );

  // Read registers
  reg [EARLY_W-1:0] early_s16;
  reg [CW-1:0] va_s16;
  reg [CW-1:0] wa_s16;
  reg [1:0] flips_s22;
  reg [CW-1:0] ua_s22;
  reg [1:0] zeros_s24;
  reg [PW-1:0] nu_last_s26;
  reg [TOF_C_W:0] tof_cn_s27;
  reg [UM2_W-1:0] um2_s30;
  reg early_empty_s34;
  reg [CW-1:0] ua_s35;
  reg [UM2_W-1:0] um2_s35;
  reg neg_s35;
  reg [CW-1:0] va_s39;
  reg [CW-1:0] wa_s39;
  reg [TOF_C_W-1:0] tof_c_s39;
  reg [TAIL_W-1:0] tail_s44;

  always @(posedge clk) begin
    early_s16       <= early_read;
    va_s16          <= plane_reads[PLANE_W-1:CW];
    wa_s16          <= plane_reads[CW-1:0];
    flips_s22       <= flips_read;
    ua_s22          <= ua_reads[CW-1:0];
    zeros_s24       <= zeros_read;
    nu_last_s26     <= nu_last_read;
    tof_cn_s27      <= tof_cn_read;
    um2_s30         <= um2_reads[UM2_W-1:0];
    early_empty_s34 <= early_empty_read;
    ua_s35          <= ua_reads[2*CW-1:CW];
    um2_s35         <= um2_reads[2*UM2_W-1:UM2_W];
    neg_s35         <= neg_read;
    va_s39          <= plane_reads[2*PLANE_W-1-:CW];
    wa_s39          <= plane_reads[PLANE_W+CW-1:PLANE_W];
    tof_c_s39       <= tof_c_read;
    tail_s44        <= tail_read;
  end

  wire [MW-1:0] du_mant_s16 = early_s16[EARLY_W-1-:MW];
  wire [EW-1:0] du_exp_s16 = early_s16[EARLY_W-MW-1-:EW];
  wire [DW-1:0] span_s16 = early_s16[EARLY_W-MW-EW-1-:DW];
  wire [DW:0] xv_s16 = early_s16[2*PW+2*(DW+1)-1-:DW+1];
  wire [DW:0] xw_s16 = early_s16[2*PW+DW:2*PW];
  wire [PW-1:0] nv_s16 = early_s16[2*PW-1:PW];
  wire [PW-1:0] nw_s16 = early_s16[PW-1:0];
  wire marker_s44 = tail_s44[TAIL_W-1];
  wire marker_bad_s44 = tail_s44[TAIL_W-2];
  wire [AO_MULT_W-1:0] mult_s44 = tail_s44[TAIL_W-3-:AO_MULT_W];
  wire [AO_ADD_W-1:0] add_s44 = tail_s44[AO_ADD_W+1:2];
  wire [1:0] axis_s44 = tail_s44[1:0];

  // ===========================================================================
  // Reciprocals, stages 5 to 18
  // ===========================================================================
  wire [MW-1:0] rdu_mant_s16;
  wire [EW-1:0] rdu_exp_s16;
  wire [MW-1:0] kv_mant_s18;
  wire [EW-1:0] kv_exp_s18;
  wire [MW-1:0] kw_mant_s18;
  wire [EW-1:0] kw_exp_s18;

  ao_setup_recip u_recip (
      .clk             (clk),
      .inv_du_mant_s4  (du_mant_s4),
      .inv_du_exp_s4   (du_exp_s4),
      .inv_dv_mant_s4  (dv_mant_s4),
      .inv_dv_exp_s4   (dv_exp_s4),
      .inv_dw_mant_s4  (dw_mant_s4),
      .inv_dw_exp_s4   (dw_exp_s4),
      .inv_du_mant_s16 (du_mant_s16),
      .inv_du_exp_s16  (du_exp_s16),
      .inv_rdu_mant_s16(rdu_mant_s16),
      .inv_rdu_exp_s16 (rdu_exp_s16),
      .inv_kv_mant_s18 (kv_mant_s18),
      .inv_kv_exp_s18  (kv_exp_s18),
      .inv_kw_mant_s18 (kw_mant_s18),
      .inv_kw_exp_s18  (kw_exp_s18)
  );

  // ===========================================================================
  // Slope estimates and field-of-view clip, stages 17 to 27
  // ===========================================================================
  wire [AO_SLOPE_COARSE_W-1:0] sv_s20;
  wire [AO_SLOPE_COARSE_W-1:0] sw_s20;
  wire [FSW-1:0] sve_s20;
  wire [FSW-1:0] swe_s20;
  wire [BW-1:0] fov_lo_s27;
  wire [BW-1:0] fov_hi_s27;

  ao_setup_clip u_clip (
      .clk             (clk),
      .clp_xv_s16      (xv_s16),
      .clp_xw_s16      (xw_s16),
      .clp_va_s16      (va_s16),
      .clp_wa_s16      (wa_s16),
      .clp_nv_s16      (nv_s16),
      .clp_nw_s16      (nw_s16),
      .clp_rdu_mant_s16(rdu_mant_s16),
      .clp_rdu_exp_s16 (rdu_exp_s16),
      .clp_kv_mant_s18 (kv_mant_s18),
      .clp_kv_exp_s18  (kv_exp_s18),
      .clp_kw_mant_s18 (kw_mant_s18),
      .clp_kw_exp_s18  (kw_exp_s18),
      .clp_ua_s22      (ua_s22),
      .clp_flip_v_s22  (flips_s22[1]),
      .clp_flip_w_s22  (flips_s22[0]),
      .clp_zero_v_s24  (zeros_s24[1]),
      .clp_zero_w_s24  (zeros_s24[0]),
      .clp_nu_last_s26 (nu_last_s26),
      .clp_sve_s20     (sve_s20),
      .clp_swe_s20     (swe_s20),
      .clp_sv_s20      (sv_s20),
      .clp_sw_s20      (sw_s20),
      .clp_fov_lo_s27  (fov_lo_s27),
      .clp_fov_hi_s27  (fov_hi_s27)
  );

  // ===========================================================================
  // Corrected slopes, stages 21 to 29
  // ===========================================================================
  wire [FSW-1:0] sv_fine_s29;
  wire [FSW-1:0] sw_fine_s29;
  wire [ SW-1:0] sv_s29;
  wire [ SW-1:0] sw_s29;

  ao_setup_slope u_slope (
      .clk             (clk),
      .slp_xv_s16      (xv_s16),
      .slp_xw_s16      (xw_s16),
      .slp_span_s16    (span_s16),
      .slp_rdu_mant_s16(rdu_mant_s16),
      .slp_rdu_exp_s16 (rdu_exp_s16),
      .slp_sve_s20     (sve_s20),
      .slp_swe_s20     (swe_s20),
      .slp_sv_fine_s29 (sv_fine_s29),
      .slp_sw_fine_s29 (sw_fine_s29),
      .slp_sv_s29      (sv_s29),
      .slp_sw_s29      (sw_s29)
  );

  // ===========================================================================
  // Length factor, stages 21 to 36
  // ===========================================================================
  wire [AO_LEN_W-1:0] ilen_s27;
  wire [AO_LEN_FINE_W-1:0] fine_s36;
  wire [AO_LEN_W-1:0] len_s36;

  ao_setup_length u_length (
      .clk         (clk),
      .len_sv_s20  (sv_s20),
      .len_sw_s20  (sw_s20),
      .len_sv_s29  (sv_s29),
      .len_sw_s29  (sw_s29),
      .len_ilen_s27(ilen_s27),
      .len_fine_s36(fine_s36),
      .len_len_s36 (len_s36)
  );

  // Corrected slopes and L wait here for the range.
  wire [4*FSW-1:0] slope_reads;
  wire [AO_LEN_W-1:0] length_read;

  ao_setup_carry #(
      .WIDTH(2 * FSW),
      .DEPTH(SLOPE_DEPTH),
      .READS(2)
  ) u_carry_slope (
      .clk       (clk),
      .cb_wr_en  (slope_write),
      .cb_wr_slot(slope_ptr),
      .cb_wr_data({sv_fine_s29, sw_fine_s29}),
      .cb_rd_slot({slope_slot[LAST-1], slope_slot[35]}),
      .cb_rd_data(slope_reads)
  );

  ao_setup_carry #(
      .WIDTH(AO_LEN_W),
      .DEPTH(LENGTH_DEPTH),
      .READS(1)
  ) u_carry_length (
      .clk       (clk),
      .cb_wr_en  (length_write),
      .cb_wr_slot(length_ptr),
      .cb_wr_data(len_s36),
      .cb_rd_slot(length_slot[LAST-1]),
      .cb_rd_data(length_read)
  );

  reg [FSW-1:0] sv_fine_s36;
  reg [FSW-1:0] sw_fine_s36;
  reg [FSW-1:0] sv_fine_s44;
  reg [FSW-1:0] sw_fine_s44;
  reg [AO_LEN_W-1:0] len_s44;

  always @(posedge clk) begin
    sv_fine_s36 <= slope_reads[2*FSW-1:FSW];
    sw_fine_s36 <= slope_reads[FSW-1:0];
    sv_fine_s44 <= slope_reads[4*FSW-1:3*FSW];
    sw_fine_s44 <= slope_reads[3*FSW-1:2*FSW];
    len_s44     <= length_read;
  end

  // ===========================================================================
  // TOF window clip and step range, stages 28 to 35
  // ===========================================================================
  wire empty_s35;
  wire [PW-1:0] start_s35;
  wire [PW-1:0] steps_s35;

  ao_setup_window u_window (
      .clk                (clk),
      .win_tof_on         (tof_on),
      .reg_tof_window     (reg_tof_window),
      .win_tof_cn_s27     (tof_cn_s27),
      .win_ilen_s27       (ilen_s27),
      .win_um2_s30        (um2_s30),
      .win_fov_lo_s27     (fov_lo_s27),
      .win_fov_hi_s27     (fov_hi_s27),
      .win_early_empty_s34(early_empty_s34),
      .win_empty_s35      (empty_s35),
      .win_start_s35      (start_s35),
      .win_steps_s35      (steps_s35)
  );

  // ===========================================================================
  // Start positions, TOF argument and record, stages 36 to 44
  // ===========================================================================
  wire empty_s44;
  wire [AO_REC_W-1:0] record_s44;

  ao_setup_record u_record (
      .clk            (clk),
      .rec_tof_on     (tof_on),
      .reg_tof_scale  (reg_tof_scale),
      .rec_empty_s35  (empty_s35),
      .rec_start_s35  (start_s35),
      .rec_steps_s35  (steps_s35),
      .rec_ua_s35     (ua_s35),
      .rec_um2_s35    (um2_s35),
      .rec_neg_s35    (neg_s35),
      .rec_sv_fine_s36(sv_fine_s36),
      .rec_sw_fine_s36(sw_fine_s36),
      .rec_fine_s36   (fine_s36),
      .rec_va_s39     (va_s39),
      .rec_wa_s39     (wa_s39),
      .rec_tof_c_s39  (tof_c_s39),
      .rec_axis_s44   (axis_s44),
      .rec_sv_fine_s44(sv_fine_s44),
      .rec_sw_fine_s44(sw_fine_s44),
      .rec_mult_s44   (mult_s44),
      .rec_add_s44    (add_s44),
      .rec_len_s44    (len_s44),
      .rec_empty_s44  (empty_s44),
      .rec_record_s44 (record_s44)
  );

  wire pipe_out = valid_s[LAST];
  wire fifo_push = pipe_out && (marker_s44 || !empty_s44);
  assign drop = pipe_out && !marker_s44 && empty_s44;
  assign set_empty_pulse = drop;

  // Markers carry no record. It is zeroed to keep table contents out of it.
  wire [FIFO_W-1:0] fifo_wr_data = {
    marker_s44, marker_bad_s44, marker_s44 ? {AO_REC_W{1'b0}} : record_s44
  };

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  // Entries sit in a RAM and are prefetched into a two-entry output buffer.
  reg [FIFO_AW-1:0] fifo_wr_ptr, fifo_rd_ptr;
  reg [CREDIT_W-1:0] fifo_count;
  reg fifo_rd_pending;
  reg [1:0] out_count;
  reg [FIFO_W-1:0] out_head, out_next;

  wire [FIFO_W-1:0] fifo_rd_data;
  wire fifo_rd = (fifo_count != {CREDIT_W{1'b0}})
               && ({1'b0, out_count} + {2'd0, fifo_rd_pending} < 3'd2);

  ao_ram_1r1w #(
      .WIDTH  (FIFO_W),
      .DEPTH  (FIFO_DEPTH),
      .LATENCY(1)
  ) u_fifo (
      .clk        (clk),
      .ram_rd_en  (fifo_rd),
      .ram_rd_addr(fifo_rd_ptr),
      .ram_rd_data(fifo_rd_data),
      .ram_wr_en  (fifo_push),
      .ram_wr_addr(fifo_wr_ptr),
      .ram_wr_data(fifo_wr_data),
      .ram_wr_mask({FIFO_W{1'b1}})
  );

  assign fifo_pop = (out_count != 2'd0) && ctl_ready;

  wire [1:0] out_kept = out_count - {1'b0, fifo_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr     <= {FIFO_AW{1'b0}};
      fifo_rd_ptr     <= {FIFO_AW{1'b0}};
      fifo_count      <= {CREDIT_W{1'b0}};
      fifo_rd_pending <= 1'b0;
      out_count       <= 2'd0;
    end else begin
      fifo_wr_ptr <= fifo_wr_ptr + {{(FIFO_AW - 1) {1'b0}}, fifo_push};
      fifo_rd_ptr <= fifo_rd_ptr + {{(FIFO_AW - 1) {1'b0}}, fifo_rd};
      fifo_count      <= fifo_count + {{(CREDIT_W - 1) {1'b0}}, fifo_push}
                       - {{(CREDIT_W - 1) {1'b0}}, fifo_rd};
      fifo_rd_pending <= fifo_rd;
      out_count <= out_kept + {1'b0, fifo_rd_pending};
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      out_head <= out_next;
    end
    if (fifo_rd_pending) begin
      if (out_kept == 2'd0) out_head <= fifo_rd_data;
      else out_next <= fifo_rd_data;
    end
  end

  assign set_valid      = (out_count != 2'd0);
  assign set_marker     = out_head[FIFO_W-1];
  assign set_marker_bad = out_head[FIFO_W-2];
  assign set_rec        = out_head[AO_REC_W-1:0];

endmodule
