// =============================================================================
// ao_motion_format_checker.sv : output stream, FIFO and credit return
// =============================================================================

module ao_motion_format_checker #(
    parameter integer COUNT_W  = 5,
    parameter integer DEPTH    = 128,
    parameter integer LEVEL_W  = 8,
    parameter integer FLIGHT_W = 7
) (
    input wire                clk,
    input wire                rst_n,
    input wire                reb_valid,
    input wire                reb_marker,
    input wire [         1:0] reb_drop,
    input wire [       127:0] m_axis_event_tdata,
    input wire                m_axis_event_tvalid,
    input wire                m_axis_event_tready,
    input wire                fmt_write_s92,
    input wire                fmt_drop_s92,
    input wire                fmt_read,
    input wire [ LEVEL_W-1:0] fmt_level,
    input wire [FLIGHT_W-1:0] fmt_in_flight,
    input wire [         1:0] fmt_credit,
    input wire                fmt_idle,
    input wire [ COUNT_W-1:0] fmt_count
);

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
      crc = 8'hFF;
      for (data_bit = 127; data_bit >= 8; data_bit = data_bit - 1) begin
        feedback = crc[7] ^ word[data_bit];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
      serial_crc = crc;
    end
  endfunction

  wire sent = m_axis_event_tvalid && m_axis_event_tready;

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_valid_reset :
  assert property (@(posedge clk) (!rst_n || after_reset) |-> !m_axis_event_tvalid);

  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_event_tvalid && !m_axis_event_tready |=> m_axis_event_tvalid && $stable(
      m_axis_event_tdata
  ));

  a_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_event_tvalid |-> m_axis_event_tdata[7:0] == serial_crc(
      m_axis_event_tdata
  ));

  reg [7:0] next_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_seq <= 8'd0;
    else if (sent) next_seq <= next_seq + 8'd1;
  end

  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_event_tvalid |-> m_axis_event_tdata[15:8] == next_seq);

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  a_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reb_valid && reb_marker |-> reb_drop == 2'd0);

  a_one_fate :
  assert property (@(posedge clk) disable iff (!rst_n) !(fmt_write_s92 && fmt_drop_s92));

  a_flight_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_write_s92 || fmt_drop_s92 |-> fmt_in_flight != '0);

  // ---------------------------------------------------------------------------
  // FIFO and credit
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_write_s92 |-> int'(fmt_level) < DEPTH);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fmt_level) <= DEPTH);

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_read |-> fmt_level != '0);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_credit == $past(
      {1'b0, fmt_read} + {1'b0, fmt_drop_s92}
  ));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_idle |-> !m_axis_event_tvalid && fmt_level == '0 && fmt_in_flight == '0);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Drops and sent words are counted once, in their class
  // ---------------------------------------------------------------------------
  wire [2:0] drops = fmt_count[AO_FC_TOF:AO_FC_MISS];
  wire drop_s90 = reb_valid && !reb_marker && (reb_drop != AO_MC_DROP_NONE);

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drops));

  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_s90 |-> ##3 drops == (3'b001 << ($past(reb_drop, 3) - 2'd1)));

  a_sent_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent |=> $onehot(fmt_count[AO_FC_MARKERS:AO_FC_EVENTS]));

endmodule

bind ao_motion_format ao_motion_format_checker #(
    .DEPTH   (DEPTH),
    .LEVEL_W (LEVEL_W),
    .FLIGHT_W(FLIGHT_W)
) u_format_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .reb_valid          (reb_valid),
    .reb_marker         (reb_marker),
    .reb_drop           (reb_drop),
    .m_axis_event_tdata (m_axis_event_tdata),
    .m_axis_event_tvalid(m_axis_event_tvalid),
    .m_axis_event_tready(m_axis_event_tready),
    .fmt_write_s92      (fmt_write_s92),
    .fmt_drop_s92       (fmt_drop_s92),
    .fmt_read           (fmt_read),
    .fmt_level          (fmt_level),
    .fmt_in_flight      (fmt_in_flight),
    .fmt_credit         (fmt_credit),
    .fmt_idle           (fmt_idle),
    .fmt_count          (fmt_count)
);
