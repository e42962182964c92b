// =============================================================================
// ao_motion_format_checker.sv : output FIFO, drop and credit assertions
// =============================================================================
module ao_motion_format_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         reb_valid,
    input wire         reb_marker,
    input wire [  1:0] reb_drop,
    input wire [111:0] reb_word,
    input wire [127:0] m_axis_event_tdata,
    input wire         m_axis_event_tvalid,
    input wire         m_axis_event_tready,
    input wire [  1:0] fmt_credit,
    input wire [  4:0] fmt_count,
    input wire         fmt_write_s92,
    input wire         fmt_drop_s92,
    input wire         fmt_read,
    input wire [  7:0] fmt_level,
    input wire [  7:0] fmt_seq,
    input wire [127:0] fmt_word_s92
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [7:0] DEPTH = AO_MC_FIFO_DEPTH[7:0];

  wire send = m_axis_event_tvalid & m_axis_event_tready;
  wire write_s90 = reb_valid & (reb_marker | (reb_drop == AO_MC_DROP_NONE));
  wire drop_s90 = reb_valid & ~reb_marker & (reb_drop != AO_MC_DROP_NONE);
  wire [2:0] drops = fmt_count[AO_FC_TOF:AO_FC_MISS];

  // ---------------------------------------------------------------------------
  // FIFO and credit
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_write_s92 |-> fmt_level < DEPTH);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_level <= DEPTH);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_credit == {1'b0, $past(fmt_read)} + {1'b0, $past(fmt_drop_s92)});

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_event_tvalid && !m_axis_event_tready |=> m_axis_event_tvalid && $stable(
      m_axis_event_tdata
  ));

  // ---------------------------------------------------------------------------
  // Every word is written once or dropped once
  // ---------------------------------------------------------------------------
  a_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reb_valid && reb_marker |-> write_s90);

  a_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_s90 |-> ##2 fmt_write_s92 && !fmt_drop_s92
      && fmt_word_s92[127:8] == $past({reb_word, fmt_seq}, 2));

  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_s90 |-> ##3 drops == (3'b001 << ($past(reb_drop, 3) - 2'd1)));

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drops));

  a_sent_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |=> $onehot(fmt_count[AO_FC_MARKERS:AO_FC_EVENTS]));

  a_count_only_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      !send |=> fmt_count[AO_FC_MARKERS:AO_FC_EVENTS] == 2'd0);

endmodule

bind ao_motion_format ao_motion_format_checker u_ao_motion_format_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .reb_valid          (reb_valid),
    .reb_marker         (reb_marker),
    .reb_drop           (reb_drop),
    .reb_word           (reb_word),
    .m_axis_event_tdata (m_axis_event_tdata),
    .m_axis_event_tvalid(m_axis_event_tvalid),
    .m_axis_event_tready(m_axis_event_tready),
    .fmt_credit         (fmt_credit),
    .fmt_count          (fmt_count),
    .fmt_write_s92      (fmt_write_s92),
    .fmt_drop_s92       (fmt_drop_s92),
    .fmt_read           (fmt_read),
    .fmt_level          (fmt_level),
    .fmt_seq            (fmt_seq),
    .fmt_word_s92       (fmt_word_s92)
);
