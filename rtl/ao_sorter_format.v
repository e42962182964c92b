// =============================================================================
// ao_sorter_format.v : output event and mark words
// =============================================================================

module ao_sorter_format (
    clk,
    rst_n,
    cfg_mult,
    cfg_add,
    cfg_gate,
    pr_valid,
    pr_ready,
    pr_item,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    fmt_word,
    fmt_mark,
    fmt_end,
    fmt_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = AO_SO_EVENT_W;
  localparam integer CRC_W = AO_SO_CRC_W;
  localparam integer CRC_DATA_W = WORD_W - CRC_W;
  localparam integer SEQ_W = AO_OW_SEQ_MSB - AO_OW_SEQ_LSB + 1;
  localparam integer T48_W = AO_SO_TIME48_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_SO_MULT_W-1:0] cfg_mult;
  input wire [AO_SO_ADD_W-1:0] cfg_add;
  input wire [AO_SO_GATE_W-1:0] cfg_gate;

  input wire pr_valid;
  output wire pr_ready;
  input wire [AO_PI_W-1:0] pr_item;

  output wire [WORD_W-1:0] m_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  output wire fmt_word;
  output wire fmt_mark;
  output wire fmt_end;
  output wire fmt_idle;

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  reg fmt_valid;
  reg fmt_is_mark;
  reg [WORD_W-1:0] fmt_data;
  reg [SEQ_W-1:0] fmt_seq;

  wire [1:0] fmt_kind;
  wire fmt_item_end;
  wire fmt_free;
  wire fmt_load;
  wire [CRC_DATA_W-1:0] fmt_event_body;
  wire [CRC_DATA_W-1:0] fmt_mark_body;
  wire [CRC_DATA_W-1:0] fmt_body;
  wire [CRC_W-1:0] fmt_crc;

  assign fmt_kind = pr_item[AO_PI_KIND_LSB+:2];
  assign fmt_item_end = fmt_kind == AO_PI_KIND_END;

  // END waits until the last word has left, so its pulse marks a drained stream
  assign fmt_free = ~fmt_valid | m_axis_tready;
  assign pr_ready = fmt_item_end ? ~fmt_valid : fmt_free;
  assign fmt_load = pr_valid & pr_ready & ~fmt_item_end;
  assign fmt_end = pr_valid & pr_ready & fmt_item_end;

  // Bits 127:8 of the event word
  assign fmt_event_body = {
    AO_OW_KIND_EVENT,
    pr_item[AO_PI_RING_A_LSB+:AO_SO_RING_W],
    pr_item[AO_PI_INDEX_A_LSB+:AO_SO_INDEX_W],
    pr_item[AO_PI_RING_B_LSB+:AO_SO_RING_W],
    pr_item[AO_PI_INDEX_B_LSB+:AO_SO_INDEX_W],
    pr_item[AO_PI_TOF_LSB+:AO_SO_TOF_W],
    cfg_mult,
    cfg_add,
    cfg_gate,
    {(AO_OW_GATE_LSB - AO_OW_SEQ_MSB - 1) {1'b0}},
    fmt_seq
  };

  // Bits 127:8 of the time mark
  assign fmt_mark_body = {
    AO_OW_KIND_MARKER,
    AO_OW_CODE_TIME,
    {(AO_OW_CODE_LSB - AO_OW_TIME_MSB - 1) {1'b0}},
    pr_item[AO_PI_MARK_LSB+:T48_W],
    fmt_seq
  };

  assign fmt_body = (fmt_kind == AO_PI_KIND_MARK) ? fmt_mark_body : fmt_event_body;

  ao_crc8 #(
      .DATA_W(CRC_DATA_W),
      .POLY  (AO_SO_CRC_POLY),
      .INIT  (AO_SO_CRC_INIT)
  ) u_crc (
      .crc_data (fmt_body),
      .crc_value(fmt_crc)
  );

  // ---------------------------------------------------------------------------
  // Output register and sequence count
  // ---------------------------------------------------------------------------
  wire fmt_sent;

  assign fmt_sent = fmt_valid & m_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_valid   <= 1'b0;
      fmt_is_mark <= 1'b0;
      fmt_seq     <= {SEQ_W{1'b0}};
    end else begin
      if (fmt_load) begin
        fmt_valid   <= 1'b1;
        fmt_is_mark <= fmt_kind == AO_PI_KIND_MARK;
        fmt_seq     <= fmt_seq + 1'b1;
      end else if (fmt_sent) begin
        fmt_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fmt_load) begin
      fmt_data <= {fmt_body, fmt_crc};
    end
  end

  assign m_axis_tdata = fmt_data;
  assign m_axis_tvalid = fmt_valid;

  assign fmt_word = fmt_sent & ~fmt_is_mark;
  assign fmt_mark = fmt_sent & fmt_is_mark;
  assign fmt_idle = ~fmt_valid;

endmodule
