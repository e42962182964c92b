// =============================================================================
// ao_sorter_input.v : single stream screen and timeout
// =============================================================================
module ao_sorter_input (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    cfg_run,
    cfg_flush,
    cfg_ring_count,
    cfg_crystals,
    cfg_e_low,
    cfg_e_high,
    cfg_jump_max,
    cfg_resync_length,
    cfg_timeout,
    in_valid,
    in_ready,
    in_elem,
    in_quiet,
    mg_wait,
    in_count,
    in_idle
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer TIME_W = AO_SO_TIME_W;
  localparam integer CRC_DATA_W = AO_SO_SINGLE_W - AO_SO_CRC_W;
  localparam integer COUNT_W = AO_CI_SCREEN_COUNT;
  localparam integer RUN_W = AO_SO_RESYNC_W;

  // Output buffer holds every word in flight, so the pipeline never stalls
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_PTR_W = 2;
  localparam integer OUT_COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [AO_SO_SINGLE_W-1:0] s_axis_tdata;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  input wire cfg_run;
  input wire cfg_flush;
  input wire [AO_SO_RCOUNT_W-1:0] cfg_ring_count;
  input wire [AO_SO_CCOUNT_W-1:0] cfg_crystals;
  input wire [AO_SO_ENERGY_W-1:0] cfg_e_low;
  input wire [AO_SO_ENERGY_W-1:0] cfg_e_high;
  input wire [AO_SO_JUMP_W-1:0] cfg_jump_max;
  input wire [AO_SO_RESYNC_W-1:0] cfg_resync_length;
  input wire [AO_SO_TIMEOUT_W-1:0] cfg_timeout;

  output wire in_valid;
  input wire in_ready;
  output wire [AO_EL_W-1:0] in_elem;
  output reg in_quiet;
  input wire mg_wait;
  output reg [COUNT_W-1:0] in_count;
  output wire in_idle;

  // ---------------------------------------------------------------------------
  // Stream handshake
  // ---------------------------------------------------------------------------
  reg in_ready_en;
  reg in_valid_s1;
  reg in_valid_s2;
  reg [OUT_COUNT_W-1:0] in_out_count;

  wire [OUT_COUNT_W-1:0] in_in_flight;
  wire in_take;

  assign in_in_flight = in_out_count + {{(OUT_COUNT_W - 1) {1'b0}}, in_valid_s1} +
      {{(OUT_COUNT_W - 1) {1'b0}}, in_valid_s2};
  assign s_axis_tready = in_ready_en & cfg_run & (in_in_flight < OUT_DEPTH[OUT_COUNT_W-1:0]);
  assign in_take = s_axis_tvalid & s_axis_tready;

  // Ready stays low in reset and in the release cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_en <= 1'b0;
    end else begin
      in_ready_en <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: CRC, kind, range and energy
  // ---------------------------------------------------------------------------
  reg [AO_SO_SINGLE_W-1:0] in_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      in_word_s1 <= s_axis_tdata;
    end
  end

  wire [1:0] in_kind_s1;
  wire [AO_SO_RING_W-1:0] in_ring_s1;
  wire [AO_SO_INDEX_W-1:0] in_index_s1;
  wire [AO_SO_ENERGY_W-1:0] in_energy_s1;
  wire [TIME_W-1:0] in_time_s1;
  wire in_single_s1;
  wire [AO_SO_CRC_W-1:0] in_crc_s1;
  wire in_crc_bad_s1;
  wire in_kind_bad_s1;
  wire in_range_bad_s1;
  wire in_energy_bad_s1;
  wire [TIME_W-1:0] in_time_jump_s1;

  assign in_kind_s1   = in_word_s1[AO_SW_KIND_MSB:AO_SW_KIND_LSB];
  assign in_ring_s1   = in_word_s1[AO_SW_RING_MSB:AO_SW_RING_LSB];
  assign in_index_s1  = in_word_s1[AO_SW_INDEX_MSB:AO_SW_INDEX_LSB];
  assign in_energy_s1 = in_word_s1[AO_SW_ENERGY_MSB:AO_SW_ENERGY_LSB];
  assign in_time_s1   = in_word_s1[AO_SW_TIME_MSB:AO_SW_TIME_LSB];
  assign in_single_s1 = in_kind_s1 == AO_SW_KIND_SINGLE;

  // CRC-8 over bits 63:8
  ao_crc8 #(
      .DATA_W(CRC_DATA_W),
      .POLY  (AO_SO_CRC_POLY),
      .INIT  (AO_SO_CRC_INIT)
  ) u_crc (
      .crc_data (in_word_s1[AO_SO_SINGLE_W-1:AO_SO_CRC_W]),
      .crc_value(in_crc_s1)
  );

  assign in_crc_bad_s1 = in_crc_s1 != in_word_s1[AO_SW_CRC_MSB:AO_SW_CRC_LSB];
  assign in_kind_bad_s1 = in_kind_s1[1];
  assign in_range_bad_s1 = in_single_s1 & (({1'b0, in_ring_s1} >= cfg_ring_count) |
      ({1'b0, in_index_s1} >= cfg_crystals));
  assign in_energy_bad_s1 = in_single_s1 & ((in_energy_s1 < cfg_e_low) |
      (in_energy_s1 > cfg_e_high));

  // Upper end of the forward step, ready for the order check
  assign in_time_jump_s1 = in_time_s1 + {1'b0, cfg_jump_max};

  // ---------------------------------------------------------------------------
  // Stage 2: time order and class
  // ---------------------------------------------------------------------------
  reg in_single_s2;
  reg [AO_SO_RING_W-1:0] in_ring_s2;
  reg [AO_SO_INDEX_W-1:0] in_index_s2;
  reg [AO_SO_ENERGY_W-1:0] in_energy_s2;
  reg [TIME_W-1:0] in_time_s2;
  reg [TIME_W-1:0] in_time_jump_s2;
  reg in_crc_bad_s2;
  reg in_kind_bad_s2;
  reg in_range_bad_s2;
  reg in_energy_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s2 <= 1'b0;
    end else begin
      in_valid_s2 <= in_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (in_valid_s1) begin
      in_single_s2 <= in_single_s1;
      in_ring_s2 <= in_ring_s1;
      in_index_s2 <= in_index_s1;
      in_energy_s2 <= in_energy_s1;
      in_time_s2 <= in_time_s1;
      in_time_jump_s2 <= in_time_jump_s1;
      in_crc_bad_s2 <= in_crc_bad_s1;
      in_kind_bad_s2 <= in_kind_bad_s1;
      in_range_bad_s2 <= in_range_bad_s1;
      in_energy_bad_s2 <= in_energy_bad_s1;
    end
  end

  // Order state: last time in order, its upper step end, seeded flag and the
  // run of consecutive order failures
  reg in_seeded;
  reg [TIME_W-1:0] in_last_time;
  reg [TIME_W-1:0] in_last_jump;
  reg [RUN_W-1:0] in_fail_run;

  wire [TIME_W-1:0] in_since_last;
  wire [TIME_W-1:0] in_to_jump;
  wire in_reach_order;
  wire in_in_order;
  wire in_order_fail;
  wire in_run_full;
  wire in_resync;
  wire in_flush_clear;

  // In order when 0 <= d(time, T) and 0 <= d(T + JUMP_MAX, time)
  assign in_since_last = in_time_s2 - in_last_time;
  assign in_to_jump = in_last_jump - in_time_s2;
  assign in_reach_order = in_valid_s2 & ~in_crc_bad_s2 & ~in_kind_bad_s2 & ~in_range_bad_s2;
  assign in_in_order = ~in_seeded | (~in_since_last[TIME_W-1] & ~in_to_jump[TIME_W-1]);
  assign in_order_fail = in_reach_order & ~in_in_order;
  assign in_run_full = (in_fail_run + 1'b1) == cfg_resync_length;
  assign in_resync = in_order_fail & (cfg_resync_length != {RUN_W{1'b0}}) & in_run_full;

  // FLUSH unseeds only once the words taken before it have been screened
  assign in_flush_clear = cfg_flush & ~in_valid_s1 & ~in_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seeded <= 1'b0;
      in_last_time <= {TIME_W{1'b0}};
      in_last_jump <= {TIME_W{1'b0}};
      in_fail_run <= {RUN_W{1'b0}};
    end else if (in_flush_clear) begin
      in_seeded   <= 1'b0;
      in_fail_run <= {RUN_W{1'b0}};
    end else if (in_reach_order) begin
      if (in_in_order || in_resync) begin
        in_seeded <= 1'b1;
        in_last_time <= in_time_s2;
        in_last_jump <= in_time_jump_s2;
      end
      if (in_in_order || in_resync) begin
        in_fail_run <= {RUN_W{1'b0}};
      end else if (in_fail_run != {RUN_W{1'b1}}) begin
        in_fail_run <= in_fail_run + 1'b1;
      end
    end
  end

  // Class of the word, first failure wins
  wire in_pass_s2;
  wire [COUNT_W-1:0] in_class_s2;

  assign in_pass_s2 = in_reach_order & in_in_order & ~in_energy_bad_s2;

  assign in_class_s2[AO_CI_SINGLES] = in_pass_s2 & in_single_s2;
  assign in_class_s2[AO_CI_TIME_WORDS] = in_pass_s2 & ~in_single_s2;
  assign in_class_s2[AO_CI_CRC] = in_valid_s2 & in_crc_bad_s2;
  assign in_class_s2[AO_CI_KIND] = in_valid_s2 & ~in_crc_bad_s2 & in_kind_bad_s2;
  assign in_class_s2[AO_CI_RANGE] = in_valid_s2 & ~in_crc_bad_s2 & ~in_kind_bad_s2 &
      in_range_bad_s2;
  assign in_class_s2[AO_CI_ORDER] = in_order_fail;
  assign in_class_s2[AO_CI_ENERGY] = in_reach_order & in_in_order & in_energy_bad_s2;
  assign in_class_s2[AO_CI_TIMEOUTS] = 1'b0;
  assign in_class_s2[AO_CI_RESYNCS] = in_resync;

  // Screened element; a time word carries its time alone
  wire [AO_EL_W-1:0] in_elem_s2;

  assign in_elem_s2[AO_EL_TIME_LSB+:TIME_W] = in_time_s2;
  assign in_elem_s2[AO_EL_ENERGY_LSB+:AO_SO_ENERGY_W] = in_single_s2 ? in_energy_s2 :
      {AO_SO_ENERGY_W{1'b0}};
  assign in_elem_s2[AO_EL_INDEX_LSB+:AO_SO_INDEX_W] = in_single_s2 ? in_index_s2 :
      {AO_SO_INDEX_W{1'b0}};
  assign in_elem_s2[AO_EL_RING_LSB+:AO_SO_RING_W] = in_single_s2 ? in_ring_s2 :
      {AO_SO_RING_W{1'b0}};
  assign in_elem_s2[AO_EL_KIND_LSB+:2] = in_single_s2 ? AO_EL_KIND_SINGLE : AO_EL_KIND_TIME;

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  reg [AO_EL_W-1:0] in_out_mem[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] in_out_wr_ptr;
  reg [OUT_PTR_W-1:0] in_out_rd_ptr;

  wire in_push;
  wire in_pop;

  assign in_push  = in_pass_s2;
  assign in_valid = in_out_count != {OUT_COUNT_W{1'b0}};
  assign in_pop   = in_valid & in_ready;
  assign in_elem  = in_out_mem[in_out_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_out_wr_ptr <= {OUT_PTR_W{1'b0}};
      in_out_rd_ptr <= {OUT_PTR_W{1'b0}};
      in_out_count  <= {OUT_COUNT_W{1'b0}};
    end else begin
      if (in_push) begin
        in_out_wr_ptr <= in_out_wr_ptr + 1'b1;
      end
      if (in_pop) begin
        in_out_rd_ptr <= in_out_rd_ptr + 1'b1;
      end
      if (in_push && !in_pop) begin
        in_out_count <= in_out_count + 1'b1;
      end else if (in_pop && !in_push) begin
        in_out_count <= in_out_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_push) begin
      in_out_mem[in_out_wr_ptr] <= in_elem_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Timeout and quiet mark
  // ---------------------------------------------------------------------------
  reg [AO_SO_TIMEOUT_W-1:0] in_timer;

  wire [AO_SO_TIMEOUT_W-1:0] in_timer_next;
  wire in_timer_count;
  wire in_timer_done;

  assign in_timer_next = in_timer + 1'b1;
  assign in_timer_count = cfg_run & in_idle & mg_wait & ~in_quiet &
      (cfg_timeout != {AO_SO_TIMEOUT_W{1'b0}});
  assign in_timer_done = in_timer_count & (in_timer_next == cfg_timeout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_timer <= {AO_SO_TIMEOUT_W{1'b0}};
      in_quiet <= 1'b0;
    end else begin
      if (cfg_flush || in_pop || in_timer_done) begin
        in_timer <= {AO_SO_TIMEOUT_W{1'b0}};
      end else if (in_timer_count) begin
        in_timer <= in_timer_next;
      end
      if (cfg_flush || in_pop) begin
        in_quiet <= 1'b0;
      end else if (in_timer_done) begin
        in_quiet <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter pulses
  // ---------------------------------------------------------------------------
  // The timeout pulse can share a cycle with the class of a word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= {COUNT_W{1'b0}};
    end else begin
      in_count <= in_class_s2 | ({{(COUNT_W - 1) {1'b0}}, in_timer_done} << AO_CI_TIMEOUTS);
    end
  end

  assign in_idle = ~in_valid_s1 & ~in_valid_s2 & ~in_valid & (in_count == {COUNT_W{1'b0}});

endmodule
