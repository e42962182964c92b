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
  // Table words hold 26 coordinate bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input [AO_AXIL_DATA_W-1:0] reg_tbl_data;
  /* verilator lint_on UNUSEDSIGNAL */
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
  localparam integer FW = AO_COORD_FRAC;
  localparam integer PW = AO_PLANE_W;
  localparam integer BW = 24;
  localparam integer SHIFT_W = 64;
  localparam integer UM2_W = CW + 2;
  localparam integer TOF_C_W = TOF_BIN_W + AO_TOFREG_W;
  localparam integer SIDE_W = 2 * AO_RING_W + TOF_BIN_W + AO_MULT_W + AO_ADD_W + 2;
  localparam integer INRING_W = 2 * CW;
  localparam integer FIFO_DEPTH = 32;
  localparam integer FIFO_AW = 5;
  localparam integer FIFO_W = AO_REC_W + 2;
  localparam integer CREDIT_W = FIFO_AW + 1;
  localparam integer LAST = 38;

  localparam [PW-1:0] NX_P = NX[PW-1:0];
  localparam [PW-1:0] NY_P = NY[PW-1:0];
  localparam [PW-1:0] NZ_P = NZ[PW-1:0];
  localparam signed [BW-1:0] BOUND_LOW = -(1 <<< (BW - 2));
  localparam signed [BW-1:0] BOUND_HIGH = (1 <<< (BW - 2));
  localparam signed [SHIFT_W-1:0] CLIP_MIN = -(1 <<< 24);
  localparam signed [SHIFT_W-1:0] CLIP_MAX = (1 <<< 24) - 1;
  localparam [14:0] Q_MAX = 15'd32767;

  wire tof_on = (SENS == 0) && reg_tof_en;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // mulfix shift: left for amount >= 0, floor right otherwise. The callers'
  // amounts never exceed 2 on the left (a K of at most 2^26, a slope below
  // one), so three amount bits keep the shift exact.
  function automatic signed [SHIFT_W-1:0] scale_shift;
    input signed [SHIFT_W-1:0] value;
    input signed [EW-1:0] amount;
    reg [EW-1:0] right;
    begin
      right = -amount;
      if (!amount[EW-1]) begin
        scale_shift = value <<< amount[2:0];
      end else if (right > 10'd63) begin
        scale_shift = value >>> 63;
      end else begin
        scale_shift = value >>> right[5:0];
      end
    end
  endfunction

  function automatic signed [BW-1:0] bound_max;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_max = (first > second) ? first : second;
    end
  endfunction

  function automatic signed [BW-1:0] bound_min;
    input signed [BW-1:0] first;
    input signed [BW-1:0] second;
    begin
      bound_min = (first < second) ? first : second;
    end
  endfunction

  // ===========================================================================
  // Crystal tables
  // ===========================================================================
  reg [CW-1:0] ring_z[0:AO_RINGS_MAX-1];

  always @(posedge clk) begin
    if (reg_tbl_wr && (reg_tbl_sel == AO_TBL_RING)) begin
      ring_z[reg_tbl_addr[AO_RING_W-1:0]] <= reg_tbl_data[CW-1:0];
    end
  end

  wire inring_wr = reg_tbl_wr && ((reg_tbl_sel == AO_TBL_INRING_X) || (reg_tbl_sel == AO_TBL_INRING_Y));
  wire [INRING_W-1:0] inring_wr_mask = (reg_tbl_sel == AO_TBL_INRING_X) ? {{CW{1'b0}}, {CW{1'b1}}}
                                                                        : {{CW{1'b1}}, {CW{1'b0}}};
  wire inring_rd_en;
  wire [AO_INDEX_W-1:0] inring_rd_addr;
  wire [INRING_W-1:0] inring_rd_data;

  ao_ram_1r1w #(
      .WIDTH  (INRING_W),
      .DEPTH  (AO_CRYSTALS_MAX),
      .LATENCY(RAM_LATENCY)
  ) u_inring (
      .clk        (clk),
      .ram_rd_en  (inring_rd_en),
      .ram_rd_addr(inring_rd_addr),
      .ram_rd_data(inring_rd_data),
      .ram_wr_en  (inring_wr),
      .ram_wr_addr(reg_tbl_addr),
      .ram_wr_data({2{reg_tbl_data[CW-1:0]}}),
      .ram_wr_mask(inring_wr_mask)
  );

  // ===========================================================================
  // Intake, two table reads an event
  // ===========================================================================
  reg ready_q;
  reg second_q;
  reg [CREDIT_W-1:0] credit_q;
  reg [SIDE_W-1:0] intake_side;
  reg [AO_INDEX_W-1:0] intake_index_b;
  reg [RAM_LATENCY:1] front_valid_q;
  reg [SIDE_W-1:0] front_side[1:RAM_LATENCY];
  reg [INRING_W-1:0] endpoint_a;

  wire take = scr_valid && ready_q;
  wire [RAM_LATENCY:0] front_valid = {front_valid_q, second_q};
  wire fifo_pop;
  wire drop;

  assign inring_rd_en   = take || second_q;
  assign inring_rd_addr = second_q ? intake_index_b : scr_index_a;

  always @(posedge clk) begin
    if (take) begin
      intake_side <= {
        scr_marker, scr_marker_bad, scr_ring_a, scr_ring_b, scr_tof, scr_mult, scr_add
      };
      intake_index_b <= scr_index_b;
    end
  end

  always @(posedge clk) begin : front_shift
    integer stage;
    front_side[1] <= intake_side;
    for (stage = 2; stage <= RAM_LATENCY; stage = stage + 1) begin
      front_side[stage] <= front_side[stage-1];
    end
    if (front_valid[RAM_LATENCY-1]) begin
      endpoint_a <= inring_rd_data;
    end
  end

  // Credits: every event taken holds an output FIFO entry until it is popped
  // or dropped, so the pipeline never needs to stall.
  wire [CREDIT_W-1:0] credit_next = credit_q + {{(CREDIT_W - 1) {1'b0}}, take}
                                  - {{(CREDIT_W - 1) {1'b0}}, fifo_pop}
                                  - {{(CREDIT_W - 1) {1'b0}}, drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      second_q      <= 1'b0;
      credit_q      <= {CREDIT_W{1'b0}};
      front_valid_q <= {RAM_LATENCY{1'b0}};
    end else begin
      ready_q       <= !take && (credit_next < FIFO_DEPTH[CREDIT_W-1:0]);
      second_q      <= take;
      credit_q      <= credit_next;
      front_valid_q <= front_valid[RAM_LATENCY-1:0];
    end
  end

  assign set_ready = ready_q;
  assign set_busy  = (credit_q != {CREDIT_W{1'b0}});

  // ===========================================================================
  // Stage valids
  // ===========================================================================
  reg [LAST:1] valid_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {LAST{1'b0}};
    end else begin
      valid_s <= {valid_s[LAST-1:1], front_valid[RAM_LATENCY]};
    end
  end

  // ===========================================================================
  // Stage 1: endpoints
  // ===========================================================================
  // The datapath below extends signed operands to the width of each sum and
  // keeps only the bits it needs of every product, both on purpose.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIDE_W-1:0] side_in = front_side[RAM_LATENCY];
  wire [AO_RING_W-1:0] side_ring_a = side_in[TOF_BIN_W+AO_MULT_W+AO_ADD_W+AO_RING_W+:AO_RING_W];
  wire [AO_RING_W-1:0] side_ring_b = side_in[TOF_BIN_W+AO_MULT_W+AO_ADD_W+:AO_RING_W];

  reg signed [CW-1:0] xa_s1, ya_s1, za_s1, xb_s1, yb_s1, zb_s1;
  reg [SIDE_W-1:0] side_s1;

  always @(posedge clk) begin
    xa_s1   <= endpoint_a[CW-1:0];
    ya_s1   <= endpoint_a[INRING_W-1:CW];
    za_s1   <= ring_z[side_ring_a];
    xb_s1   <= inring_rd_data[CW-1:0];
    yb_s1   <= inring_rd_data[INRING_W-1:CW];
    zb_s1   <= ring_z[side_ring_b];
    side_s1 <= side_in;
  end

  // ===========================================================================
  // Stage 2: differences
  // ===========================================================================
  reg signed [DW-1:0] dx_s2, dy_s2, dz_s2;
  reg [DW-1:0] adx_s2, ady_s2, adz_s2;
  reg signed [CW-1:0] xa_s2, ya_s2, za_s2;
  reg [SIDE_W-1:0] side_s2;

  wire signed [DW-1:0] dx_fwd = xb_s1 - xa_s1;
  wire signed [DW-1:0] dy_fwd = yb_s1 - ya_s1;
  wire signed [DW-1:0] dz_fwd = zb_s1 - za_s1;
  wire signed [DW-1:0] dx_rev = xa_s1 - xb_s1;
  wire signed [DW-1:0] dy_rev = ya_s1 - yb_s1;
  wire signed [DW-1:0] dz_rev = za_s1 - zb_s1;

  always @(posedge clk) begin
    dx_s2   <= dx_fwd;
    dy_s2   <= dy_fwd;
    dz_s2   <= dz_fwd;
    adx_s2  <= dx_fwd[DW-1] ? dx_rev : dx_fwd;
    ady_s2  <= dy_fwd[DW-1] ? dy_rev : dy_fwd;
    adz_s2  <= dz_fwd[DW-1] ? dz_rev : dz_fwd;
    xa_s2   <= xa_s1;
    ya_s2   <= ya_s1;
    za_s2   <= za_s1;
    side_s2 <= side_s1;
  end

  // ===========================================================================
  // Stage 3: dominant axis and renaming
  // ===========================================================================
  wire x_dominant = (adx_s2 >= ady_s2) && (adx_s2 >= adz_s2);
  wire y_dominant = !x_dominant && (ady_s2 >= adz_s2);

  reg [1:0] axis_s3;
  reg signed [DW-1:0] du_s3, dv_s3, dw_s3;
  reg [DW-1:0] adu_s3, adv_s3, adw_s3;
  reg signed [CW-1:0] ua_s3, va_s3, wa_s3;
  reg [PW-1:0] nu_s3, nv_s3, nw_s3;
  reg [SIDE_W-1:0] side_s3;

  always @(posedge clk) begin
    if (x_dominant) begin
      axis_s3 <= AO_AXIS_X;
      du_s3   <= dx_s2;
      dv_s3   <= dy_s2;
      dw_s3   <= dz_s2;
      adu_s3  <= adx_s2;
      adv_s3  <= ady_s2;
      adw_s3  <= adz_s2;
      ua_s3   <= xa_s2;
      va_s3   <= ya_s2;
      wa_s3   <= za_s2;
      nu_s3   <= NX_P;
      nv_s3   <= NY_P;
      nw_s3   <= NZ_P;
    end else if (y_dominant) begin
      axis_s3 <= AO_AXIS_Y;
      du_s3   <= dy_s2;
      dv_s3   <= dx_s2;
      dw_s3   <= dz_s2;
      adu_s3  <= ady_s2;
      adv_s3  <= adx_s2;
      adw_s3  <= adz_s2;
      ua_s3   <= ya_s2;
      va_s3   <= xa_s2;
      wa_s3   <= za_s2;
      nu_s3   <= NY_P;
      nv_s3   <= NX_P;
      nw_s3   <= NZ_P;
    end else begin
      axis_s3 <= AO_AXIS_Z;
      du_s3   <= dz_s2;
      dv_s3   <= dx_s2;
      dw_s3   <= dy_s2;
      adu_s3  <= adz_s2;
      adv_s3  <= adx_s2;
      adw_s3  <= ady_s2;
      ua_s3   <= za_s2;
      va_s3   <= xa_s2;
      wa_s3   <= ya_s2;
      nu_s3   <= NZ_P;
      nv_s3   <= NX_P;
      nw_s3   <= NY_P;
    end
    side_s3 <= side_s2;
  end

  // ===========================================================================
  // Stage 4: normalization, midpoint, TOF center
  // ===========================================================================
  wire [MW-1:0] du_mant_s4, dv_mant_s4, dw_mant_s4;
  wire signed [EW-1:0] du_exp_s4, dv_exp_s4, dw_exp_s4;
  wire du_zero_s4, dv_zero_s4, dw_zero_s4;

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_u (
      .clk     (clk),
      .fn_value(adu_s3),
      .fn_mant (du_mant_s4),
      .fn_exp  (du_exp_s4),
      .fn_zero (du_zero_s4)
  );

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_v (
      .clk     (clk),
      .fn_value(adv_s3),
      .fn_mant (dv_mant_s4),
      .fn_exp  (dv_exp_s4),
      .fn_zero (dv_zero_s4)
  );

  ao_fnorm #(
      .IN_W(DW)
  ) u_norm_w (
      .clk     (clk),
      .fn_value(adw_s3),
      .fn_mant (dw_mant_s4),
      .fn_exp  (dw_exp_s4),
      .fn_zero (dw_zero_s4)
  );

  wire neg_s3 = du_s3[DW-1];
  wire signed [TOF_BIN_W-1:0] tof_s3 = side_s3[AO_MULT_W+AO_ADD_W+:TOF_BIN_W];
  wire signed [CW+FW:0] v_far_s3 = $signed({1'b0, nv_s3, {FW{1'b0}}});
  wire signed [CW+FW:0] w_far_s3 = $signed({1'b0, nw_s3, {FW{1'b0}}});
  wire signed [CW+FW:0] near_edge = -(1 <<< FW);

  reg [1:0] axis_s4;
  reg neg_s4, flip_v_s4, flip_w_s4, v_out_s4, w_out_s4;
  reg signed [CW-1:0] ua_s4, va_s4, wa_s4;
  reg signed [UM2_W-1:0] um2_s4;
  reg signed [DW:0] xv_s4, xw_s4;
  reg [PW-1:0] nu_s4, nv_s4, nw_s4;
  reg signed [TOF_C_W-1:0] tof_c_s4;
  reg [SIDE_W-1:0] side_s4;

  always @(posedge clk) begin
    axis_s4   <= axis_s3;
    neg_s4    <= neg_s3;
    flip_v_s4 <= neg_s3 ^ dv_s3[DW-1];
    flip_w_s4 <= neg_s3 ^ dw_s3[DW-1];
    v_out_s4  <= (va_s3 <= near_edge) || (va_s3 >= v_far_s3);
    w_out_s4  <= (wa_s3 <= near_edge) || (wa_s3 >= w_far_s3);
    ua_s4     <= ua_s3;
    va_s4     <= va_s3;
    wa_s4     <= wa_s3;
    um2_s4    <= (ua_s3 <<< 1) + du_s3;
    xv_s4     <= neg_s3 ? -dv_s3 : dv_s3;
    xw_s4     <= neg_s3 ? -dw_s3 : dw_s3;
    nu_s4     <= nu_s3;
    nv_s4     <= nv_s3;
    nw_s4     <= nw_s3;
    tof_c_s4  <= tof_s3 * $signed({1'b0, reg_tof_bin});
    side_s4   <= side_s3;
  end

  // ===========================================================================
  // Stage 5: carried fields
  // ===========================================================================
  // Three delay lines carry fields to where they are used, split by
  // lifetime to save flops: early to stage 16, middle to 26, long to the end.
  localparam integer EARLY_W = MW + EW + 2 * (DW + 1);
  localparam integer MID_W = TOF_C_W + 1 + 2 * PW + 4;
  localparam integer LONG_W = SIDE_W - 2 * AO_RING_W - TOF_BIN_W + 2 + 1 + 3 * CW + UM2_W + PW
                            + TOF_C_W + 1;

  reg [EARLY_W-1:0] early_q[5:16];
  reg [MID_W-1:0] mid_q[5:26];
  reg [LONG_W-1:0] long_q[5:LAST];

  wire [AO_MULT_W-1:0] mult_s4 = side_s4[AO_ADD_W+:AO_MULT_W];
  wire [AO_ADD_W-1:0] add_s4 = side_s4[AO_ADD_W-1:0];
  wire marker_s4 = side_s4[SIDE_W-1];
  wire marker_bad_s4 = side_s4[SIDE_W-2];
  wire early_empty_s4 = !marker_s4 && (du_zero_s4 || (dv_zero_s4 && v_out_s4)
                                       || (dw_zero_s4 && w_out_s4));
  wire signed [TOF_C_W:0] tof_cn_s4 = neg_s4 ? -tof_c_s4 : tof_c_s4;

  always @(posedge clk) begin : carry_shift
    integer stage;
    early_q[5] <= {du_mant_s4, du_exp_s4, xv_s4, xw_s4};
    mid_q[5] <= {tof_cn_s4, nv_s4, nw_s4, flip_v_s4, flip_w_s4, dv_zero_s4, dw_zero_s4};
    long_q[5] <= {
      marker_s4,
      marker_bad_s4,
      mult_s4,
      add_s4,
      axis_s4,
      neg_s4,
      ua_s4,
      va_s4,
      wa_s4,
      um2_s4,
      nu_s4 - 1'b1,
      tof_c_s4,
      early_empty_s4
    };
    for (stage = 6; stage <= 16; stage = stage + 1) early_q[stage] <= early_q[stage-1];
    for (stage = 6; stage <= 26; stage = stage + 1) mid_q[stage] <= mid_q[stage-1];
    for (stage = 6; stage <= LAST; stage = stage + 1) long_q[stage] <= long_q[stage-1];
  end

  // Field positions, from the top of each line
  localparam integer E_XW = 0;
  localparam integer E_XV = DW + 1;
  localparam integer E_EXP = 2 * (DW + 1);
  localparam integer E_MANT = E_EXP + EW;
  localparam integer M_ZERO_W = 0;
  localparam integer M_ZERO_V = 1;
  localparam integer M_FLIP_W = 2;
  localparam integer M_FLIP_V = 3;
  localparam integer M_NW = 4;
  localparam integer M_NV = M_NW + PW;
  localparam integer M_CN = M_NV + PW;
  localparam integer L_EMPTY = 0;
  localparam integer L_C = 1;
  localparam integer L_NU = L_C + TOF_C_W;
  localparam integer L_UM2 = L_NU + PW;
  localparam integer L_WA = L_UM2 + UM2_W;
  localparam integer L_VA = L_WA + CW;
  localparam integer L_UA = L_VA + CW;
  localparam integer L_NEG = L_UA + CW;
  localparam integer L_AXIS = L_NEG + 1;
  localparam integer L_ADD = L_AXIS + 2;
  localparam integer L_MULT = L_ADD + AO_ADD_W;
  localparam integer L_BAD = L_MULT + AO_MULT_W;
  localparam integer L_MARKER = L_BAD + 1;

  // ===========================================================================
  // Stages 5 to 16: reciprocals of |du|, |dv|, |dw|
  // ===========================================================================
  wire [MW-1:0] rdu_mant_s16, rdv_mant_s16, rdw_mant_s16;
  wire signed [EW-1:0] rdu_exp_s16, rdv_exp_s16, rdw_exp_s16;

  ao_recip u_recip_u (
      .clk        (clk),
      .rcp_in_mant(du_mant_s4),
      .rcp_in_exp (du_exp_s4),
      .rcp_mant   (rdu_mant_s16),
      .rcp_exp    (rdu_exp_s16)
  );

  ao_recip u_recip_v (
      .clk        (clk),
      .rcp_in_mant(dv_mant_s4),
      .rcp_in_exp (dv_exp_s4),
      .rcp_mant   (rdv_mant_s16),
      .rcp_exp    (rdv_exp_s16)
  );

  ao_recip u_recip_w (
      .clk        (clk),
      .rcp_in_mant(dw_mant_s4),
      .rcp_in_exp (dw_exp_s4),
      .rcp_mant   (rdw_mant_s16),
      .rcp_exp    (rdw_exp_s16)
  );

  // ===========================================================================
  // Stages 17 to 18: K = |du / dc| for the field-of-view clip
  // ===========================================================================
  wire [MW-1:0] du_mant_s16 = early_q[16][E_MANT+:MW];
  wire signed [EW-1:0] du_exp_s16 = early_q[16][E_EXP+:EW];
  wire signed [DW:0] xv_s16 = early_q[16][E_XV+:DW+1];
  wire signed [DW:0] xw_s16 = early_q[16][E_XW+:DW+1];

  wire [MW-1:0] kv_mant_s18, kw_mant_s18;
  wire signed [EW-1:0] kv_exp_s18, kw_exp_s18;
  wire kv_zero_s18, kw_zero_s18;

  ao_fmul u_mul_kv (
      .clk      (clk),
      .fm_a_mant(du_mant_s16),
      .fm_a_exp (du_exp_s16),
      .fm_a_zero(1'b0),
      .fm_b_mant(rdv_mant_s16),
      .fm_b_exp (rdv_exp_s16),
      .fm_b_zero(1'b0),
      .fm_mant  (kv_mant_s18),
      .fm_exp   (kv_exp_s18),
      .fm_zero  (kv_zero_s18)
  );

  ao_fmul u_mul_kw (
      .clk      (clk),
      .fm_a_mant(du_mant_s16),
      .fm_a_exp (du_exp_s16),
      .fm_a_zero(1'b0),
      .fm_b_mant(rdw_mant_s16),
      .fm_b_exp (rdw_exp_s16),
      .fm_b_zero(1'b0),
      .fm_mant  (kw_mant_s18),
      .fm_exp   (kw_exp_s18),
      .fm_zero  (kw_zero_s18)
  );

  // ===========================================================================
  // Stages 17 to 19: slopes sv, sw
  // ===========================================================================
  localparam integer SLOPE_PROD_W = DW + 1 + MW + 1;

  reg signed [SLOPE_PROD_W-1:0] sv_low_s17, sv_high_s17, sw_low_s17, sw_high_s17;
  reg signed [EW-1:0] slope_shift_s17, slope_shift_s18;
  reg signed [SHIFT_W-1:0] sv_prod_s18, sw_prod_s18;
  reg signed [AO_SLOPE_W-1:0] sv_s19, sw_s19;

  wire signed [SHIFT_W-1:0] sv_scaled = scale_shift(sv_prod_s18, slope_shift_s18);
  wire signed [SHIFT_W-1:0] sw_scaled = scale_shift(sw_prod_s18, slope_shift_s18);

  always @(posedge clk) begin
    sv_low_s17      <= xv_s16 * $signed({1'b0, rdu_mant_s16[12:0]});
    sv_high_s17     <= xv_s16 * $signed({1'b0, rdu_mant_s16[MW-1:13]});
    sw_low_s17      <= xw_s16 * $signed({1'b0, rdu_mant_s16[12:0]});
    sw_high_s17     <= xw_s16 * $signed({1'b0, rdu_mant_s16[MW-1:13]});
    slope_shift_s17 <= rdu_exp_s16 + 10'sd24;

    sv_prod_s18     <= (sv_high_s17 <<< 13) + sv_low_s17;
    sw_prod_s18     <= (sw_high_s17 <<< 13) + sw_low_s17;
    slope_shift_s18 <= slope_shift_s17;

    sv_s19          <= sv_scaled[AO_SLOPE_W-1:0];
    sw_s19          <= sw_scaled[AO_SLOPE_W-1:0];
  end

  // ===========================================================================
  // Stages 17 to 26: field-of-view clip
  // ===========================================================================
  wire signed [CW-1:0] va_s16 = long_q[16][L_VA+:CW];
  wire signed [CW-1:0] wa_s16 = long_q[16][L_WA+:CW];
  wire [PW-1:0] nv_s16 = mid_q[16][M_NV+:PW];
  wire [PW-1:0] nw_s16 = mid_q[16][M_NW+:PW];

  localparam integer CLIP_X_W = CW + 1;
  localparam integer CLIP_PROD_W = CLIP_X_W + MW + 1;

  reg signed [CLIP_X_W-1:0] v_first_s17, v_last_s17, w_first_s17, w_last_s17;
  reg signed [CLIP_X_W-1:0] v_first_s18, v_last_s18, w_first_s18, w_last_s18;
  reg signed [CLIP_PROD_W-1:0] v_first_low_s19, v_first_high_s19;
  reg signed [CLIP_PROD_W-1:0] v_last_low_s19, v_last_high_s19;
  reg signed [CLIP_PROD_W-1:0] w_first_low_s19, w_first_high_s19;
  reg signed [CLIP_PROD_W-1:0] w_last_low_s19, w_last_high_s19;
  reg signed [EW-1:0] kv_exp_s19, kw_exp_s19, kv_exp_s20, kw_exp_s20;
  reg signed [SHIFT_W-1:0] v_first_s20, v_last_s20, w_first_s20, w_last_s20;
  reg signed [SHIFT_W-1:0] v_first_s21, v_last_s21, w_first_s21, w_last_s21;

  always @(posedge clk) begin
    v_first_s17      <= -(1 <<< FW) - va_s16;
    v_last_s17       <= $signed({1'b0, nv_s16, {FW{1'b0}}}) - va_s16;
    w_first_s17      <= -(1 <<< FW) - wa_s16;
    w_last_s17       <= $signed({1'b0, nw_s16, {FW{1'b0}}}) - wa_s16;

    v_first_s18      <= v_first_s17;
    v_last_s18       <= v_last_s17;
    w_first_s18      <= w_first_s17;
    w_last_s18       <= w_last_s17;

    v_first_low_s19  <= v_first_s18 * $signed({1'b0, kv_mant_s18[12:0]});
    v_first_high_s19 <= v_first_s18 * $signed({1'b0, kv_mant_s18[MW-1:13]});
    v_last_low_s19   <= v_last_s18 * $signed({1'b0, kv_mant_s18[12:0]});
    v_last_high_s19  <= v_last_s18 * $signed({1'b0, kv_mant_s18[MW-1:13]});
    w_first_low_s19  <= w_first_s18 * $signed({1'b0, kw_mant_s18[12:0]});
    w_first_high_s19 <= w_first_s18 * $signed({1'b0, kw_mant_s18[MW-1:13]});
    w_last_low_s19   <= w_last_s18 * $signed({1'b0, kw_mant_s18[12:0]});
    w_last_high_s19  <= w_last_s18 * $signed({1'b0, kw_mant_s18[MW-1:13]});
    kv_exp_s19       <= kv_exp_s18;
    kw_exp_s19       <= kw_exp_s18;

    v_first_s20      <= (v_first_high_s19 <<< 13) + v_first_low_s19;
    v_last_s20       <= (v_last_high_s19 <<< 13) + v_last_low_s19;
    w_first_s20      <= (w_first_high_s19 <<< 13) + w_first_low_s19;
    w_last_s20       <= (w_last_high_s19 <<< 13) + w_last_low_s19;
    kv_exp_s20       <= kv_exp_s19;
    kw_exp_s20       <= kw_exp_s19;

    v_first_s21      <= scale_shift(v_first_s20, kv_exp_s20);
    v_last_s21       <= scale_shift(v_last_s20, kv_exp_s20);
    w_first_s21      <= scale_shift(w_first_s20, kw_exp_s20);
    w_last_s21       <= scale_shift(w_last_s20, kw_exp_s20);
  end

  // Saturate r, apply the direction and add ua
  function automatic signed [DW-1:0] plane_cross;
    input signed [SHIFT_W-1:0] value;
    input flip;
    input signed [CW-1:0] origin;
    reg signed [SHIFT_W-1:0] limited;
    reg signed [DW-1:0] offset;
    begin
      if (value < CLIP_MIN) limited = CLIP_MIN;
      else if (value > CLIP_MAX) limited = CLIP_MAX;
      else limited = value;
      offset = limited[DW-1:0];
      plane_cross = flip ? (origin - offset) : (origin + offset);
    end
  endfunction

  wire signed [CW-1:0] ua_s21 = long_q[21][L_UA+:CW];
  wire flip_v_s21 = mid_q[21][M_FLIP_V];
  wire flip_w_s21 = mid_q[21][M_FLIP_W];

  reg signed [DW-1:0] v_first_s22, v_last_s22, w_first_s22, w_last_s22;
  reg signed [DW-1:0] v_min_s23, v_max_s23, w_min_s23, w_max_s23;
  reg signed [BW-1:0] v_lo_s24, v_hi_s24, w_lo_s24, w_hi_s24;
  reg signed [BW-1:0] vw_lo_s25, vw_hi_s25;
  reg signed [BW-1:0] fov_lo_s26, fov_hi_s26;

  wire zero_v_s23 = mid_q[23][M_ZERO_V];
  wire zero_w_s23 = mid_q[23][M_ZERO_W];
  wire [PW-1:0] nu_last_s25 = long_q[25][L_NU+:PW];

  always @(posedge clk) begin
    v_first_s22 <= plane_cross(v_first_s21, flip_v_s21, ua_s21);
    v_last_s22  <= plane_cross(v_last_s21, flip_v_s21, ua_s21);
    w_first_s22 <= plane_cross(w_first_s21, flip_w_s21, ua_s21);
    w_last_s22  <= plane_cross(w_last_s21, flip_w_s21, ua_s21);

    v_min_s23   <= (v_first_s22 < v_last_s22) ? v_first_s22 : v_last_s22;
    v_max_s23   <= (v_first_s22 < v_last_s22) ? v_last_s22 : v_first_s22;
    w_min_s23   <= (w_first_s22 < w_last_s22) ? w_first_s22 : w_last_s22;
    w_max_s23   <= (w_first_s22 < w_last_s22) ? w_last_s22 : w_first_s22;

    // An axis with dc == 0 puts no bound on the range.
    v_lo_s24    <= zero_v_s23 ? BOUND_LOW : (v_min_s23 >>> FW) - 1;
    v_hi_s24    <= zero_v_s23 ? BOUND_HIGH : (v_max_s23 >>> FW) + 1;
    w_lo_s24    <= zero_w_s23 ? BOUND_LOW : (w_min_s23 >>> FW) - 1;
    w_hi_s24    <= zero_w_s23 ? BOUND_HIGH : (w_max_s23 >>> FW) + 1;

    vw_lo_s25   <= bound_max(v_lo_s24, w_lo_s24);
    vw_hi_s25   <= bound_min(v_hi_s24, w_hi_s24);

    fov_lo_s26  <= vw_lo_s25[BW-1] ? {BW{1'b0}} : vw_lo_s25;
    fov_hi_s26  <= bound_min(vw_hi_s25, $signed({{(BW - PW) {1'b0}}, nu_last_s25}));
  end

  // ===========================================================================
  // Stages 20 to 25: length factor L and its inverse IL
  // ===========================================================================
  localparam integer SQ_PROD_W = 2 * AO_SLOPE_W;

  reg signed [SQ_PROD_W-1:0] sv_sq_low_s20, sv_sq_high_s20, sw_sq_low_s20, sw_sq_high_s20;
  reg signed [AO_SLOPE_W-1:0] sv_s20, sw_s20;
  reg [SQ_PROD_W:0] sq_sum_s21;
  reg [14:0] q_s22;
  reg [AO_LEN_W-1:0] len_base_s23, ilen_base_s23;
  reg [10:0] len_delta_s23;
  reg signed [11:0] ilen_delta_s23;
  reg [8:0] q_frac_s23;
  reg [19:0] len_step_s24;
  reg signed [21:0] ilen_step_s24;
  reg [AO_LEN_W-1:0] len_base_s24, ilen_base_s24;
  reg [AO_LEN_W-1:0] len_s25, ilen_s25;

  wire [AO_LEN_W-1:0] rom_len_base, rom_ilen_base;
  wire [10:0] rom_len_delta;
  wire signed [11:0] rom_ilen_delta;

  ao_length_rom u_length_rom (
      .lrom_index     (q_s22[14:9]),
      .lrom_len_base  (rom_len_base),
      .lrom_len_delta (rom_len_delta),
      .lrom_ilen_base (rom_ilen_base),
      .lrom_ilen_delta(rom_ilen_delta)
  );

  // The slopes' sign bits cancel in the squares, so the low factor is
  // taken unsigned and the high factor signed.
  wire signed [SQ_PROD_W+1:0] sq_total = (sv_sq_high_s20 <<< 14) + sv_sq_low_s20
                                       + (sw_sq_high_s20 <<< 14) + sw_sq_low_s20;
  wire sq_over = |sq_sum_s21[SQ_PROD_W:49];

  always @(posedge clk) begin
    sv_sq_low_s20  <= sv_s19 * $signed({1'b0, sv_s19[13:0]});
    sv_sq_high_s20 <= sv_s19 * $signed(sv_s19[AO_SLOPE_W-1:14]);
    sw_sq_low_s20  <= sw_s19 * $signed({1'b0, sw_s19[13:0]});
    sw_sq_high_s20 <= sw_s19 * $signed(sw_s19[AO_SLOPE_W-1:14]);
    sv_s20         <= sv_s19;
    sw_s20         <= sw_s19;

    sq_sum_s21     <= sq_total[SQ_PROD_W:0];

    q_s22          <= sq_over ? Q_MAX : sq_sum_s21[48:34];

    len_base_s23   <= rom_len_base;
    len_delta_s23  <= rom_len_delta;
    ilen_base_s23  <= rom_ilen_base;
    ilen_delta_s23 <= rom_ilen_delta;
    q_frac_s23     <= q_s22[8:0];

    len_step_s24   <= len_delta_s23 * q_frac_s23;
    ilen_step_s24  <= ilen_delta_s23 * $signed({1'b0, q_frac_s23});
    len_base_s24   <= len_base_s23;
    ilen_base_s24  <= ilen_base_s23;

    len_s25        <= len_base_s24 + {6'd0, len_step_s24[19:9]};
    ilen_s25       <= ilen_base_s24 + {{4{ilen_step_s24[21]}}, ilen_step_s24[21:9]};
  end

  // ===========================================================================
  // Stages 26 to 30: TOF window clip
  // ===========================================================================
  localparam integer CI_PROD_W = TOF_C_W + 1 + 10;
  localparam integer CTR_W = TOF_C_W + 3;

  wire signed [TOF_C_W:0] tof_cn_s25 = mid_q[25][M_CN+:TOF_C_W+1];
  wire signed [UM2_W-1:0] um2_s27 = long_q[27][L_UM2+:UM2_W];
  wire neg_s25 = long_q[25][L_NEG];

  reg signed [CI_PROD_W-1:0] ci_low_s26, ci_high_s26;
  reg [AO_TOFREG_W+9-1:0] hw_low_s26, hw_high_s26;
  reg signed [AO_LEN_W:0] len_signed_s26;
  reg signed [CTR_W-1:0] ci_s27, ctr_s28;
  reg [AO_TOFREG_W-1:0] hw_s27, hw_s28;
  reg signed [CTR_W:0] ctr_lo_s29, ctr_hi_s29;
  reg signed [BW-1:0] tof_lo_s30, tof_hi_s30;
  reg signed [BW-1:0] fov_lo_s27, fov_hi_s27, fov_lo_s28, fov_hi_s28;
  reg signed [BW-1:0] fov_lo_s29, fov_hi_s29, fov_lo_s30, fov_hi_s30;

  wire signed [CI_PROD_W+9:0] ci_total = (ci_high_s26 <<< 9) + ci_low_s26;
  wire [AO_TOFREG_W+AO_LEN_W-1:0] hw_total = {hw_high_s26, 9'd0} + {8'd0, hw_low_s26};

  always @(posedge clk) begin
    ci_low_s26     <= tof_cn_s25 * $signed({1'b0, ilen_s25[8:0]});
    ci_high_s26    <= tof_cn_s25 * $signed({1'b0, ilen_s25[AO_LEN_W-1:9]});
    hw_low_s26     <= reg_tof_window * ilen_s25[8:0];
    hw_high_s26    <= reg_tof_window * ilen_s25[AO_LEN_W-1:9];
    len_signed_s26 <= neg_s25 ? -$signed({1'b0, len_s25}) : $signed({1'b0, len_s25});

    ci_s27         <= ci_total[16+:CTR_W];
    hw_s27         <= hw_total[16+:AO_TOFREG_W];

    ctr_s28        <= (um2_s27 <<< 1) + ci_s27;
    hw_s28         <= hw_s27;

    ctr_lo_s29     <= ctr_s28 - $signed({1'b0, hw_s28});
    ctr_hi_s29     <= ctr_s28 + $signed({1'b0, hw_s28});

    tof_lo_s30     <= (ctr_lo_s29 >>> 16) - 1;
    tof_hi_s30     <= (ctr_hi_s29 >>> 16) + 1;

    fov_lo_s27     <= fov_lo_s26;
    fov_hi_s27     <= fov_hi_s26;
    fov_lo_s28     <= fov_lo_s27;
    fov_hi_s28     <= fov_hi_s27;
    fov_lo_s29     <= fov_lo_s28;
    fov_hi_s29     <= fov_hi_s28;
    fov_lo_s30     <= fov_lo_s29;
    fov_hi_s30     <= fov_hi_s29;
  end

  // ===========================================================================
  // Stages 31 to 32: step range
  // ===========================================================================
  reg signed [BW-1:0] lo_s31, hi_s31;
  reg empty_s32;
  reg [PW-1:0] start_s32, steps_s32;

  wire early_empty_s31 = long_q[31][L_EMPTY];
  wire [BW-1:0] steps_wide = hi_s31 - lo_s31 + 1'b1;

  always @(posedge clk) begin
    lo_s31    <= tof_on ? bound_max(fov_lo_s30, tof_lo_s30) : fov_lo_s30;
    hi_s31    <= tof_on ? bound_min(fov_hi_s30, tof_hi_s30) : fov_hi_s30;

    empty_s32 <= early_empty_s31 || (lo_s31 > hi_s31);
    start_s32 <= lo_s31[PW-1:0];
    steps_s32 <= steps_wide[PW-1:0];
  end

  // ===========================================================================
  // Stages 33 to 38: start positions and TOF argument
  // ===========================================================================
  localparam integer DSTART_W = CW + 2;
  localparam integer TDIST_W = UM2_W + 1;
  localparam integer POS_PROD_W = DSTART_W + 15;
  localparam integer S0_PROD_W = TDIST_W + 10;
  localparam integer TARG_IN_W = TOF_C_W + 4;
  localparam integer TARG_PROD_W = TARG_IN_W + 13;
  localparam integer TSTEP_PROD_W = AO_LEN_W + 1 + 13;

  // Slopes, L and the signed L wait here for the range.
  reg signed [AO_SLOPE_W-1:0] sv_q[21:LAST];
  reg signed [AO_SLOPE_W-1:0] sw_q[21:LAST];
  reg [AO_LEN_W-1:0] len_q[26:38];
  reg signed [AO_LEN_W:0] len_signed_q[27:37];

  always @(posedge clk) begin : value_shift
    integer stage;
    sv_q[21] <= sv_s20;
    sw_q[21] <= sw_s20;
    len_q[26] <= len_s25;
    len_signed_q[27] <= len_signed_s26;
    for (stage = 22; stage <= LAST; stage = stage + 1) begin
      sv_q[stage] <= sv_q[stage-1];
      sw_q[stage] <= sw_q[stage-1];
    end
    for (stage = 27; stage <= 38; stage = stage + 1) len_q[stage] <= len_q[stage-1];
    for (stage = 28; stage <= 37; stage = stage + 1) len_signed_q[stage] <= len_signed_q[stage-1];
  end

  wire signed [CW-1:0] ua_s32 = long_q[32][L_UA+:CW];
  wire signed [UM2_W-1:0] um2_s32 = long_q[32][L_UM2+:UM2_W];
  wire neg_s32 = long_q[32][L_NEG];
  wire signed [CW-1:0] va_s35 = long_q[35][L_VA+:CW];
  wire signed [CW-1:0] wa_s35 = long_q[35][L_WA+:CW];
  wire signed [TOF_C_W-1:0] tof_c_s35 = long_q[35][L_C+:TOF_C_W];

  reg signed [DSTART_W-1:0] dstart_s33;
  reg signed [TDIST_W-1:0] tdist_s33;
  reg empty_s33, empty_s34, empty_s35, empty_s36, empty_s37, empty_s38;
  reg [PW-1:0] start_s33, start_s34, start_s35, start_s36, start_s37, start_s38;
  reg [PW-1:0] steps_s33, steps_s34, steps_s35, steps_s36, steps_s37, steps_s38;
  reg signed [POS_PROD_W-1:0] pv_low_s34, pv_high_s34, pw_low_s34, pw_high_s34;
  reg signed [S0_PROD_W-1:0] s0_low_s34, s0_high_s34;
  reg signed [POS_PROD_W+14:0] pv_sum_s35, pw_sum_s35;
  reg signed [S0_PROD_W+9:0] s0_sum_s35;
  reg signed [AO_POS_W-1:0] pv_s36, pw_s36, pv_s37, pw_s37, pv_s38, pw_s38;
  reg signed [TARG_IN_W-1:0] s0c_s36;
  reg signed [TARG_PROD_W-1:0] targ_low_s37, targ_high_s37;
  reg signed [TSTEP_PROD_W-1:0] tstep_low_s37, tstep_high_s37;
  reg signed [AO_TARG_W-1:0] targ_s38;
  reg signed [AO_TSTEP_W-1:0] tstep_s38;

  wire signed [DSTART_W-1:0] start_u = $signed(
      {{(DSTART_W - PW - FW) {1'b0}}, start_s32, {FW{1'b0}}}
  );
  wire signed [TDIST_W-1:0] start_um2 = $signed(
      {{(TDIST_W - PW - FW - 1) {1'b0}}, start_s32, {(FW + 1) {1'b0}}}
  );
  wire signed [POS_PROD_W+14:0] pv_offset = pv_sum_s35 >>> FW;
  wire signed [POS_PROD_W+14:0] pw_offset = pw_sum_s35 >>> FW;
  wire signed [S0_PROD_W+9:0] s0_value = s0_sum_s35 >>> (FW + 1);
  wire signed [TARG_PROD_W+12:0] targ_total = (targ_high_s37 <<< 12) + targ_low_s37;
  wire signed [TSTEP_PROD_W+12:0] tstep_total = (tstep_high_s37 <<< 12) + tstep_low_s37;
  wire signed [AO_SLOPE_W-1:0] sv_s33 = sv_q[33];
  wire signed [AO_SLOPE_W-1:0] sw_s33 = sw_q[33];
  wire [AO_LEN_W-1:0] len_s33 = len_q[33];
  wire signed [AO_LEN_W:0] len_signed_s36 = len_signed_q[36];

  always @(posedge clk) begin
    dstart_s33     <= start_u - ua_s32;
    tdist_s33      <= neg_s32 ? (um2_s32 - start_um2) : (start_um2 - um2_s32);
    empty_s33      <= empty_s32;
    start_s33      <= start_s32;
    steps_s33      <= steps_s32;

    pv_low_s34     <= dstart_s33 * $signed({1'b0, sv_s33[13:0]});
    pv_high_s34    <= dstart_s33 * $signed(sv_s33[AO_SLOPE_W-1:14]);
    pw_low_s34     <= dstart_s33 * $signed({1'b0, sw_s33[13:0]});
    pw_high_s34    <= dstart_s33 * $signed(sw_s33[AO_SLOPE_W-1:14]);
    s0_low_s34     <= tdist_s33 * $signed({1'b0, len_s33[8:0]});
    s0_high_s34    <= tdist_s33 * $signed({1'b0, len_s33[AO_LEN_W-1:9]});
    empty_s34      <= empty_s33;
    start_s34      <= start_s33;
    steps_s34      <= steps_s33;

    pv_sum_s35     <= (pv_high_s34 <<< 14) + pv_low_s34;
    pw_sum_s35     <= (pw_high_s34 <<< 14) + pw_low_s34;
    s0_sum_s35     <= (s0_high_s34 <<< 9) + s0_low_s34;
    empty_s35      <= empty_s34;
    start_s35      <= start_s34;
    steps_s35      <= steps_s34;

    pv_s36         <= (va_s35 <<< (AO_POS_FRAC - FW)) + $signed(pv_offset[AO_POS_W-1:0]);
    pw_s36         <= (wa_s35 <<< (AO_POS_FRAC - FW)) + $signed(pw_offset[AO_POS_W-1:0]);
    s0c_s36        <= $signed(s0_value[TARG_IN_W-1:0]) - tof_c_s35;
    empty_s36      <= empty_s35;
    start_s36      <= start_s35;
    steps_s36      <= steps_s35;

    targ_low_s37   <= s0c_s36 * $signed({1'b0, reg_tof_scale[11:0]});
    targ_high_s37  <= s0c_s36 * $signed({1'b0, reg_tof_scale[AO_TOFREG_W-1:12]});
    tstep_low_s37  <= len_signed_s36 * $signed({1'b0, reg_tof_scale[11:0]});
    tstep_high_s37 <= len_signed_s36 * $signed({1'b0, reg_tof_scale[AO_TOFREG_W-1:12]});
    pv_s37         <= pv_s36;
    pw_s37         <= pw_s36;
    empty_s37      <= empty_s36;
    start_s37      <= start_s36;
    steps_s37      <= steps_s36;

    targ_s38       <= tof_on ? targ_total[16+:AO_TARG_W] : {AO_TARG_W{1'b0}};
    tstep_s38      <= tof_on ? tstep_total[16+:AO_TSTEP_W] : {AO_TSTEP_W{1'b0}};
    pv_s38         <= pv_s37;
    pw_s38         <= pw_s37;
    empty_s38      <= empty_s37;
    start_s38      <= start_s37;
    steps_s38      <= steps_s37;
  end

  // ===========================================================================
  // Stage 38: record
  // ===========================================================================
  wire [LONG_W-1:0] long_s38 = long_q[LAST];
  wire marker_s38 = long_s38[L_MARKER];
  wire marker_bad_s38 = long_s38[L_BAD];
  wire [AO_REC_W-1:0] record_s38;

  assign record_s38[AO_REC_AXIS_LSB+:2]            = long_s38[L_AXIS+:2];
  assign record_s38[AO_REC_START_LSB+:AO_PLANE_W]  = start_s38;
  assign record_s38[AO_REC_STEPS_LSB+:AO_PLANE_W]  = steps_s38;
  assign record_s38[AO_REC_POSV_LSB+:AO_POS_W]     = pv_s38;
  assign record_s38[AO_REC_POSW_LSB+:AO_POS_W]     = pw_s38;
  assign record_s38[AO_REC_SLOPEV_LSB+:AO_SLOPE_W] = sv_q[LAST];
  assign record_s38[AO_REC_SLOPEW_LSB+:AO_SLOPE_W] = sw_q[LAST];
  assign record_s38[AO_REC_TARG_LSB+:AO_TARG_W]    = targ_s38;
  assign record_s38[AO_REC_TSTEP_LSB+:AO_TSTEP_W]  = tstep_s38;
  assign record_s38[AO_REC_MULT_LSB+:AO_MULT_W]    = long_s38[L_MULT+:AO_MULT_W];
  assign record_s38[AO_REC_ADD_LSB+:AO_ADD_W]      = long_s38[L_ADD+:AO_ADD_W];
  assign record_s38[AO_REC_LEN_LSB+:AO_LEN_W]      = len_q[LAST];

  wire pipe_out = valid_s[LAST];
  wire fifo_push = pipe_out && (marker_s38 || !empty_s38);
  assign drop = pipe_out && !marker_s38 && empty_s38;
  assign set_empty_pulse = drop;

  // Markers carry no record; it is zeroed to keep table contents out of it.
  wire [FIFO_W-1:0] fifo_wr_data = {
    marker_s38, marker_bad_s38, marker_s38 ? {AO_REC_W{1'b0}} : record_s38
  };

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on UNUSEDSIGNAL */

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
