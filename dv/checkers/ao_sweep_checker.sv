// =============================================================================
// ao_sweep_checker.sv : update sweep assertions
// =============================================================================
module ao_sweep_checker #(
    parameter integer BANKS        = 16,
    parameter integer FIFO_DEPTH   = 12,
    parameter integer PIPE_LATENCY = 10,
    parameter integer CREDIT_W     = 4
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ctl_sweep_start,
    input wire                  s_axis_invsens_tvalid,
    input wire                  s_axis_invsens_tready,
    input wire                  s_axis_invsens_tlast,
    input wire [         255:0] m_axis_image_tdata,
    input wire                  m_axis_image_tvalid,
    input wire                  m_axis_image_tready,
    input wire                  m_axis_image_tlast,
    input wire [     BANKS-1:0] swp_img_rd_en,
    input wire [     BANKS-1:0] swp_img_wr_en,
    input wire [     BANKS-1:0] swp_acc_rd_en,
    input wire [     BANKS-1:0] swp_acc_wr_en,
    input wire [  BANKS*32-1:0] swp_acc_wr_data,
    input wire                  swp_done,
    input wire                  swp_frame_err,
    input wire [           4:0] swp_update_sat_add,
    input wire                  swp_flush_done,
    input wire                  swp_flushing,
    input wire                  swp_busy,
    input wire                  pass_mode,
    input wire                  issue,
    input wire [  CREDIT_W-1:0] credit,
    input wire [  CREDIT_W-1:0] fifo_count,
    input wire [PIPE_LATENCY:1] valid_pipe
);

  localparam integer SAT_MAX = 16;

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_invsens_tready && !m_axis_image_tvalid);

  a_ready_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_invsens_tready && !m_axis_image_tvalid);

  // ===========================================================================
  // Streams
  // ===========================================================================
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_image_tvalid && !m_axis_image_tready |=> m_axis_image_tvalid
      && $stable(
      m_axis_image_tdata
  ) && $stable(
      m_axis_image_tlast
  ));

  a_input_only_when_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_invsens_tready |-> swp_busy || swp_flushing);

  a_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_image_tvalid && m_axis_image_tready && m_axis_image_tlast |=> swp_done);

  a_flush_ends_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      swp_flushing && s_axis_invsens_tvalid && s_axis_invsens_tready && s_axis_invsens_tlast
      |=> swp_flush_done && !swp_flushing);

  // ===========================================================================
  // Credits and output buffer
  // ===========================================================================
  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count + $countones(
      valid_pipe
  ) + credit == FIFO_DEPTH);

  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit != '0);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH);

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  a_image_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) swp_img_rd_en == '0 || swp_img_rd_en == '1);

  a_acc_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n) swp_acc_rd_en == '0 || swp_acc_rd_en == '1);

  a_acc_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      swp_acc_wr_en != '0 |-> swp_acc_wr_data == '0);

  a_pass_writes_no_image :
  assert property (@(posedge clk) disable iff (!rst_n) swp_img_wr_en != '0 |-> !pass_mode);

  a_banks_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !swp_busy && valid_pipe == '0 |-> swp_img_rd_en == '0 && swp_acc_rd_en == '0
      && swp_img_wr_en == '0 && swp_acc_wr_en == '0);

  // ===========================================================================
  // Status
  // ===========================================================================
  a_sat_range :
  assert property (@(posedge clk) disable iff (!rst_n) swp_update_sat_add <= SAT_MAX);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swp_done |=> !swp_done);

  a_frame_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) swp_frame_err |-> swp_done);

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(swp_busy && swp_flushing));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_sweep_start |-> !swp_busy && !swp_flushing);

endmodule

bind ao_sweep ao_sweep_checker #(
    .BANKS       (BANKS),
    .FIFO_DEPTH  (FIFO_DEPTH),
    .PIPE_LATENCY(PIPE_LATENCY),
    .CREDIT_W    (CREDIT_W)
) u_ao_sweep_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_sweep_start      (ctl_sweep_start),
    .s_axis_invsens_tvalid(s_axis_invsens_tvalid),
    .s_axis_invsens_tready(s_axis_invsens_tready),
    .s_axis_invsens_tlast (s_axis_invsens_tlast),
    .m_axis_image_tdata   (m_axis_image_tdata),
    .m_axis_image_tvalid  (m_axis_image_tvalid),
    .m_axis_image_tready  (m_axis_image_tready),
    .m_axis_image_tlast   (m_axis_image_tlast),
    .swp_img_rd_en        (swp_img_rd_en),
    .swp_img_wr_en        (swp_img_wr_en),
    .swp_acc_rd_en        (swp_acc_rd_en),
    .swp_acc_wr_en        (swp_acc_wr_en),
    .swp_acc_wr_data      (swp_acc_wr_data),
    .swp_done             (swp_done),
    .swp_frame_err        (swp_frame_err),
    .swp_update_sat_add   (swp_update_sat_add),
    .swp_flush_done       (swp_flush_done),
    .swp_flushing         (swp_flushing),
    .swp_busy             (swp_busy),
    .pass_mode            (pass_mode),
    .issue                (issue),
    .credit               (credit),
    .fifo_count           (fifo_count),
    .valid_pipe           (valid_pipe)
);
