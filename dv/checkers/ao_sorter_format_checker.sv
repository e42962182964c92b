// =============================================================================
// ao_sorter_format_checker.sv : output word, sequence and CRC assertions
// =============================================================================

module ao_sorter_format_checker #(
    parameter integer PI_W = 94
) (
    input wire            clk,
    input wire            rst_n,
    input wire            pr_valid,
    input wire            pr_ready,
    input wire [PI_W-1:0] pr_item,
    input wire [   127:0] m_axis_tdata,
    input wire            m_axis_tvalid,
    input wire            m_axis_tready,
    input wire            fmt_word,
    input wire            fmt_mark,
    input wire            fmt_end,
    input wire            fmt_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // Bit-serial CRC-8 over bits 127:8, written apart from the design's matrix
  function automatic [7:0] serial_crc(input [127:0] word);
    reg     [7:0] crc;
    reg           feedback;
    integer       data_bit;
    begin
      crc = AO_SO_CRC_INIT;
      for (data_bit = 127; data_bit >= 8; data_bit = data_bit - 1) begin
        feedback = crc[7] ^ word[data_bit];
        crc = {crc[6:0], 1'b0} ^ (feedback ? AO_SO_CRC_POLY : 8'h00);
      end
      serial_crc = crc;
    end
  endfunction

  wire       sent = m_axis_tvalid && m_axis_tready;
  wire       take = pr_valid && pr_ready;
  wire [1:0] sent_kind = m_axis_tdata[AO_OW_KIND_MSB:AO_OW_KIND_LSB];

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  a_valid_reset :
  assert property (@(posedge clk) after_reset |-> !m_axis_tvalid);

  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ));

  a_crc :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      m_axis_tvalid |-> m_axis_tdata[AO_OW_CRC_MSB:AO_OW_CRC_LSB] == serial_crc(
      m_axis_tdata
  ));

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      m_axis_tvalid |-> sent_kind == AO_OW_KIND_EVENT ||
      (sent_kind == AO_OW_KIND_MARKER &&
       m_axis_tdata[AO_OW_CODE_MSB:AO_OW_CODE_LSB] == AO_OW_CODE_TIME));

  // ---------------------------------------------------------------------------
  // Sequence count
  // ---------------------------------------------------------------------------
  reg [7:0] next_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_seq <= 8'd0;
    else if (sent) next_seq <= next_seq + 8'd1;
  end

  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      sent |-> m_axis_tdata[AO_OW_SEQ_MSB:AO_OW_SEQ_LSB] == next_seq);

  // ---------------------------------------------------------------------------
  // Pulses and END
  // ---------------------------------------------------------------------------
  a_word_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      fmt_word == (sent && sent_kind == AO_OW_KIND_EVENT));

  a_mark_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      fmt_mark == (sent && sent_kind == AO_OW_KIND_MARKER));

  a_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      fmt_end == (take && pr_item[AO_PI_KIND_LSB+:2] == AO_PI_KIND_END));

  // END is taken only once every earlier word has left
  a_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) fmt_end |-> !m_axis_tvalid);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) fmt_idle == !m_axis_tvalid);

endmodule

bind ao_sorter_format ao_sorter_format_checker #(
    .PI_W(AO_PI_W)
) u_format_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .pr_valid     (pr_valid),
    .pr_ready     (pr_ready),
    .pr_item      (pr_item),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .fmt_word     (fmt_word),
    .fmt_mark     (fmt_mark),
    .fmt_end      (fmt_end),
    .fmt_idle     (fmt_idle)
);
