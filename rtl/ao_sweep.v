// =============================================================================
// ao_sweep.v : update sweep, accumulator clear and flush
// =============================================================================
module ao_sweep #(
    parameter integer NX          = 128,
    parameter integer NY          = 128,
    parameter integer NZ          = 96,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 2,
    parameter integer SENS        = 0,
    // derived, leave at their defaults
    parameter integer NVOX        = NX * NY * NZ,
    parameter integer BANK_AW     = $clog2(NVOX / BANKS)
) (
    clk,
    rst_n,
    ctl_sweep_start,
    ctl_sweep_mode,
    ctl_flush_go,
    reg_update_shift,
    reg_sens_scale,
    s_axis_invsens_tdata,
    s_axis_invsens_tvalid,
    s_axis_invsens_tready,
    s_axis_invsens_tlast,
    m_axis_image_tdata,
    m_axis_image_tvalid,
    m_axis_image_tready,
    m_axis_image_tlast,
    swp_img_rd_en,
    swp_img_rd_addr,
    swp_img_wr_en,
    swp_img_wr_addr,
    swp_img_wr_data,
    swp_img_wr_mask,
    swp_acc_rd_en,
    swp_acc_rd_addr,
    swp_acc_wr_en,
    swp_acc_wr_addr,
    swp_acc_wr_data,
    swp_acc_wr_mask,
    img_rd_data,
    acc_rd_data,
    swp_done,
    swp_frame_err,
    swp_update_sat_add,
    swp_flush_done,
    swp_flushing,
    swp_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire ctl_sweep_start;
  input wire [1:0] ctl_sweep_mode;
  input wire ctl_flush_go;
  input wire [5:0] reg_update_shift;
  input wire [31:0] reg_sens_scale;
  // inverse sensitivity in
  input wire [255:0] s_axis_invsens_tdata;
  input wire s_axis_invsens_tvalid;
  output wire s_axis_invsens_tready;
  input wire s_axis_invsens_tlast;
  // new image out
  output wire [255:0] m_axis_image_tdata;
  output wire m_axis_image_tvalid;
  input wire m_axis_image_tready;
  output wire m_axis_image_tlast;
  // image banks
  output wire [BANKS-1:0] swp_img_rd_en;
  output wire [BANKS*BANK_AW-1:0] swp_img_rd_addr;
  output wire [BANKS-1:0] swp_img_wr_en;
  output wire [BANKS*BANK_AW-1:0] swp_img_wr_addr;
  output wire [BANKS*16-1:0] swp_img_wr_data;
  output wire [BANKS*16-1:0] swp_img_wr_mask;
  // accumulator banks
  output wire [BANKS-1:0] swp_acc_rd_en;
  output wire [BANKS*BANK_AW-1:0] swp_acc_rd_addr;
  output wire [BANKS-1:0] swp_acc_wr_en;
  output wire [BANKS*BANK_AW-1:0] swp_acc_wr_addr;
  output wire [BANKS*32-1:0] swp_acc_wr_data;
  output wire [BANKS*32-1:0] swp_acc_wr_mask;
  input wire [BANKS*16-1:0] img_rd_data;
  input wire [BANKS*32-1:0] acc_rd_data;
  // status
  output reg swp_done;
  output reg swp_frame_err;
  output reg [4:0] swp_update_sat_add;
  output reg swp_flush_done;
  output wire swp_flushing;
  output wire swp_busy;

  // ===========================================================================
  // Sizes and latencies
  // ===========================================================================
  localparam integer BEATS = NVOX / AO_BEAT_VOXELS;
  localparam integer ROT_W = 4;
  localparam integer X_BITS = (NX > AO_BEAT_VOXELS) ? $clog2(NX / AO_BEAT_VOXELS) : 0;
  localparam integer Y_BITS = (NY > 1) ? $clog2(NY) : 0;
  localparam integer ADDR_WIDE = 32;
  localparam [BANK_AW-1:0] LAST_BEAT = BEATS[BANK_AW-1:0] - 1'b1;

  localparam integer UPDATE_LATENCY = 9;
  localparam integer SENS_LATENCY = 3 + AO_FNORM_LATENCY + AO_RECIP_LATENCY + AO_FMUL_LATENCY;
  localparam integer CORE_LATENCY = (SENS != 0) ? SENS_LATENCY : UPDATE_LATENCY;
  localparam integer PIPE_LATENCY = RAM_LATENCY + CORE_LATENCY;

  // Credits cover every beat from its read to its pop, so the output buffer
  // never fills and the read pipeline has no stall. The loop is the pipeline,
  // the buffer write, its read, the head queue and the credit return, four
  // cycles past PIPE_LATENCY, so fewer credits would cost beats.
  localparam integer FIFO_DEPTH = PIPE_LATENCY + 4;
  localparam integer FIFO_AW = $clog2(FIFO_DEPTH);
  localparam integer CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam [FIFO_AW-1:0] FIFO_LAST = FIFO_DEPTH[FIFO_AW-1:0] - 1'b1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = FIFO_DEPTH[CREDIT_W-1:0];
  localparam integer FIFO_W = AO_BEAT_W + 1;

  // Sweep states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_STREAM = 2'd1;
  localparam [1:0] ST_CLEAR = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  integer i;
  genvar gb;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // An instance of a module that does not exist stops elaboration, which
  // Verilog-2005 has no system task for.
  generate
    if (BANKS != AO_BEAT_VOXELS) begin : g_bad_banks
      ao_sweep_needs_16_banks u_stop ();
    end
    if ((NX % AO_BEAT_VOXELS) != 0) begin : g_bad_nx
      ao_sweep_needs_nx_multiple_of_16 u_stop ();
    end
  endgenerate

  // ===========================================================================
  // Control state
  // ===========================================================================
  reg [1:0] state;
  reg pass_mode;
  reg [BANK_AW-1:0] beat_addr;
  reg issue_done;
  reg input_ended;
  reg frame_bad;
  reg flush_hold;
  reg [CREDIT_W-1:0] credit;

  wire out_pop;
  wire out_pop_last;
  wire beat_last;
  wire can_issue;
  wire issue;
  wire invsens_take;
  wire early_last;
  wire missing_last;
  wire clear_write;
  wire flush_take;
  wire img_row_busy;

  assign beat_last = (beat_addr == LAST_BEAT);
  assign can_issue = (state == ST_STREAM) && !issue_done && (credit != {CREDIT_W{1'b0}})
      && !img_row_busy;
  assign invsens_take = can_issue && !input_ended && (SENS == 0);
  assign issue = can_issue && (input_ended || s_axis_invsens_tvalid || (SENS != 0));
  assign early_last = invsens_take && s_axis_invsens_tvalid && s_axis_invsens_tlast && !beat_last;
  assign missing_last = invsens_take && s_axis_invsens_tvalid && !s_axis_invsens_tlast && beat_last;
  assign clear_write = (state == ST_CLEAR);
  assign flush_take = (state == ST_FLUSH) && s_axis_invsens_tvalid;

  assign s_axis_invsens_tready = invsens_take || ((state == ST_FLUSH) && (SENS == 0));
  assign swp_busy = (state == ST_STREAM) || (state == ST_CLEAR);
  assign swp_flushing = (state == ST_FLUSH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      pass_mode      <= 1'b0;
      beat_addr      <= {BANK_AW{1'b0}};
      issue_done     <= 1'b0;
      input_ended    <= 1'b0;
      frame_bad      <= 1'b0;
      flush_hold     <= 1'b0;
      swp_done       <= 1'b0;
      swp_frame_err  <= 1'b0;
      swp_flush_done <= 1'b0;
    end else begin
      swp_done       <= 1'b0;
      swp_frame_err  <= 1'b0;
      swp_flush_done <= 1'b0;
      if (!ctl_flush_go) begin
        flush_hold <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          beat_addr   <= {BANK_AW{1'b0}};
          issue_done  <= 1'b0;
          input_ended <= 1'b0;
          frame_bad   <= 1'b0;
          if (ctl_sweep_start) begin
            pass_mode <= (ctl_sweep_mode == AO_SWEEP_PASS);
            state     <= (ctl_sweep_mode == AO_SWEEP_CLEAR) ? ST_CLEAR : ST_STREAM;
          end else if (ctl_flush_go && !flush_hold) begin
            state <= ST_FLUSH;
          end
        end
        ST_STREAM: begin
          if (issue) begin
            beat_addr <= beat_addr + 1'b1;
            if (beat_last) begin
              issue_done <= 1'b1;
            end
          end
          if (early_last) begin
            input_ended <= 1'b1;
          end
          if (early_last || missing_last) begin
            frame_bad <= 1'b1;
          end
          if (out_pop_last) begin
            state         <= ST_IDLE;
            swp_done      <= 1'b1;
            swp_frame_err <= frame_bad;
          end
        end
        ST_CLEAR: begin
          beat_addr <= beat_addr + 1'b1;
          if (beat_last) begin
            state    <= ST_IDLE;
            swp_done <= 1'b1;
          end
        end
        default: begin
          // the sens build has no stream to flush
          if ((flush_take && s_axis_invsens_tlast) || (SENS != 0)) begin
            state          <= ST_IDLE;
            swp_flush_done <= 1'b1;
            flush_hold     <= 1'b1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Bank rotation of the beat
  // ===========================================================================
  // Voxel j of beat k sits in bank (j + 2y + 4z) mod 16, and y and z are
  // fields of the beat address because NX and NY are powers of two.
  // only the low bits of the row and plane set the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_WIDE-1:0] beat_wide;
  wire [ADDR_WIDE-1:0] row_index;
  wire [ADDR_WIDE-1:0] plane_index;
  wire [ADDR_WIDE-1:0] row_in_plane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROT_W-1:0] rotation;

  assign beat_wide = {{(ADDR_WIDE - BANK_AW) {1'b0}}, beat_addr};
  assign row_index = beat_wide >> X_BITS;
  assign plane_index = beat_wide >> (X_BITS + Y_BITS);
  assign row_in_plane = row_index & (NY - 1);
  assign rotation = {row_in_plane[2:0], 1'b0} + {plane_index[1:0], 2'b00};

  // invsens voxel j goes to bank (j + rotation) mod 16
  reg [AO_BEAT_W-1:0] invsens_banked;
  reg [ROT_W-1:0] voxel_of_bank;

  always @(*) begin
    invsens_banked = {AO_BEAT_W{1'b0}};
    voxel_of_bank  = {ROT_W{1'b0}};
    for (i = 0; i < AO_BEAT_VOXELS; i = i + 1) begin
      voxel_of_bank = i[ROT_W-1:0] - rotation;
      invsens_banked[i*AO_VOXEL_W+:AO_VOXEL_W] =
          s_axis_invsens_tdata[voxel_of_bank*AO_VOXEL_W+:AO_VOXEL_W];
    end
  end

  // ===========================================================================
  // Bank reads and beat pipeline
  // ===========================================================================
  reg [PIPE_LATENCY:1] valid_pipe;
  reg [BANK_AW-1:0] addr_pipe[1:PIPE_LATENCY];
  reg [ROT_W-1:0] rot_pipe[1:PIPE_LATENCY];
  reg [PIPE_LATENCY:1] last_pipe;
  reg [PIPE_LATENCY:1] keep_pipe;
  reg [AO_BEAT_W-1:0] invsens_pipe[1:RAM_LATENCY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {PIPE_LATENCY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PIPE_LATENCY-1:1], issue};
    end
  end

  always @(posedge clk) begin
    addr_pipe[1] <= beat_addr;
    rot_pipe[1] <= rotation;
    last_pipe <= {last_pipe[PIPE_LATENCY-1:1], beat_last};
    keep_pipe <= {keep_pipe[PIPE_LATENCY-1:1], pass_mode || input_ended};
    invsens_pipe[1] <= invsens_banked;
    for (i = 2; i <= PIPE_LATENCY; i = i + 1) begin
      addr_pipe[i] <= addr_pipe[i-1];
      rot_pipe[i]  <= rot_pipe[i-1];
    end
    for (i = 2; i <= RAM_LATENCY; i = i + 1) begin
      invsens_pipe[i] <= invsens_pipe[i-1];
    end
  end

  wire               data_valid;
  wire [BANK_AW-1:0] data_addr;
  wire               out_valid;
  wire [BANK_AW-1:0] out_addr;
  wire [  ROT_W-1:0] out_rot;
  wire               out_keep;

  assign data_valid = valid_pipe[RAM_LATENCY];
  assign data_addr = addr_pipe[RAM_LATENCY];
  assign out_valid = valid_pipe[PIPE_LATENCY];
  assign out_addr = addr_pipe[PIPE_LATENCY];
  assign out_rot = rot_pipe[PIPE_LATENCY];
  assign out_keep = keep_pipe[PIPE_LATENCY];

  // A macro row holds four image words, and a row read on the edge that
  // writes it returns undefined data. An issue therefore waits a cycle when
  // the image write of that cycle falls in the row it would read, which can
  // only happen when reads were held back within the last PIPE_LATENCY cycles.
  localparam integer IMG_ROW_SHIFT = 2;

  assign img_row_busy = (SENS == 0) && out_valid && !out_keep
      && ((out_addr >> IMG_ROW_SHIFT) == (beat_addr >> IMG_ROW_SHIFT));

  // ===========================================================================
  // Per-bank datapath and bank ports
  // ===========================================================================
  wire [AO_BEAT_W-1:0] result_banked;
  wire [AO_BEAT_VOXELS-1:0] result_sat;

  generate
    if (SENS != 0) begin : g_sens
      wire [AO_MANT_W-1:0] scale_mant;
      wire signed [AO_EXP_W-1:0] scale_exp;
      wire scale_zero;

      // SENS_SCALE is static outside IDLE, so its norm runs free
      ao_fnorm #(
          .IN_W(32)
      ) u_norm_scale (
          .clk     (clk),
          .fn_value(reg_sens_scale),
          .fn_mant (scale_mant),
          .fn_exp  (scale_exp),
          .fn_zero (scale_zero)
      );

      for (gb = 0; gb < AO_BEAT_VOXELS; gb = gb + 1) begin : g_voxel
        ao_sweep_sens u_sens (
            .clk           (clk),
            .sen_acc       (acc_rd_data[gb*AO_ACC_W+:AO_ACC_W]),
            .sen_scale_mant(scale_mant),
            .sen_scale_exp (scale_exp),
            .sen_scale_zero(scale_zero),
            .sen_out       (result_banked[gb*AO_VOXEL_W+:AO_VOXEL_W])
        );
      end

      assign result_sat = {AO_BEAT_VOXELS{1'b0}};
      assign swp_img_rd_en = {BANKS{1'b0}};
      assign swp_img_wr_en = {BANKS{1'b0}};

      // the sens build has no image banks and takes no invsens stream
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_recon_inputs = ^{img_rd_data, reg_update_shift, s_axis_invsens_tdata,
                                   invsens_pipe[RAM_LATENCY], out_keep};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_recon
      for (gb = 0; gb < AO_BEAT_VOXELS; gb = gb + 1) begin : g_voxel
        ao_sweep_update u_update (
            .clk             (clk),
            .upd_x           (img_rd_data[gb*AO_VOXEL_W+:AO_VOXEL_W]),
            .upd_acc         (acc_rd_data[gb*AO_ACC_W+:AO_ACC_W]),
            .upd_inv         (invsens_pipe[RAM_LATENCY][gb*AO_VOXEL_W+:AO_VOXEL_W]),
            .upd_keep        (keep_pipe[RAM_LATENCY]),
            .reg_update_shift(reg_update_shift),
            .upd_x_new       (result_banked[gb*AO_VOXEL_W+:AO_VOXEL_W]),
            .upd_sat         (result_sat[gb])
        );
      end

      assign swp_img_rd_en = {BANKS{issue}};
      assign swp_img_wr_en = {BANKS{out_valid && !out_keep}};

      // the recon build reads no sens scale
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sens_inputs = ^reg_sens_scale;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // The accumulator is cleared a row of two words at a time, once the data of
  // the row's odd word has returned: the even word then and the odd word a
  // cycle later. A macro row read on the edge that writes it returns
  // undefined data, and reads run ahead in address order, so no clear then
  // meets a read of its own row.
  reg                clear_odd_q;
  reg  [BANK_AW-1:0] clear_odd_addr_q;
  wire               clear_even = data_valid && data_addr[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_odd_q <= 1'b0;
    end else begin
      clear_odd_q <= clear_even;
    end
  end

  always @(posedge clk) begin
    clear_odd_addr_q <= data_addr;
  end

  wire [BANK_AW-1:0] clear_addr = clear_odd_q ? clear_odd_addr_q : {data_addr[BANK_AW-1:1], 1'b0};

  assign swp_acc_rd_en   = {BANKS{issue}};
  assign swp_acc_wr_en   = {BANKS{clear_even || clear_odd_q || clear_write}};
  assign swp_img_rd_addr = {BANKS{beat_addr}};
  assign swp_acc_rd_addr = {BANKS{beat_addr}};
  assign swp_img_wr_addr = {BANKS{out_addr}};
  assign swp_acc_wr_addr = {BANKS{clear_write ? beat_addr : clear_addr}};
  assign swp_img_wr_data = result_banked;
  assign swp_img_wr_mask = {(BANKS * AO_VOXEL_W) {1'b1}};
  assign swp_acc_wr_data = {(BANKS * AO_ACC_W) {1'b0}};
  assign swp_acc_wr_mask = {(BANKS * AO_ACC_W) {1'b1}};

  // ===========================================================================
  // Saturation count
  // ===========================================================================
  reg [4:0] sat_total;

  always @(*) begin
    sat_total = 5'd0;
    for (i = 0; i < AO_BEAT_VOXELS; i = i + 1) begin
      sat_total = sat_total + {4'd0, result_sat[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_update_sat_add <= 5'd0;
    end else begin
      swp_update_sat_add <= out_valid ? sat_total : 5'd0;
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  // bank (j + rotation) mod 16 holds output voxel j
  reg [AO_BEAT_W-1:0] result_voxels;
  reg [ROT_W-1:0] bank_of_voxel;

  always @(*) begin
    result_voxels = {AO_BEAT_W{1'b0}};
    bank_of_voxel = {ROT_W{1'b0}};
    for (i = 0; i < AO_BEAT_VOXELS; i = i + 1) begin
      bank_of_voxel = i[ROT_W-1:0] + out_rot;
      result_voxels[i*AO_VOXEL_W+:AO_VOXEL_W] = result_banked[bank_of_voxel*AO_VOXEL_W+:AO_VOXEL_W];
    end
  end

  // The buffer is a RAM behind the wrapper, because the sens build's depth
  // passes the flop limit. Its read latency is hidden by a two-word head
  // queue, which a read enters only while the queue will have room for it.
  localparam integer HEAD_W = 2;
  localparam [HEAD_W-1:0] HEAD_FULL = 2'd2;

  reg [FIFO_AW-1:0] fifo_wr_ptr;
  reg [FIFO_AW-1:0] fifo_rd_ptr;
  reg [CREDIT_W-1:0] fifo_stored;
  reg fifo_rd_pending;
  reg [HEAD_W-1:0] head_fill;
  reg [FIFO_W-1:0] head_word[0:1];
  wire [FIFO_W-1:0] fifo_rd_data;
  wire [HEAD_W-1:0] head_kept;
  wire fifo_rd_en;

  // Words held, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CREDIT_W-1:0] fifo_count = fifo_stored + {{(CREDIT_W - 1) {1'b0}}, fifo_rd_pending}
      + {{(CREDIT_W - HEAD_W) {1'b0}}, head_fill};
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_kept = head_fill - {{(HEAD_W - 1) {1'b0}}, out_pop};
  assign fifo_rd_en = (fifo_stored != {CREDIT_W{1'b0}})
      && (head_kept + {{(HEAD_W - 1) {1'b0}}, fifo_rd_pending} < HEAD_FULL);

  ao_ram_1r1w #(
      .WIDTH  (FIFO_W),
      .DEPTH  (FIFO_DEPTH),
      .LATENCY(1)
  ) u_fifo_ram (
      .clk        (clk),
      .ram_rd_en  (fifo_rd_en),
      .ram_rd_addr(fifo_rd_ptr),
      .ram_rd_data(fifo_rd_data),
      .ram_wr_en  (out_valid),
      .ram_wr_addr(fifo_wr_ptr),
      .ram_wr_data({last_pipe[PIPE_LATENCY], result_voxels}),
      .ram_wr_mask({FIFO_W{1'b1}})
  );

  assign m_axis_image_tvalid = (head_fill != {HEAD_W{1'b0}});
  assign m_axis_image_tdata = head_word[0][AO_BEAT_W-1:0];
  assign m_axis_image_tlast = head_word[0][AO_BEAT_W];
  assign out_pop = m_axis_image_tvalid && m_axis_image_tready;
  assign out_pop_last = out_pop && m_axis_image_tlast;

  // Head queue
  always @(posedge clk) begin
    if (out_pop) begin
      head_word[0] <= head_word[1];
    end
    if (fifo_rd_pending) begin
      head_word[head_kept[0]] <= fifo_rd_data;
    end
  end

  // Pointers, counts and credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr     <= {FIFO_AW{1'b0}};
      fifo_rd_ptr     <= {FIFO_AW{1'b0}};
      fifo_stored     <= {CREDIT_W{1'b0}};
      fifo_rd_pending <= 1'b0;
      head_fill       <= {HEAD_W{1'b0}};
      credit          <= CREDIT_FULL;
    end else begin
      if (out_valid) begin
        fifo_wr_ptr <= (fifo_wr_ptr == FIFO_LAST) ? {FIFO_AW{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_rd_en) begin
        fifo_rd_ptr <= (fifo_rd_ptr == FIFO_LAST) ? {FIFO_AW{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      fifo_stored <= fifo_stored + {{(CREDIT_W - 1) {1'b0}}, out_valid}
          - {{(CREDIT_W - 1) {1'b0}}, fifo_rd_en};
      fifo_rd_pending <= fifo_rd_en;
      head_fill <= head_kept + {{(HEAD_W - 1) {1'b0}}, fifo_rd_pending};
      credit <= credit - {{(CREDIT_W - 1) {1'b0}}, issue} + {{(CREDIT_W - 1) {1'b0}}, out_pop};
    end
  end

endmodule
