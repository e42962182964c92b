// =============================================================================
// ao_sorter_regs.v : sorter registers, counters, run and flush
// =============================================================================
module ao_sorter_regs #(
    parameter integer INPUTS       = 4,
    parameter integer MULT_MAX     = 4,
    parameter integer OPENER_DEPTH = 32
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cfg_run,
    cfg_flush,
    cfg_window,
    cfg_delay,
    cfg_e_low,
    cfg_e_high,
    cfg_ring_count,
    cfg_crystals,
    cfg_near_min,
    cfg_ring_diff_max,
    cfg_policy,
    cfg_tof_recip,
    cfg_mult,
    cfg_add,
    cfg_gate,
    cfg_mark_shift,
    cfg_timeout,
    cfg_jump_max,
    cfg_resync_length,
    cnt_input_inc,
    cnt_global_inc,
    st_quiet,
    st_empty,
    st_end_prompt,
    st_end_delayed,
    irq
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam integer ADDR_W = AO_SO_AXIL_ADDR_W;
  localparam integer DATA_W = AO_SO_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer WORD_W = ADDR_W - 2;
  localparam integer COUNTER_W = AO_SO_COUNTER_W;
  localparam integer HIGH_W = COUNTER_W - DATA_W;
  localparam integer SLOTS = AO_SO_GLOBAL_BASE + AO_CG_COUNT;
  localparam integer SLOT_W = 8;
  localparam integer PRODUCT_W = AO_SO_WINDOW_W + 8;

  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};
  localparam integer MARGIN = OPENER_DEPTH - 2;
  localparam [7:0] DEPTH_MARGIN = MARGIN[7:0];

  localparam [DATA_W-1:0] HW_CONFIG_VALUE = ((OPENER_DEPTH & 255) << 8) |
      ((MULT_MAX & 15) << 4) | (INPUTS & 15);

  // Word addresses
  localparam [WORD_W-1:0] W_ID = AO_SR_ID[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_VERSION = AO_SR_VERSION[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_HW_CONFIG = AO_SR_HW_CONFIG[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CTRL = AO_SR_CTRL[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_STATUS = AO_SR_STATUS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_STICKY = AO_SR_STICKY[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_IRQ_ENABLE = AO_SR_IRQ_ENABLE[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_WINDOW = AO_SR_WINDOW[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_DELAY = AO_SR_DELAY[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_E_LOW = AO_SR_E_LOW[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_E_HIGH = AO_SR_E_HIGH[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RING_COUNT = AO_SR_RING_COUNT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_CRYSTALS = AO_SR_CRYSTALS[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_NEAR_MIN = AO_SR_NEAR_MIN[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RING_DIFF_MAX = AO_SR_RING_DIFF_MAX[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_POLICY = AO_SR_POLICY[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_TOF_RECIP = AO_SR_TOF_RECIP[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_MULT = AO_SR_MULT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_ADD = AO_SR_ADD[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_GATE = AO_SR_GATE[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_MARK_SHIFT = AO_SR_MARK_SHIFT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_TIMEOUT = AO_SR_TIMEOUT[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_JUMP_MAX = AO_SR_JUMP_MAX[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_RESYNC_LENGTH = AO_SR_RESYNC_LENGTH[ADDR_W-1:2];
  localparam [WORD_W-1:0] W_COUNTER_BASE = AO_SR_COUNTER_BASE[ADDR_W-1:2];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  output reg cfg_run;
  output reg cfg_flush;
  output reg [AO_SO_WINDOW_W-1:0] cfg_window;
  output reg [AO_SO_DELAY_W-1:0] cfg_delay;
  output reg [AO_SO_ENERGY_W-1:0] cfg_e_low;
  output reg [AO_SO_ENERGY_W-1:0] cfg_e_high;
  output reg [AO_SO_RCOUNT_W-1:0] cfg_ring_count;
  output reg [AO_SO_CCOUNT_W-1:0] cfg_crystals;
  output reg [AO_SO_INDEX_W-1:0] cfg_near_min;
  output reg [AO_SO_RING_W-1:0] cfg_ring_diff_max;
  output reg [AO_SO_POLICY_W-1:0] cfg_policy;
  output reg [AO_SO_RECIP_W-1:0] cfg_tof_recip;
  output reg [AO_SO_MULT_W-1:0] cfg_mult;
  output reg [AO_SO_ADD_W-1:0] cfg_add;
  output reg [AO_SO_GATE_W-1:0] cfg_gate;
  output reg [AO_SO_SHIFT_W-1:0] cfg_mark_shift;
  output reg [AO_SO_TIMEOUT_W-1:0] cfg_timeout;
  output reg [AO_SO_JUMP_W-1:0] cfg_jump_max;
  output reg [AO_SO_RESYNC_W-1:0] cfg_resync_length;

  input wire [INPUTS*AO_CI_COUNT-1:0] cnt_input_inc;
  input wire [AO_CG_COUNT-1:0] cnt_global_inc;
  input wire [INPUTS-1:0] st_quiet;
  input wire st_empty;
  input wire st_end_prompt;
  input wire st_end_delayed;

  output wire irq;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    if ((OPENER_DEPTH < 4) || (OPENER_DEPTH > 255)) begin : g_bad_depth
      ao_sorter_regs_opener_depth_must_be_4_to_255 u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam [WORD_W-2:0] PAIR_BASE = W_COUNTER_BASE[WORD_W-1:1];
  localparam [WORD_W-2:0] PAIR_SLOTS = SLOTS[WORD_W-2:0];
  localparam [SLOT_W:0] SLOT_GLOBAL = AO_SO_GLOBAL_BASE[SLOT_W:0];
  localparam [SLOT_W:0] SLOT_END = SLOTS[SLOT_W:0];
  localparam [SLOT_W-5:0] SLOT_INPUTS = INPUTS[SLOT_W-5:0];
  localparam [3:0] SLOT_CLASSES = AO_CI_COUNT[3:0];

  // Counter slot of a word pair, all ones when past the last slot
  function [SLOT_W:0] counter_slot;
    input [WORD_W-2:0] pair;
    reg [WORD_W-2:0] offset;
    begin
      offset = pair - PAIR_BASE;
      if ((pair >= PAIR_BASE) && (offset < PAIR_SLOTS)) begin
        counter_slot = {1'b0, offset[SLOT_W-1:0]};
      end else begin
        counter_slot = {(SLOT_W + 1) {1'b1}};
      end
    end
  endfunction

  function slot_mapped;
    input [SLOT_W:0] slot;
    begin
      if (slot >= SLOT_GLOBAL) begin
        slot_mapped = slot < SLOT_END;
      end else begin
        slot_mapped = (slot[SLOT_W-1:4] < SLOT_INPUTS) && (slot[3:0] < SLOT_CLASSES);
      end
    end
  endfunction

  function config_word;
    input [WORD_W-1:0] word;
    begin
      config_word = (word >= W_WINDOW) && (word <= W_RESYNC_LENGTH);
    end
  endfunction

  function listed_word;
    input [WORD_W-1:0] word;
    begin
      listed_word = (word <= W_IRQ_ENABLE) || config_word(word) ||
          slot_mapped(counter_slot(word[WORD_W-1:1]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------
  // The decode answers a read one cycle after its strobe, from the counter
  // and register selected in stage 1.
  localparam integer READ_LATENCY = 1;

  wire rg_write_fire;
  wire [WORD_W-1:0] rg_aw_word;
  wire [DATA_W-1:0] rg_w_data;
  wire [STRB_W-1:0] rg_w_strb;
  wire rg_refused;
  wire rg_rd_s1;
  wire [WORD_W-1:0] rg_rd_word_s1;
  reg [DATA_W-1:0] rg_rd_data_s2;
  reg rg_rd_error_s2;

  ao_axil_slave #(
      .ADDR_W      (ADDR_W),
      .DATA_W      (DATA_W),
      .READ_LATENCY(READ_LATENCY)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .write_strobe  (rg_write_fire),
      .write_word    (rg_aw_word),
      .write_data    (rg_w_data),
      .write_strb    (rg_w_strb),
      .write_error   (rg_refused),
      .read_strobe   (rg_rd_s1),
      .read_word     (rg_rd_word_s1),
      .read_data     (rg_rd_data_s2),
      .read_error    (rg_rd_error_s2)
  );

  // Byte strobes: a byte with its strobe low keeps its value
  wire [DATA_W-1:0] rg_wr_mask;
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin : g_mask
      assign rg_wr_mask[byte_index*8+:8] = {8{rg_w_strb[byte_index]}};
    end
  endgenerate

  function [DATA_W-1:0] merged;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] data;
    input [DATA_W-1:0] mask;
    begin
      merged = (old_value & ~mask) | (data & mask);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Global counter pulses and the empty flag
  // ---------------------------------------------------------------------------
  // The pulses of the windows, pair formers and formatters are registered
  // here, because they come from far across the block. A pulse still in the
  // register keeps the block from counting as empty, so the counters balance
  // across a clear.
  reg [AO_CG_COUNT-1:0] rg_global_inc;

  wire rg_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_global_inc <= {AO_CG_COUNT{1'b0}};
    end else begin
      rg_global_inc <= cnt_global_inc;
    end
  end

  assign rg_empty = st_empty & ~|rg_global_inc;

  // ---------------------------------------------------------------------------
  // Write decode and refusals
  // ---------------------------------------------------------------------------
  reg rg_limit_ok;
  reg [PRODUCT_W-1:0] rg_window_product;
  reg [DATA_W-1:0] rg_old_value;
  reg [AO_SK_W-1:0] rg_sticky;
  reg [AO_SK_W-1:0] rg_irq_enable;

  wire [DATA_W-1:0] rg_new_value;

  wire rg_wr_ctrl;
  wire rg_wr_config;
  wire rg_wr_listed;
  wire rg_new_run;
  wire rg_new_flush;
  wire rg_new_clear;
  wire [AO_SO_POLICY_W-1:0] rg_new_policy;
  wire rg_refuse_flush;
  wire rg_refuse_clear;
  wire rg_refuse_run;
  wire rg_refuse_config;
  wire rg_apply;

  assign rg_wr_ctrl = rg_aw_word == W_CTRL;
  assign rg_wr_config = config_word(rg_aw_word);
  assign rg_wr_listed = listed_word(rg_aw_word);

  // FLUSH and COUNTER_CLEAR are written only by a byte 0 strobe
  assign rg_new_run = rg_w_strb[0] ? rg_w_data[AO_SC_RUN] : cfg_run;
  assign rg_new_flush = rg_w_strb[0] & rg_w_data[AO_SC_FLUSH];
  assign rg_new_clear = rg_w_strb[0] & rg_w_data[AO_SC_COUNTER_CLEAR];
  assign rg_new_policy = rg_new_value[AO_SO_POLICY_W-1:0];

  assign rg_refuse_flush = rg_new_flush & (rg_new_run | cfg_run);
  assign rg_refuse_clear = rg_new_clear & (rg_new_run | cfg_run | cfg_flush | ~rg_empty);
  assign rg_refuse_run = rg_new_run & (cfg_flush | (~cfg_run & ~rg_limit_ok));
  assign rg_refuse_config = cfg_run | cfg_flush | ~rg_empty |
      ((rg_aw_word == W_POLICY) & (rg_new_policy == 2'd3));

  assign rg_refused = ~rg_wr_listed |
      (rg_wr_ctrl & (rg_refuse_flush | rg_refuse_clear | rg_refuse_run)) |
      (rg_wr_config & rg_refuse_config);
  assign rg_apply = rg_write_fire & ~rg_refused;

  // The delay limit is kept ready as a flag. Writes complete at least three
  // cycles apart, so the product and the flag follow a WINDOW or DELAY
  // write before the next CTRL write is decided.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_window_product <= {PRODUCT_W{1'b0}};
      rg_limit_ok <= 1'b0;
    end else begin
      rg_window_product <= cfg_window * DEPTH_MARGIN;
      rg_limit_ok <= ({{(AO_SO_DELAY_W - AO_SO_WINDOW_W) {1'b0}}, cfg_window} < cfg_delay) &&
          ({{(PRODUCT_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay} <= rg_window_product);
    end
  end

  function write_hits;
    input apply;
    input [WORD_W-1:0] word;
    input [WORD_W-1:0] register_word;
    begin
      write_hits = apply & (word == register_word);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  // Value of the addressed register before the write
  always @(*) begin
    case (rg_aw_word)
      W_WINDOW: rg_old_value = {{(DATA_W - AO_SO_WINDOW_W) {1'b0}}, cfg_window};
      W_DELAY: rg_old_value = {{(DATA_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay};
      W_E_LOW: rg_old_value = {{(DATA_W - AO_SO_ENERGY_W) {1'b0}}, cfg_e_low};
      W_E_HIGH: rg_old_value = {{(DATA_W - AO_SO_ENERGY_W) {1'b0}}, cfg_e_high};
      W_RING_COUNT: rg_old_value = {{(DATA_W - AO_SO_RCOUNT_W) {1'b0}}, cfg_ring_count};
      W_CRYSTALS: rg_old_value = {{(DATA_W - AO_SO_CCOUNT_W) {1'b0}}, cfg_crystals};
      W_NEAR_MIN: rg_old_value = {{(DATA_W - AO_SO_INDEX_W) {1'b0}}, cfg_near_min};
      W_RING_DIFF_MAX: rg_old_value = {{(DATA_W - AO_SO_RING_W) {1'b0}}, cfg_ring_diff_max};
      W_POLICY: rg_old_value = {{(DATA_W - AO_SO_POLICY_W) {1'b0}}, cfg_policy};
      W_TOF_RECIP: rg_old_value = {{(DATA_W - AO_SO_RECIP_W) {1'b0}}, cfg_tof_recip};
      W_MULT: rg_old_value = {{(DATA_W - AO_SO_MULT_W) {1'b0}}, cfg_mult};
      W_ADD: rg_old_value = {{(DATA_W - AO_SO_ADD_W) {1'b0}}, cfg_add};
      W_GATE: rg_old_value = {{(DATA_W - AO_SO_GATE_W) {1'b0}}, cfg_gate};
      W_MARK_SHIFT: rg_old_value = {{(DATA_W - AO_SO_SHIFT_W) {1'b0}}, cfg_mark_shift};
      W_TIMEOUT: rg_old_value = {{(DATA_W - AO_SO_TIMEOUT_W) {1'b0}}, cfg_timeout};
      W_JUMP_MAX: rg_old_value = {{(DATA_W - AO_SO_JUMP_W) {1'b0}}, cfg_jump_max};
      W_RESYNC_LENGTH: rg_old_value = {{(DATA_W - AO_SO_RESYNC_W) {1'b0}}, cfg_resync_length};
      W_IRQ_ENABLE: rg_old_value = {{(DATA_W - AO_SK_W) {1'b0}}, rg_irq_enable};
      default: rg_old_value = {DATA_W{1'b0}};
    endcase
  end

  assign rg_new_value = merged(rg_old_value, rg_w_data, rg_wr_mask);

  // No register is wider than JUMP_MAX
  wire unused_new_value;
  assign unused_new_value = ^rg_new_value[DATA_W-1:AO_SO_JUMP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_window <= AO_SO_WINDOW_RESET;
      cfg_delay <= AO_SO_DELAY_RESET;
      cfg_e_low <= AO_SO_E_LOW_RESET;
      cfg_e_high <= AO_SO_E_HIGH_RESET;
      cfg_ring_count <= AO_SO_RCOUNT_RESET;
      cfg_crystals <= AO_SO_CCOUNT_RESET;
      cfg_near_min <= AO_SO_NEAR_RESET;
      cfg_ring_diff_max <= AO_SO_RDIFF_RESET;
      cfg_policy <= AO_POLICY_DISCARD;
      cfg_tof_recip <= AO_SO_RECIP_RESET;
      cfg_mult <= AO_SO_MULT_RESET;
      cfg_add <= {AO_SO_ADD_W{1'b0}};
      cfg_gate <= {AO_SO_GATE_W{1'b0}};
      cfg_mark_shift <= {AO_SO_SHIFT_W{1'b0}};
      cfg_timeout <= AO_SO_TIMEOUT_RESET;
      cfg_jump_max <= AO_SO_JUMP_RESET;
      cfg_resync_length <= AO_SO_RESYNC_RESET;
    end else begin
      if (write_hits(rg_apply, rg_aw_word, W_WINDOW)) begin
        cfg_window <= rg_new_value[AO_SO_WINDOW_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_DELAY)) begin
        cfg_delay <= rg_new_value[AO_SO_DELAY_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_E_LOW)) begin
        cfg_e_low <= rg_new_value[AO_SO_ENERGY_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_E_HIGH)) begin
        cfg_e_high <= rg_new_value[AO_SO_ENERGY_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_RING_COUNT)) begin
        cfg_ring_count <= rg_new_value[AO_SO_RCOUNT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_CRYSTALS)) begin
        cfg_crystals <= rg_new_value[AO_SO_CCOUNT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_NEAR_MIN)) begin
        cfg_near_min <= rg_new_value[AO_SO_INDEX_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_RING_DIFF_MAX)) begin
        cfg_ring_diff_max <= rg_new_value[AO_SO_RING_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_POLICY)) begin
        cfg_policy <= rg_new_policy;
      end
      if (write_hits(rg_apply, rg_aw_word, W_TOF_RECIP)) begin
        cfg_tof_recip <= rg_new_value[AO_SO_RECIP_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_MULT)) begin
        cfg_mult <= rg_new_value[AO_SO_MULT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_ADD)) begin
        cfg_add <= rg_new_value[AO_SO_ADD_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_GATE)) begin
        cfg_gate <= rg_new_value[AO_SO_GATE_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_MARK_SHIFT)) begin
        cfg_mark_shift <= rg_new_value[AO_SO_SHIFT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_TIMEOUT)) begin
        cfg_timeout <= rg_new_value[AO_SO_TIMEOUT_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_JUMP_MAX)) begin
        cfg_jump_max <= rg_new_value[AO_SO_JUMP_W-1:0];
      end
      if (write_hits(rg_apply, rg_aw_word, W_RESYNC_LENGTH)) begin
        cfg_resync_length <= rg_new_value[AO_SO_RESYNC_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run, flush and counter clear
  // ---------------------------------------------------------------------------
  reg  rg_end_prompt_seen;
  reg  rg_end_delayed_seen;

  wire rg_ctrl_apply;
  wire rg_counter_clear;
  wire rg_flush_start;
  wire rg_flush_done;

  assign rg_ctrl_apply = write_hits(rg_apply, rg_aw_word, W_CTRL);
  assign rg_flush_start = rg_ctrl_apply & rg_new_flush;
  assign rg_flush_done = cfg_flush & (rg_end_prompt_seen | st_end_prompt) &
      (rg_end_delayed_seen | st_end_delayed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_run <= 1'b0;
      cfg_flush <= 1'b0;
      rg_end_prompt_seen <= 1'b0;
      rg_end_delayed_seen <= 1'b0;
    end else begin
      if (rg_ctrl_apply) begin
        cfg_run <= rg_new_run;
      end
      if (rg_flush_start) begin
        cfg_flush <= 1'b1;
      end else if (rg_flush_done) begin
        cfg_flush <= 1'b0;
      end
      if (rg_flush_start || rg_flush_done) begin
        rg_end_prompt_seen  <= 1'b0;
        rg_end_delayed_seen <= 1'b0;
      end else if (cfg_flush) begin
        rg_end_prompt_seen  <= rg_end_prompt_seen | st_end_prompt;
        rg_end_delayed_seen <= rg_end_delayed_seen | st_end_delayed;
      end
    end
  end

  // The clear acts on the edge of the write, like every register
  assign rg_counter_clear = rg_ctrl_apply & rg_new_clear;

  // ---------------------------------------------------------------------------
  // STICKY, IRQ_ENABLE and irq
  // ---------------------------------------------------------------------------
  wire [AO_SK_W-1:0] rg_sticky_set;
  wire [AO_SK_W-1:0] rg_sticky_clear;
  wire [INPUTS-1:0] rg_timeout_pulse;
  wire [INPUTS-1:0] rg_late_pulse;
  wire rg_saturating;

  genvar input_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_event
      assign rg_timeout_pulse[input_index] = cnt_input_inc[input_index*AO_CI_COUNT+AO_CI_TIMEOUTS];
      assign rg_late_pulse[input_index] = cnt_input_inc[input_index*AO_CI_COUNT+AO_CI_LATE];
    end
  endgenerate

  assign rg_sticky_set[AO_SK_FLUSH_DONE] = rg_flush_done;
  assign rg_sticky_set[AO_SK_TIMEOUT] = |rg_timeout_pulse;
  assign rg_sticky_set[AO_SK_LATE] = |rg_late_pulse;
  assign rg_sticky_set[AO_SK_SATURATED] = rg_saturating;
  assign rg_sticky_set[AO_SK_CONFIG_ERROR] = rg_write_fire & rg_refused;
  assign rg_sticky_clear = write_hits(
      rg_apply, rg_aw_word, W_STICKY
  ) ? (rg_w_data[AO_SK_W-1:0] & rg_wr_mask[AO_SK_W-1:0]) : {AO_SK_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_sticky <= {AO_SK_W{1'b0}};
      rg_irq_enable <= {AO_SK_W{1'b0}};
    end else begin
      rg_sticky <= (rg_sticky & ~rg_sticky_clear) | rg_sticky_set;
      if (write_hits(rg_apply, rg_aw_word, W_IRQ_ENABLE)) begin
        rg_irq_enable <= rg_new_value[AO_SK_W-1:0];
      end
    end
  end

  assign irq = |(rg_sticky & rg_irq_enable);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Counter k of the register map is g_counter[k].g_flop.count_q. Unmapped
  // slots hold no flops and read as zero.
  // The flat vector spans every slot number, so the read select stays inside
  wire [(1<<SLOT_W)*COUNTER_W-1:0] rg_counter_flat;
  wire [SLOTS-1:0] rg_counter_saturating;

  assign rg_counter_flat[(1<<SLOT_W)*COUNTER_W-1:SLOTS*COUNTER_W] =
      {((1 << SLOT_W) - SLOTS) * COUNTER_W{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_counter
      localparam integer IS_GLOBAL = (slot >= AO_SO_GLOBAL_BASE) ? 1 : 0;
      localparam integer OWNER = slot / AO_SO_INPUT_STRIDE;
      localparam integer CLASS = slot % AO_SO_INPUT_STRIDE;
      localparam integer MAPPED = ((IS_GLOBAL != 0) || ((OWNER < INPUTS) &&
          (CLASS < AO_CI_COUNT))) ? 1 : 0;

      if (MAPPED != 0) begin : g_flop
        reg [COUNTER_W-1:0] count_q;
        wire increment;

        if (IS_GLOBAL != 0) begin : g_global
          assign increment = rg_global_inc[slot-AO_SO_GLOBAL_BASE];
        end else begin : g_input
          assign increment = cnt_input_inc[OWNER*AO_CI_COUNT+CLASS];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {COUNTER_W{1'b0}};
          end else if (rg_counter_clear) begin
            count_q <= {COUNTER_W{1'b0}};
          end else if (increment && (count_q != COUNTER_MAX)) begin
            count_q <= count_q + 1'b1;
          end
        end

        assign rg_counter_flat[slot*COUNTER_W+:COUNTER_W] = count_q;
        assign rg_counter_saturating[slot] = ~rg_counter_clear & increment &
            (count_q == COUNTER_MAX - 1'b1);
      end else begin : g_none
        assign rg_counter_flat[slot*COUNTER_W+:COUNTER_W] = {COUNTER_W{1'b0}};
        assign rg_counter_saturating[slot] = 1'b0;
      end
    end
  endgenerate

  assign rg_saturating = |rg_counter_saturating;

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  reg rg_rd_s2;
  reg [SLOT_W-1:0] rg_rd_slot_s2;
  reg rg_rd_counter_s2;
  reg rg_rd_high_s2;
  reg [COUNTER_W-1:0] rg_rd_count_s2;
  reg [DATA_W-1:0] rg_rd_value_s2;
  reg rg_latch_valid;
  reg [SLOT_W-1:0] rg_latch_slot;
  reg [HIGH_W-1:0] rg_latch_high;

  wire [SLOT_W:0] rg_rd_slot_s1;
  wire rg_rd_counter_s1;
  reg [DATA_W-1:0] rg_rd_value_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_rd_s2 <= 1'b0;
    end else begin
      rg_rd_s2 <= rg_rd_s1;
    end
  end

  // Stage 1: counter and register select
  assign rg_rd_slot_s1 = counter_slot(rg_rd_word_s1[WORD_W-1:1]);
  assign rg_rd_counter_s1 = slot_mapped(rg_rd_slot_s1);

  always @(*) begin
    case (rg_rd_word_s1)
      W_ID: rg_rd_value_s1 = AO_SO_ID_VALUE;
      W_VERSION: rg_rd_value_s1 = AO_SO_VERSION_VALUE;
      W_HW_CONFIG: rg_rd_value_s1 = HW_CONFIG_VALUE;
      W_CTRL: rg_rd_value_s1 = {{(DATA_W - 2) {1'b0}}, cfg_flush, cfg_run};
      W_STATUS: begin
        rg_rd_value_s1 = {DATA_W{1'b0}};
        rg_rd_value_s1[AO_SS_EMPTY] = rg_empty;
        rg_rd_value_s1[AO_SS_FLUSHING] = cfg_flush;
        rg_rd_value_s1[AO_SS_QUIET_LSB+:INPUTS] = st_quiet;
      end
      W_STICKY: rg_rd_value_s1 = {{(DATA_W - AO_SK_W) {1'b0}}, rg_sticky};
      W_IRQ_ENABLE: rg_rd_value_s1 = {{(DATA_W - AO_SK_W) {1'b0}}, rg_irq_enable};
      W_WINDOW: rg_rd_value_s1 = {{(DATA_W - AO_SO_WINDOW_W) {1'b0}}, cfg_window};
      W_DELAY: rg_rd_value_s1 = {{(DATA_W - AO_SO_DELAY_W) {1'b0}}, cfg_delay};
      W_E_LOW: rg_rd_value_s1 = {{(DATA_W - AO_SO_ENERGY_W) {1'b0}}, cfg_e_low};
      W_E_HIGH: rg_rd_value_s1 = {{(DATA_W - AO_SO_ENERGY_W) {1'b0}}, cfg_e_high};
      W_RING_COUNT: rg_rd_value_s1 = {{(DATA_W - AO_SO_RCOUNT_W) {1'b0}}, cfg_ring_count};
      W_CRYSTALS: rg_rd_value_s1 = {{(DATA_W - AO_SO_CCOUNT_W) {1'b0}}, cfg_crystals};
      W_NEAR_MIN: rg_rd_value_s1 = {{(DATA_W - AO_SO_INDEX_W) {1'b0}}, cfg_near_min};
      W_RING_DIFF_MAX: rg_rd_value_s1 = {{(DATA_W - AO_SO_RING_W) {1'b0}}, cfg_ring_diff_max};
      W_POLICY: rg_rd_value_s1 = {{(DATA_W - AO_SO_POLICY_W) {1'b0}}, cfg_policy};
      W_TOF_RECIP: rg_rd_value_s1 = {{(DATA_W - AO_SO_RECIP_W) {1'b0}}, cfg_tof_recip};
      W_MULT: rg_rd_value_s1 = {{(DATA_W - AO_SO_MULT_W) {1'b0}}, cfg_mult};
      W_ADD: rg_rd_value_s1 = {{(DATA_W - AO_SO_ADD_W) {1'b0}}, cfg_add};
      W_GATE: rg_rd_value_s1 = {{(DATA_W - AO_SO_GATE_W) {1'b0}}, cfg_gate};
      W_MARK_SHIFT: rg_rd_value_s1 = {{(DATA_W - AO_SO_SHIFT_W) {1'b0}}, cfg_mark_shift};
      W_TIMEOUT: rg_rd_value_s1 = {{(DATA_W - AO_SO_TIMEOUT_W) {1'b0}}, cfg_timeout};
      W_JUMP_MAX: rg_rd_value_s1 = {{(DATA_W - AO_SO_JUMP_W) {1'b0}}, cfg_jump_max};
      W_RESYNC_LENGTH: rg_rd_value_s1 = {{(DATA_W - AO_SO_RESYNC_W) {1'b0}}, cfg_resync_length};
      default: rg_rd_value_s1 = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (rg_rd_s1) begin
      rg_rd_slot_s2 <= rg_rd_slot_s1[SLOT_W-1:0];
      rg_rd_counter_s2 <= rg_rd_counter_s1;
      rg_rd_high_s2 <= rg_rd_word_s1[0];
      rg_rd_error_s2 <= ~listed_word(rg_rd_word_s1);
      rg_rd_count_s2 <= rg_counter_flat[rg_rd_slot_s1[SLOT_W-1:0]*COUNTER_W+:COUNTER_W];
      rg_rd_value_s2 <= rg_rd_value_s1;
    end
  end

  // Stage 2: word of the counter, high word latch and response
  wire rg_rd_latched;

  assign rg_rd_latched = rg_latch_valid & (rg_latch_slot == rg_rd_slot_s2);

  always @(*) begin
    if (!rg_rd_counter_s2) begin
      rg_rd_data_s2 = rg_rd_value_s2;
    end else if (!rg_rd_high_s2) begin
      rg_rd_data_s2 = rg_rd_count_s2[DATA_W-1:0];
    end else begin
      rg_rd_data_s2 = {
        {(DATA_W - HIGH_W) {1'b0}},
        rg_rd_latched ? rg_latch_high : rg_rd_count_s2[COUNTER_W-1:DATA_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_latch_valid <= 1'b0;
      rg_latch_slot  <= {SLOT_W{1'b0}};
      rg_latch_high  <= {HIGH_W{1'b0}};
    end else if (rg_counter_clear) begin
      rg_latch_valid <= 1'b0;
      rg_latch_high  <= {HIGH_W{1'b0}};
    end else if (rg_rd_s2 && rg_rd_counter_s2 && !rg_rd_high_s2) begin
      rg_latch_valid <= 1'b1;
      rg_latch_slot  <= rg_rd_slot_s2;
      rg_latch_high  <= rg_rd_count_s2[COUNTER_W-1:DATA_W];
    end
  end

endmodule
