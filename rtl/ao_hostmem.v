// =============================================================================
// ao_hostmem.v : AXI4 image and accumulator port
// =============================================================================
module ao_hostmem (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    ctl_state,
    ctl_cmd_pending,
    hm_img_rd_en,
    hm_img_rd_addr,
    hm_img_wr_en,
    hm_img_wr_addr,
    hm_img_wr_data,
    hm_img_wr_mask,
    hm_acc_rd_en,
    hm_acc_rd_addr,
    hm_acc_wr_en,
    hm_acc_wr_addr,
    hm_acc_wr_data,
    hm_acc_wr_mask,
    img_rd_data,
    acc_rd_data,
    hm_burst_open,
    hm_acc_write_nonzero
);

  parameter integer NX = 32;
  parameter integer NY = 32;
  parameter integer NZ = 16;
  parameter integer BANKS = 16;
  parameter integer RAM_LATENCY = 1;
  parameter integer SENS = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer NVOX = NX * NY * NZ;
  localparam integer BANK_AW = $clog2(NVOX / BANKS);
  localparam integer STRB_W = AO_BEAT_W / 8;
  localparam integer BEAT_ADDR_W = AO_AXI_ADDR_W - 5;
  localparam integer INDEX_W = BEAT_ADDR_W - 1;
  localparam integer IMG_BEATS = NVOX / AO_BEAT_VOXELS;
  localparam integer ACC_BEATS = NVOX / 8;
  localparam integer ACC_VOXELS = 8;
  localparam integer ROT_W = 4;
  localparam integer NY_LAST = NY - 1;
  localparam [INDEX_W-1:0] IMG_LIMIT = IMG_BEATS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] ACC_LIMIT = ACC_BEATS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] NY_MASK = NY_LAST[INDEX_W-1:0];
  localparam integer SHIFT_Y = $clog2(NX) - 4;
  localparam integer SHIFT_Z = $clog2(NX) + $clog2(NY) - 4;
  localparam integer LEN_W = 8;
  localparam integer COUNT_W = LEN_W + 1;
  localparam integer FIFO_DEPTH = RAM_LATENCY + 2;
  localparam integer FIFO_AW = 2;
  localparam integer FIFO_CW = 3;
  localparam integer ENTRY_W = AO_BEAT_W + 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input clk;
  input rst_n;

  input [AO_AXI_ID_W-1:0] s_axi_awid;
  // Address bits 4:0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [AO_AXI_ADDR_W-1:0] s_axi_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LEN_W-1:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [AO_BEAT_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  // Beats are counted against AWLEN, so WLAST is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axi_wvalid;
  output s_axi_wready;
  output [AO_AXI_ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [AO_AXI_ID_W-1:0] s_axi_arid;
  // Address bits 4:0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [AO_AXI_ADDR_W-1:0] s_axi_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LEN_W-1:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  output [AO_AXI_ID_W-1:0] s_axi_rid;
  output [AO_BEAT_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  input [2:0] ctl_state;
  input ctl_cmd_pending;

  output [BANKS-1:0] hm_img_rd_en;
  output [BANKS*BANK_AW-1:0] hm_img_rd_addr;
  output [BANKS-1:0] hm_img_wr_en;
  output [BANKS*BANK_AW-1:0] hm_img_wr_addr;
  output [BANKS*AO_VOXEL_W-1:0] hm_img_wr_data;
  output [BANKS*AO_VOXEL_W-1:0] hm_img_wr_mask;
  output [BANKS-1:0] hm_acc_rd_en;
  output [BANKS*BANK_AW-1:0] hm_acc_rd_addr;
  output [BANKS-1:0] hm_acc_wr_en;
  output [BANKS*BANK_AW-1:0] hm_acc_wr_addr;
  output [BANKS*AO_ACC_W-1:0] hm_acc_wr_data;
  output [BANKS*AO_ACC_W-1:0] hm_acc_wr_mask;
  input [BANKS*AO_VOXEL_W-1:0] img_rd_data;
  input [BANKS*AO_ACC_W-1:0] acc_rd_data;
  output hm_burst_open;
  output hm_acc_write_nonzero;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // An instance of a module that does not exist stops elaboration, which
  // Verilog-2005 has no system task for.
  generate
    if (BANKS != 16) begin : g_bad_banks
      ao_hostmem_banks_must_be_16 u_stop ();
    end
    if ((RAM_LATENCY != 1) && (RAM_LATENCY != 2)) begin : g_bad_latency
      ao_hostmem_latency_must_be_1_or_2 u_stop ();
    end
  endgenerate

  // ===========================================================================
  // Burst acceptance
  // ===========================================================================
  reg live_q;
  reg open_q;
  reg write_q;
  reg burst_err_q;
  reg prefer_write_q;
  reg [AO_AXI_ID_W-1:0] id_q;
  reg [LEN_W-1:0] len_q;
  reg [BEAT_ADDR_W-1:0] beat_addr_q;

  wire may_open = live_q && !open_q && !ctl_cmd_pending;
  wire take_aw = may_open && s_axi_awvalid && (prefer_write_q || !s_axi_arvalid);
  wire take_ar = may_open && s_axi_arvalid && !take_aw;
  wire in_idle = (ctl_state == AO_ST_IDLE);
  wire aw_bad = !in_idle || (s_axi_awsize != AO_SIZE_BEAT) || (s_axi_awburst != AO_BURST_INCR);
  wire ar_bad = !in_idle || (s_axi_arsize != AO_SIZE_BEAT) || (s_axi_arburst != AO_BURST_INCR);

  wire w_take;
  wire b_take;
  wire r_take;
  wire r_last_take;
  wire issue;

  assign s_axi_awready = take_aw;
  assign s_axi_arready = take_ar;

  // Ready outputs stay low in the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      write_q        <= 1'b0;
      burst_err_q    <= 1'b0;
      prefer_write_q <= 1'b1;
    end else if (take_aw) begin
      open_q         <= 1'b1;
      write_q        <= 1'b1;
      burst_err_q    <= aw_bad;
      prefer_write_q <= 1'b0;
    end else if (take_ar) begin
      open_q         <= 1'b1;
      write_q        <= 1'b0;
      burst_err_q    <= ar_bad;
      prefer_write_q <= 1'b1;
    end else if (b_take || r_last_take) begin
      open_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_aw) begin
      id_q  <= s_axi_awid;
      len_q <= s_axi_awlen;
    end else if (take_ar) begin
      id_q  <= s_axi_arid;
      len_q <= s_axi_arlen;
    end
  end

  // Beat address, advanced by every W beat or read issue
  always @(posedge clk) begin
    if (take_aw) begin
      beat_addr_q <= s_axi_awaddr[AO_AXI_ADDR_W-1:5];
    end else if (take_ar) begin
      beat_addr_q <= s_axi_araddr[AO_AXI_ADDR_W-1:5];
    end else if (w_take || issue) begin
      beat_addr_q <= beat_addr_q + 1'b1;
    end
  end

  assign hm_burst_open = open_q;

  // ===========================================================================
  // Beat decode
  // ===========================================================================
  wire                        beat_acc = beat_addr_q[BEAT_ADDR_W-1];
  wire [         INDEX_W-1:0] beat_index = beat_addr_q[INDEX_W-1:0];
  wire                        img_in_range = (SENS == 0) && !beat_acc && (beat_index < IMG_LIMIT);
  wire                        acc_in_range = beat_acc && (beat_index < ACC_LIMIT);
  wire                        beat_ok = !burst_err_q && (img_in_range || acc_in_range);
  wire [         INDEX_W-1:0] beat_group = beat_acc ? (beat_index >> 1) : beat_index;
  wire                        beat_half = beat_index[0];

  // Rotation (2y + 4z) mod 16 of the first voxel of the group; only the low
  // bits of y and z reach it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         INDEX_W-1:0] group_y = (beat_group >> SHIFT_Y) & NY_MASK;
  wire [         INDEX_W-1:0] group_z = beat_group >> SHIFT_Z;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           ROT_W-1:0] beat_rot = {group_y[2:0], 1'b0} + {group_z[1:0], 2'b00};
  wire [         BANK_AW-1:0] beat_word = beat_group[BANK_AW-1:0];

  // ===========================================================================
  // Write path
  // ===========================================================================
  reg  [         COUNT_W-1:0] w_count_q;
  reg                         w_done_q;
  reg                         w_err_q;
  reg                         bvalid_q;

  reg  [           BANKS-1:0] img_wr_en_s1;
  reg  [           BANKS-1:0] acc_wr_en_s1;
  reg  [         BANK_AW-1:0] wr_word_s1;
  reg  [BANKS*AO_VOXEL_W-1:0] img_wr_data_s1;
  reg  [BANKS*AO_VOXEL_W-1:0] img_wr_mask_s1;
  reg  [  BANKS*AO_ACC_W-1:0] acc_wr_data_s1;
  reg  [  BANKS*AO_ACC_W-1:0] acc_wr_mask_s1;
  reg                         acc_nonzero_s1;

  wire [       AO_BEAT_W-1:0] w_bit_mask;
  wire [           BANKS-1:0] acc_half_bank;
  wire [BANKS*AO_VOXEL_W-1:0] img_rot_data;
  wire [BANKS*AO_VOXEL_W-1:0] img_rot_mask;
  wire [  BANKS*AO_ACC_W-1:0] acc_rot_data;
  wire [  BANKS*AO_ACC_W-1:0] acc_rot_mask;
  wire [          STRB_W-1:0] byte_nonzero;

  assign s_axi_wready = live_q && open_q && write_q && !w_done_q;
  assign w_take = s_axi_wvalid && s_axi_wready;
  wire w_last_take = w_take && (w_count_q == {1'b0, len_q});

  genvar bank;
  genvar lane_byte;
  generate
    for (lane_byte = 0; lane_byte < STRB_W; lane_byte = lane_byte + 1) begin : g_strobe
      assign w_bit_mask[lane_byte*8+:8] = {8{s_axi_wstrb[lane_byte]}};
      assign byte_nonzero[lane_byte] = s_axi_wstrb[lane_byte] && (|s_axi_wdata[lane_byte*8+:8]);
    end

    // Bank b holds position (b - rot) mod 16 of the group
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_wr_bank
      localparam [ROT_W-1:0] BANK_ID = bank;
      wire [ROT_W-1:0] position = BANK_ID - beat_rot;
      wire [ROT_W-2:0] acc_voxel = position[ROT_W-2:0];

      assign img_rot_data[bank*AO_VOXEL_W+:AO_VOXEL_W] = s_axi_wdata[position*AO_VOXEL_W+:AO_VOXEL_W];
      assign img_rot_mask[bank*AO_VOXEL_W+:AO_VOXEL_W] = w_bit_mask[position*AO_VOXEL_W+:AO_VOXEL_W];
      assign acc_rot_data[bank*AO_ACC_W+:AO_ACC_W] = s_axi_wdata[acc_voxel*AO_ACC_W+:AO_ACC_W];
      assign acc_rot_mask[bank*AO_ACC_W+:AO_ACC_W] = w_bit_mask[acc_voxel*AO_ACC_W+:AO_ACC_W];
      assign acc_half_bank[bank] = (position[ROT_W-1] == beat_half);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= {COUNT_W{1'b0}};
      w_done_q  <= 1'b0;
      w_err_q   <= 1'b0;
      bvalid_q  <= 1'b0;
    end else if (take_aw) begin
      w_count_q <= {COUNT_W{1'b0}};
      w_done_q  <= 1'b0;
      w_err_q   <= 1'b0;
    end else begin
      if (w_take) begin
        w_count_q <= w_count_q + 1'b1;
        if (!beat_ok) begin
          w_err_q <= 1'b1;
        end
      end
      if (w_last_take) begin
        w_done_q <= 1'b1;
        bvalid_q <= 1'b1;
      end else if (b_take) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign b_take = bvalid_q && s_axi_bready;
  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bid = id_q;
  assign s_axi_bresp = (burst_err_q || w_err_q) ? AO_RESP_SLVERR : AO_RESP_OKAY;

  // Bank write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      img_wr_en_s1   <= {BANKS{1'b0}};
      acc_wr_en_s1   <= {BANKS{1'b0}};
      acc_nonzero_s1 <= 1'b0;
    end else begin
      img_wr_en_s1   <= {BANKS{w_take && beat_ok && !beat_acc}};
      acc_wr_en_s1   <= {BANKS{w_take && beat_ok && beat_acc}} & acc_half_bank;
      acc_nonzero_s1 <= w_take && beat_ok && beat_acc && (|byte_nonzero);
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      wr_word_s1     <= beat_word;
      img_wr_data_s1 <= img_rot_data;
      img_wr_mask_s1 <= img_rot_mask;
      acc_wr_data_s1 <= acc_rot_data;
      acc_wr_mask_s1 <= acc_rot_mask;
    end
  end

  assign hm_img_wr_en = img_wr_en_s1;
  assign hm_img_wr_addr = {BANKS{wr_word_s1}};
  assign hm_img_wr_data = img_wr_data_s1;
  assign hm_img_wr_mask = img_wr_mask_s1;
  assign hm_acc_wr_en = acc_wr_en_s1;
  assign hm_acc_wr_addr = {BANKS{wr_word_s1}};
  assign hm_acc_wr_data = acc_wr_data_s1;
  assign hm_acc_wr_mask = acc_wr_mask_s1;
  assign hm_acc_write_nonzero = acc_nonzero_s1;

  // ===========================================================================
  // Read issue
  // ===========================================================================
  // Every issued beat holds a credit until R takes it, and the output buffer
  // has a place for each credit, so a RAM read is never dropped.
  reg [COUNT_W-1:0] issue_count_q;
  reg               issue_done_q;
  reg [FIFO_CW-1:0] credit_q;

  assign issue = open_q && !write_q && !issue_done_q && (credit_q < FIFO_DEPTH[FIFO_CW-1:0]);
  wire issue_last = issue && (issue_count_q == {1'b0, len_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q <= {COUNT_W{1'b0}};
      issue_done_q  <= 1'b0;
    end else if (take_ar) begin
      issue_count_q <= {COUNT_W{1'b0}};
      issue_done_q  <= 1'b0;
    end else if (issue) begin
      issue_count_q <= issue_count_q + 1'b1;
      if (issue_last) begin
        issue_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {FIFO_CW{1'b0}};
    end else if (issue && !r_take) begin
      credit_q <= credit_q + 1'b1;
    end else if (!issue && r_take) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  wire issue_img = issue && beat_ok && !beat_acc;
  wire issue_acc = issue && beat_ok && beat_acc;

  assign hm_img_rd_en   = {BANKS{issue_img}};
  assign hm_img_rd_addr = {BANKS{beat_word}};
  assign hm_acc_rd_en   = {BANKS{issue_acc}} & acc_half_bank;
  assign hm_acc_rd_addr = {BANKS{beat_word}};

  // ===========================================================================
  // Read pipeline sideband
  // ===========================================================================
  reg [RAM_LATENCY-1:0] pipe_valid_q;
  reg [RAM_LATENCY-1:0] pipe_ok_q;
  reg [RAM_LATENCY-1:0] pipe_acc_q;
  reg [RAM_LATENCY-1:0] pipe_half_q;
  reg [RAM_LATENCY-1:0] pipe_last_q;
  reg [RAM_LATENCY*ROT_W-1:0] pipe_rot_q;

  generate
    if (RAM_LATENCY == 1) begin : g_pipe1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pipe_valid_q <= 1'b0;
        end else begin
          pipe_valid_q <= issue;
        end
      end

      always @(posedge clk) begin
        pipe_ok_q   <= beat_ok;
        pipe_acc_q  <= beat_acc;
        pipe_half_q <= beat_half;
        pipe_last_q <= issue_last;
        pipe_rot_q  <= beat_rot;
      end
    end else begin : g_pipe
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pipe_valid_q <= {RAM_LATENCY{1'b0}};
        end else begin
          pipe_valid_q <= {pipe_valid_q[RAM_LATENCY-2:0], issue};
        end
      end

      always @(posedge clk) begin
        pipe_ok_q   <= {pipe_ok_q[RAM_LATENCY-2:0], beat_ok};
        pipe_acc_q  <= {pipe_acc_q[RAM_LATENCY-2:0], beat_acc};
        pipe_half_q <= {pipe_half_q[RAM_LATENCY-2:0], beat_half};
        pipe_last_q <= {pipe_last_q[RAM_LATENCY-2:0], issue_last};
        pipe_rot_q  <= {pipe_rot_q[(RAM_LATENCY-1)*ROT_W-1:0], beat_rot};
      end
    end
  endgenerate

  wire                 ret_valid = pipe_valid_q[RAM_LATENCY-1];
  wire                 ret_ok = pipe_ok_q[RAM_LATENCY-1];
  wire                 ret_acc = pipe_acc_q[RAM_LATENCY-1];
  wire                 ret_half = pipe_half_q[RAM_LATENCY-1];
  wire                 ret_last = pipe_last_q[RAM_LATENCY-1];
  wire [    ROT_W-1:0] ret_rot = pipe_rot_q[(RAM_LATENCY-1)*ROT_W+:ROT_W];

  // ===========================================================================
  // Read return, bank order back to beat order
  // ===========================================================================
  wire [AO_BEAT_W-1:0] img_beat;
  wire [AO_BEAT_W-1:0] acc_beat;
  wire [AO_BEAT_W-1:0] ret_beat;

  genvar voxel;
  generate
    for (voxel = 0; voxel < AO_BEAT_VOXELS; voxel = voxel + 1) begin : g_img_ret
      localparam [ROT_W-1:0] VOXEL_ID = voxel;
      wire [ROT_W-1:0] source = VOXEL_ID + ret_rot;
      assign img_beat[voxel*AO_VOXEL_W+:AO_VOXEL_W] = img_rd_data[source*AO_VOXEL_W+:AO_VOXEL_W];
    end

    for (voxel = 0; voxel < ACC_VOXELS; voxel = voxel + 1) begin : g_acc_ret
      localparam [ROT_W-2:0] VOXEL_ID = voxel;
      wire [ROT_W-1:0] source = {ret_half, VOXEL_ID} + ret_rot;
      assign acc_beat[voxel*AO_ACC_W+:AO_ACC_W] = acc_rd_data[source*AO_ACC_W+:AO_ACC_W];
    end
  endgenerate

  assign ret_beat = !ret_ok ? {AO_BEAT_W{1'b0}} : (ret_acc ? acc_beat : img_beat);

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  reg [ENTRY_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] fifo_wr_q;
  reg [FIFO_AW-1:0] fifo_rd_q;
  reg [FIFO_CW-1:0] fifo_count_q;

  wire fifo_push = ret_valid;
  wire [ENTRY_W-1:0] fifo_head = fifo_q[fifo_rd_q];

  assign s_axi_rvalid = (fifo_count_q != {FIFO_CW{1'b0}});
  assign r_take = s_axi_rvalid && s_axi_rready;
  assign r_last_take = r_take && s_axi_rlast;
  assign s_axi_rdata = fifo_head[AO_BEAT_W-1:0];
  assign s_axi_rresp = fifo_head[AO_BEAT_W] ? AO_RESP_SLVERR : AO_RESP_OKAY;
  assign s_axi_rlast = fifo_head[AO_BEAT_W+1];
  assign s_axi_rid = id_q;

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= {ret_last, !ret_ok, ret_beat};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= {FIFO_AW{1'b0}};
      fifo_rd_q    <= {FIFO_AW{1'b0}};
      fifo_count_q <= {FIFO_CW{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= (fifo_wr_q == FIFO_DEPTH[FIFO_AW-1:0] - 1'b1) ? {FIFO_AW{1'b0}} : fifo_wr_q + 1'b1;
      end
      if (r_take) begin
        fifo_rd_q <= (fifo_rd_q == FIFO_DEPTH[FIFO_AW-1:0] - 1'b1) ? {FIFO_AW{1'b0}} : fifo_rd_q + 1'b1;
      end
      if (fifo_push && !r_take) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (!fifo_push && r_take) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

endmodule
