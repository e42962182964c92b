// =============================================================================
// ao_motion_format.v : output words, output FIFO and credit return
// =============================================================================

module ao_motion_format (
    clk,
    rst_n,
    scr_valid,
    reb_valid,
    reb_marker,
    reb_drop,
    reb_word,
    m_axis_event_tdata,
    m_axis_event_tvalid,
    m_axis_event_tready,
    fmt_credit,
    fmt_count,
    fmt_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_motion_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer WORD_W = AO_MC_EVENT_W;
  localparam integer CRC_W = AO_MC_CRC_W;
  localparam integer CRC_DATA_W = WORD_W - CRC_W;
  localparam integer SEQ_W = AO_MC_SEQ_W;
  localparam integer PASS_W = AO_MC_PASS_W;
  localparam integer DEPTH = AO_MC_FIFO_DEPTH;
  localparam integer ADDR_W = AO_MC_FIFO_ADDR_W;
  localparam integer LEVEL_W = ADDR_W + 1;

  // Words between stage 0 and the FIFO write, at most the pipeline latency
  localparam integer FLIGHT_W = 7;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire scr_valid;

  input wire reb_valid;
  input wire reb_marker;
  input wire [1:0] reb_drop;
  input wire [PASS_W-1:0] reb_word;

  output wire [WORD_W-1:0] m_axis_event_tdata;
  output wire m_axis_event_tvalid;
  input wire m_axis_event_tready;

  output reg [1:0] fmt_credit;
  output reg [AO_FC_W-1:0] fmt_count;
  output wire fmt_idle;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    if ((DEPTH < AO_MC_FIFO_MIN_DEPTH) || (DEPTH != (1 << ADDR_W)) ||
        (AO_MC_PIPE_LATENCY + 1 >= (1 << FLIGHT_W))) begin : g_bad_depth
      ao_motion_format_fifo_depth_out_of_range u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 90: drops and sequence count
  // ---------------------------------------------------------------------------
  reg [SEQ_W-1:0] fmt_seq;

  wire fmt_write_s90;
  wire fmt_drop_s90;

  assign fmt_write_s90 = reb_valid & (reb_marker | (reb_drop == AO_MC_DROP_NONE));
  assign fmt_drop_s90  = reb_valid & ~reb_marker & (reb_drop != AO_MC_DROP_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_seq <= {SEQ_W{1'b0}};
    end else if (fmt_write_s90) begin
      fmt_seq <= fmt_seq + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 91: CRC-8 of the output word
  // ---------------------------------------------------------------------------
  reg fmt_write_s91;
  reg fmt_drop_s91;
  reg [1:0] fmt_drop_class_s91;
  reg [CRC_DATA_W-1:0] fmt_body_s91;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_write_s91 <= 1'b0;
      fmt_drop_s91 <= 1'b0;
      fmt_drop_class_s91 <= AO_MC_DROP_NONE;
    end else begin
      fmt_write_s91 <= fmt_write_s90;
      fmt_drop_s91 <= fmt_drop_s90;
      fmt_drop_class_s91 <= fmt_drop_s90 ? reb_drop : AO_MC_DROP_NONE;
    end
  end

  always @(posedge clk) begin
    if (fmt_write_s90) begin
      fmt_body_s91 <= {reb_word, fmt_seq};
    end
  end

  wire [CRC_W-1:0] fmt_crc_s91;

  ao_crc8 #(
      .DATA_W(CRC_DATA_W),
      .POLY  (AO_MC_CRC_POLY),
      .INIT  (AO_MC_CRC_INIT)
  ) u_crc (
      .crc_data (fmt_body_s91),
      .crc_value(fmt_crc_s91)
  );

  // ---------------------------------------------------------------------------
  // Stage 92: FIFO write, drop count and credit
  // ---------------------------------------------------------------------------
  reg fmt_write_s92;
  reg fmt_drop_s92;
  reg [1:0] fmt_drop_class_s92;
  reg [WORD_W-1:0] fmt_word_s92;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_write_s92 <= 1'b0;
      fmt_drop_s92 <= 1'b0;
      fmt_drop_class_s92 <= AO_MC_DROP_NONE;
    end else begin
      fmt_write_s92 <= fmt_write_s91;
      fmt_drop_s92 <= fmt_drop_s91;
      fmt_drop_class_s92 <= fmt_drop_class_s91;
    end
  end

  always @(posedge clk) begin
    if (fmt_write_s91) begin
      fmt_word_s92 <= {fmt_body_s91, fmt_crc_s91};
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  // The RAM read register is the output register. It holds between reads, so
  // a word waits there until the transfer and the next read is issued in the
  // cycle of the transfer.
  reg [ADDR_W-1:0] fmt_wr_ptr;
  reg [ADDR_W-1:0] fmt_rd_ptr;
  reg [LEVEL_W-1:0] fmt_level;
  reg fmt_out_valid;

  wire fmt_read;
  wire fmt_sent;
  wire [WORD_W-1:0] fmt_out_word;

  assign fmt_sent = fmt_out_valid & m_axis_event_tready;
  assign fmt_read = (fmt_level != {LEVEL_W{1'b0}}) & (~fmt_out_valid | m_axis_event_tready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_wr_ptr <= {ADDR_W{1'b0}};
      fmt_rd_ptr <= {ADDR_W{1'b0}};
      fmt_level <= {LEVEL_W{1'b0}};
      fmt_out_valid <= 1'b0;
    end else begin
      if (fmt_write_s92) begin
        fmt_wr_ptr <= fmt_wr_ptr + 1'b1;
      end
      if (fmt_read) begin
        fmt_rd_ptr <= fmt_rd_ptr + 1'b1;
      end
      fmt_level <= fmt_level + {{(LEVEL_W - 1) {1'b0}}, fmt_write_s92} -
          {{(LEVEL_W - 1) {1'b0}}, fmt_read};
      if (fmt_read) begin
        fmt_out_valid <= 1'b1;
      end else if (fmt_sent) begin
        fmt_out_valid <= 1'b0;
      end
    end
  end

  ao_ram_1r1w #(
      .WIDTH  (WORD_W),
      .DEPTH  (DEPTH),
      .LATENCY(1)
  ) u_fifo (
      .clk        (clk),
      .ram_rd_en  (fmt_read),
      .ram_rd_addr(fmt_rd_ptr),
      .ram_rd_data(fmt_out_word),
      .ram_wr_en  (fmt_write_s92),
      .ram_wr_addr(fmt_wr_ptr),
      .ram_wr_data(fmt_word_s92),
      .ram_wr_mask({WORD_W{1'b1}})
  );

  assign m_axis_event_tdata  = fmt_out_word;
  assign m_axis_event_tvalid = fmt_out_valid;

  // ---------------------------------------------------------------------------
  // Credit return and counter pulses
  // ---------------------------------------------------------------------------
  wire fmt_sent_marker;

  assign fmt_sent_marker = fmt_out_word[AO_MW_KIND_MSB:AO_MW_KIND_LSB] == AO_MW_KIND_MARKER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_credit <= 2'd0;
      fmt_count  <= {AO_FC_W{1'b0}};
    end else begin
      fmt_credit <= {1'b0, fmt_read} + {1'b0, fmt_drop_s92};
      fmt_count[AO_FC_EVENTS] <= fmt_sent & ~fmt_sent_marker;
      fmt_count[AO_FC_MARKERS] <= fmt_sent & fmt_sent_marker;
      fmt_count[AO_FC_MISS] <= fmt_drop_s92 & (fmt_drop_class_s92 == AO_MC_DROP_MISS);
      fmt_count[AO_FC_AXIAL] <= fmt_drop_s92 & (fmt_drop_class_s92 == AO_MC_DROP_AXIAL);
      fmt_count[AO_FC_TOF] <= fmt_drop_s92 & (fmt_drop_class_s92 == AO_MC_DROP_TOF);
    end
  end

  // ---------------------------------------------------------------------------
  // Words in flight and idle
  // ---------------------------------------------------------------------------
  reg [FLIGHT_W-1:0] fmt_in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_in_flight <= {FLIGHT_W{1'b0}};
    end else begin
      fmt_in_flight <= fmt_in_flight + {{(FLIGHT_W - 1) {1'b0}}, scr_valid} -
          {{(FLIGHT_W - 1) {1'b0}}, fmt_write_s92 | fmt_drop_s92};
    end
  end

  assign fmt_idle = (fmt_in_flight == {FLIGHT_W{1'b0}}) & (fmt_level == {LEVEL_W{1'b0}}) &
      ~fmt_out_valid & (fmt_credit == 2'd0) & (fmt_count == {AO_FC_W{1'b0}});

endmodule
