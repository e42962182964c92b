// =============================================================================
// ao_regs.v : AXI4-Lite registers, counters and table writes
// =============================================================================

module ao_regs #(
    parameter integer NX          = 128,
    parameter integer NY          = 128,
    parameter integer NZ          = 96,
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 2,
    parameter integer SENS        = 0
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
    ctl_state,
    ctl_clear_ack,
    ctl_run_clear,
    ctl_subset_next,
    ctl_acc_dirty,
    swp_flush_done,
    swp_flushing,
    hm_burst_open,
    scr_seeded,
    scr_time_valid,
    scr_time,
    sticky_set,
    cnt_add,
    reg_ring_count,
    reg_crystals,
    reg_near_min,
    reg_tof_limit,
    reg_gate_mask,
    reg_resync_len,
    reg_subset_next,
    reg_subset_count,
    reg_tof_en,
    reg_tof_bin,
    reg_tof_window,
    reg_tof_scale,
    reg_img_frac,
    reg_acc_frac,
    reg_update_shift,
    reg_floor,
    reg_sens_scale,
    reg_run,
    reg_clear_pending,
    reg_flush_pending,
    reg_cnt_clear,
    reg_resync,
    reg_tbl_wr,
    reg_tbl_sel,
    reg_tbl_addr,
    reg_tbl_data,
    irq
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam integer ADDR_W = AO_AXIL_ADDR_W;
  localparam integer DATA_W = AO_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer STATE_W = 3;
  localparam integer TIME_W = 48;
  localparam integer TIME_HI_W = TIME_W - DATA_W;
  localparam integer COUNTER_W = 32;
  localparam integer CNT_BUS_W = AO_CNT_COUNT * AO_CNT_ADD_W;
  localparam integer CNT_ALL_W = AO_CNT_COUNT * COUNTER_W;
  localparam integer CNT_INDEX_W = 6;
  localparam integer TBL_SEL_W = 2;
  localparam integer TBL_ADDR_W = AO_INDEX_W;

  localparam integer RING_COUNT_W = AO_RING_W + 1;
  localparam integer CRYSTALS_W = AO_INDEX_W + 1;
  localparam integer NEAR_MIN_W = AO_INDEX_W;
  localparam integer TOF_LIMIT_W = 9;
  localparam integer GATE_MASK_W = 16;
  localparam integer RESYNC_LEN_W = 8;
  localparam integer SUBSET_W = 16;
  localparam integer IMG_FRAC_W = 5;
  localparam integer ACC_FRAC_W = 6;
  localparam integer FLOOR_W = 24;

  localparam [RING_COUNT_W-1:0] RING_COUNT_MAX = AO_RINGS_MAX[RING_COUNT_W-1:0];
  localparam [CRYSTALS_W-1:0] CRYSTALS_MAX = AO_CRYSTALS_MAX[CRYSTALS_W-1:0];
  localparam [RING_COUNT_W-1:0] RING_COUNT_ONE = {{(RING_COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [CRYSTALS_W-1:0] CRYSTALS_ONE = {{(CRYSTALS_W - 1) {1'b0}}, 1'b1};
  localparam [RESYNC_LEN_W-1:0] RESYNC_LEN_RESET = 8;

  // Table windows, matched on the address bits above the entry index
  localparam [ADDR_W-1:9] TBL_TOF_PAGE = AO_REG_TOF_TABLE[ADDR_W-1:9];
  localparam [ADDR_W-1:13] TBL_INRING_PAGE = AO_REG_INRING_TABLE[ADDR_W-1:13];
  localparam [ADDR_W-1:9] TBL_RING_PAGE = AO_REG_RING_TABLE[ADDR_W-1:9];
  localparam [ADDR_W-1:8] COUNTER_PAGE = AO_REG_COUNTER_BASE[ADDR_W-1:8];

  localparam [DATA_W-1:0] HW_SIZE_VALUE = ((NZ & 255) << 16) | ((NY & 255) << 8) | (NX & 255);
  localparam [DATA_W-1:0] HW_UNITS_VALUE = ((SENS & 1) << 24) | ((RAM_LATENCY & 3) << 16) |
      ((BANKS & 31) << 8) | (LANES & 15);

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

  input wire [STATE_W-1:0] ctl_state;
  input wire ctl_clear_ack;
  input wire ctl_run_clear;
  input wire ctl_subset_next;
  input wire ctl_acc_dirty;
  input wire swp_flush_done;
  input wire swp_flushing;
  input wire hm_burst_open;
  input wire scr_seeded;
  input wire scr_time_valid;
  input wire [TIME_W-1:0] scr_time;
  input wire [AO_STICKY_W-1:0] sticky_set;
  input wire [CNT_BUS_W-1:0] cnt_add;

  output reg [RING_COUNT_W-1:0] reg_ring_count;
  output reg [CRYSTALS_W-1:0] reg_crystals;
  output reg [NEAR_MIN_W-1:0] reg_near_min;
  output reg [TOF_LIMIT_W-1:0] reg_tof_limit;
  output reg [GATE_MASK_W-1:0] reg_gate_mask;
  output reg [RESYNC_LEN_W-1:0] reg_resync_len;
  output reg [SUBSET_W-1:0] reg_subset_next;
  output reg [SUBSET_W-1:0] reg_subset_count;
  output reg reg_tof_en;
  output reg [AO_TOFREG_W-1:0] reg_tof_bin;
  output reg [AO_TOFREG_W-1:0] reg_tof_window;
  output reg [AO_TOFREG_W-1:0] reg_tof_scale;
  output reg [IMG_FRAC_W-1:0] reg_img_frac;
  output reg [ACC_FRAC_W-1:0] reg_acc_frac;
  output reg [AO_SHIFT_W-1:0] reg_update_shift;
  output reg [FLOOR_W-1:0] reg_floor;
  output reg [DATA_W-1:0] reg_sens_scale;

  output reg reg_run;
  output reg reg_clear_pending;
  output reg reg_flush_pending;
  output reg reg_cnt_clear;
  output reg reg_resync;

  output reg reg_tbl_wr;
  output reg [TBL_SEL_W-1:0] reg_tbl_sel;
  output reg [TBL_ADDR_W-1:0] reg_tbl_addr;
  output reg [DATA_W-1:0] reg_tbl_data;

  output reg irq;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam integer DEC_COUNTER = 0;
  localparam integer DEC_TABLE = 1;
  localparam integer DEC_IDLE = 2;
  localparam integer DEC_LISTED = 3;
  localparam integer DEC_W = 4;

  function [DEC_W-1:0] addr_decode;
    input [ADDR_W-1:2] word;
    reg [ADDR_W-1:0] byte_addr;
    begin
      byte_addr = {word, 2'b00};
      addr_decode[DEC_COUNTER] = (byte_addr[ADDR_W-1:8] == COUNTER_PAGE) &
          (byte_addr[7:2] < AO_CNT_COUNT[CNT_INDEX_W-1:0]);
      addr_decode[DEC_TABLE] = (byte_addr[ADDR_W-1:9] == TBL_TOF_PAGE) |
          (byte_addr[ADDR_W-1:13] == TBL_INRING_PAGE) | (byte_addr[ADDR_W-1:9] == TBL_RING_PAGE);
      addr_decode[DEC_IDLE] = addr_decode[DEC_TABLE] |
          ((byte_addr >= AO_REG_RING_COUNT) & (byte_addr <= AO_REG_SENS_SCALE));
      addr_decode[DEC_LISTED] = addr_decode[DEC_TABLE] | addr_decode[DEC_COUNTER] |
          (byte_addr <= AO_REG_SENS_SCALE) | (byte_addr == AO_REG_TIME_LO) |
          (byte_addr == AO_REG_TIME_HI);
    end
  endfunction

  function [DATA_W-1:0] strobe_merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] data;
    input [STRB_W-1:0] strobe;
    integer byte_index;
    begin
      strobe_merge = old_value;
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          strobe_merge[byte_index*8+:8] = data[byte_index*8+:8];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------
  wire reg_write_fire;
  wire [ADDR_W-1:2] reg_aw_addr;
  wire [DATA_W-1:0] reg_w_data;
  wire [STRB_W-1:0] reg_w_strb;
  wire reg_wr_refused;
  wire unused_read_strobe;
  wire [ADDR_W-1:2] reg_ar_addr;
  reg [DATA_W-1:0] reg_rd_value;
  wire reg_rd_refused;

  ao_axil_slave #(
      .ADDR_W      (ADDR_W),
      .DATA_W      (DATA_W),
      .READ_LATENCY(0)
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
      .write_strobe  (reg_write_fire),
      .write_word    (reg_aw_addr),
      .write_data    (reg_w_data),
      .write_strb    (reg_w_strb),
      .write_error   (reg_wr_refused),
      .read_strobe   (unused_read_strobe),
      .read_word     (reg_ar_addr),
      .read_data     (reg_rd_value),
      .read_error    (reg_rd_refused)
  );

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  wire [ADDR_W-1:0] reg_wr_word;
  wire [DEC_W-1:0] reg_wr_decode;
  wire reg_wr_idle_only;
  wire reg_wr_apply;
  wire reg_wr_table;

  assign reg_wr_word = {reg_aw_addr, 2'b00};
  assign reg_wr_decode = addr_decode(reg_aw_addr);
  assign reg_wr_table = reg_wr_decode[DEC_TABLE];
  assign reg_wr_idle_only = reg_wr_decode[DEC_IDLE];
  assign reg_wr_refused = ~reg_wr_decode[DEC_LISTED] |
      (reg_wr_idle_only & (ctl_state != AO_ST_IDLE));
  assign reg_wr_apply = reg_write_fire & ~reg_wr_refused;

  function write_hits;
    input apply;
    input [ADDR_W-1:0] word_addr;
    input [ADDR_W-1:0] register_addr;
    begin
      write_hits = apply & (word_addr == register_addr);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] reg_wr_mask;
  wire [DATA_W-1:0] reg_wr_bits;
  wire [RING_COUNT_W-1:0] reg_new_ring_count;
  wire [CRYSTALS_W-1:0] reg_new_crystals;
  wire [NEAR_MIN_W-1:0] reg_new_near_min;
  wire [RESYNC_LEN_W-1:0] reg_new_resync_len;
  wire [FLOOR_W-1:0] reg_new_floor;
  wire [SUBSET_W-1:0] reg_subset_step;

  assign reg_wr_mask = strobe_merge({DATA_W{1'b0}}, {DATA_W{1'b1}}, reg_w_strb);
  assign reg_wr_bits = reg_w_data & reg_wr_mask;

  assign reg_new_ring_count = (reg_ring_count & ~reg_wr_mask[RING_COUNT_W-1:0]) |
      reg_wr_bits[RING_COUNT_W-1:0];
  assign reg_new_crystals = (reg_crystals & ~reg_wr_mask[CRYSTALS_W-1:0]) |
      reg_wr_bits[CRYSTALS_W-1:0];
  assign reg_new_near_min = (reg_near_min & ~reg_wr_mask[NEAR_MIN_W-1:0]) |
      reg_wr_bits[NEAR_MIN_W-1:0];
  assign reg_new_resync_len = (reg_resync_len & ~reg_wr_mask[RESYNC_LEN_W-1:0]) |
      reg_wr_bits[RESYNC_LEN_W-1:0];
  assign reg_new_floor = (reg_floor & ~reg_wr_mask[FLOOR_W-1:0]) | reg_wr_bits[FLOOR_W-1:0];

  // SUBSET_COUNT of zero stands for 65536, which the 16-bit wrap gives
  assign reg_subset_step = ((reg_subset_next + 1'b1) == reg_subset_count) ?
      {SUBSET_W{1'b0}} : (reg_subset_next + 1'b1);

  // Limited registers store the nearest legal value
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ring_count <= RING_COUNT_MAX;
      reg_crystals <= CRYSTALS_MAX;
      reg_near_min <= {{(NEAR_MIN_W - 1) {1'b0}}, 1'b1};
      reg_resync_len <= RESYNC_LEN_RESET;
      reg_floor <= {{(FLOOR_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_RING_COUNT)) begin
        reg_ring_count <= (reg_new_ring_count > RING_COUNT_MAX) ? RING_COUNT_MAX :
            ((reg_new_ring_count == {RING_COUNT_W{1'b0}}) ? RING_COUNT_ONE : reg_new_ring_count);
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_CRYSTALS)) begin
        reg_crystals <= (reg_new_crystals > CRYSTALS_MAX) ? CRYSTALS_MAX :
            ((reg_new_crystals == {CRYSTALS_W{1'b0}}) ? CRYSTALS_ONE : reg_new_crystals);
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_NEAR_MIN)) begin
        reg_near_min <= (reg_new_near_min == {NEAR_MIN_W{1'b0}}) ?
            {{(NEAR_MIN_W - 1) {1'b0}}, 1'b1} : reg_new_near_min;
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_RESYNC_LEN)) begin
        reg_resync_len <= (reg_new_resync_len == {RESYNC_LEN_W{1'b0}}) ?
            {{(RESYNC_LEN_W - 1) {1'b0}}, 1'b1} : reg_new_resync_len;
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_FLOOR)) begin
        reg_floor <= (reg_new_floor == {FLOOR_W{1'b0}}) ?
            {{(FLOOR_W - 1) {1'b0}}, 1'b1} : reg_new_floor;
      end
    end
  end

  // Plain fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tof_limit <= {TOF_LIMIT_W{1'b1}};
      reg_gate_mask <= {GATE_MASK_W{1'b1}};
      reg_subset_count <= {{(SUBSET_W - 1) {1'b0}}, 1'b1};
      reg_tof_en <= 1'b1;
      reg_tof_bin <= {AO_TOFREG_W{1'b0}};
      reg_tof_window <= {AO_TOFREG_W{1'b0}};
      reg_tof_scale <= {AO_TOFREG_W{1'b0}};
      reg_img_frac <= {IMG_FRAC_W{1'b0}};
      reg_acc_frac <= {ACC_FRAC_W{1'b0}};
      reg_update_shift <= {AO_SHIFT_W{1'b0}};
      reg_sens_scale <= {DATA_W{1'b0}};
    end else begin
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_TOF_LIMIT)) begin
        reg_tof_limit <= (reg_tof_limit & ~reg_wr_mask[TOF_LIMIT_W-1:0]) |
            reg_wr_bits[TOF_LIMIT_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_GATE_MASK)) begin
        reg_gate_mask <= (reg_gate_mask & ~reg_wr_mask[GATE_MASK_W-1:0]) |
            reg_wr_bits[GATE_MASK_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_SUBSET_COUNT)) begin
        reg_subset_count <= (reg_subset_count & ~reg_wr_mask[SUBSET_W-1:0]) |
            reg_wr_bits[SUBSET_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_OPTIONS)) begin
        reg_tof_en <= (reg_tof_en & ~reg_wr_mask[AO_OPT_TOF_EN]) | reg_wr_bits[AO_OPT_TOF_EN];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_TOF_BIN)) begin
        reg_tof_bin <= (reg_tof_bin & ~reg_wr_mask[AO_TOFREG_W-1:0]) | reg_wr_bits[AO_TOFREG_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_TOF_WINDOW)) begin
        reg_tof_window <= (reg_tof_window & ~reg_wr_mask[AO_TOFREG_W-1:0]) |
            reg_wr_bits[AO_TOFREG_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_TOF_SCALE)) begin
        reg_tof_scale <= (reg_tof_scale & ~reg_wr_mask[AO_TOFREG_W-1:0]) |
            reg_wr_bits[AO_TOFREG_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_IMG_FRAC)) begin
        reg_img_frac <= (reg_img_frac & ~reg_wr_mask[IMG_FRAC_W-1:0]) | reg_wr_bits[IMG_FRAC_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_ACC_FRAC)) begin
        reg_acc_frac <= (reg_acc_frac & ~reg_wr_mask[ACC_FRAC_W-1:0]) | reg_wr_bits[ACC_FRAC_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_UPDATE_SHIFT)) begin
        reg_update_shift <= (reg_update_shift & ~reg_wr_mask[AO_SHIFT_W-1:0]) |
            reg_wr_bits[AO_SHIFT_W-1:0];
      end
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_SENS_SCALE)) begin
        reg_sens_scale <= (reg_sens_scale & ~reg_wr_mask) | reg_wr_bits;
      end
    end
  end

  // A write taken in the cycle of the advance wins. The advance comes a cycle
  // after the sweep ends, when a block whose RUN was cleared is already idle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_subset_next <= {SUBSET_W{1'b0}};
    end else if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_SUBSET_NEXT)) begin
      reg_subset_next <= (reg_subset_next & ~reg_wr_mask[SUBSET_W-1:0]) | reg_wr_bits[SUBSET_W-1:0];
    end else if (ctl_subset_next) begin
      reg_subset_next <= reg_subset_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Control, status and interrupt
  // ---------------------------------------------------------------------------
  reg [AO_STICKY_W-1:0] reg_sticky;
  reg [AO_STICKY_W-1:0] reg_irq_enable;

  wire reg_ctrl_write;
  wire reg_cnt_clear_now;
  wire [AO_STICKY_W-1:0] reg_sticky_w1c;

  assign reg_ctrl_write = write_hits(reg_wr_apply, reg_wr_word, AO_REG_CTRL);
  assign reg_cnt_clear_now = reg_ctrl_write & reg_wr_bits[AO_CTRL_CNT_CLEAR];
  assign reg_sticky_w1c = write_hits(
      reg_wr_apply, reg_wr_word, AO_REG_STICKY
  ) ? reg_wr_bits[AO_STICKY_W-1:0] : {AO_STICKY_W{1'b0}};

  // A hardware RUN clear wins over a RUN written in the same cycle. A command
  // written in the cycle its predecessor is taken stays pending.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_run <= 1'b0;
      reg_clear_pending <= 1'b0;
      reg_flush_pending <= 1'b0;
      reg_cnt_clear <= 1'b0;
      reg_resync <= 1'b0;
    end else begin
      if (ctl_run_clear) begin
        reg_run <= 1'b0;
      end else if (reg_ctrl_write && reg_wr_mask[AO_CTRL_RUN]) begin
        reg_run <= reg_w_data[AO_CTRL_RUN];
      end

      if (reg_ctrl_write && reg_wr_bits[AO_CTRL_CLEAR_ACC]) begin
        reg_clear_pending <= 1'b1;
      end else if (ctl_clear_ack) begin
        reg_clear_pending <= 1'b0;
      end

      if (reg_ctrl_write && reg_wr_bits[AO_CTRL_FLUSH]) begin
        reg_flush_pending <= 1'b1;
      end else if (swp_flush_done) begin
        reg_flush_pending <= 1'b0;
      end

      reg_cnt_clear <= reg_cnt_clear_now;
      reg_resync <= reg_ctrl_write & reg_wr_bits[AO_CTRL_RESYNC];
    end
  end

  // Set wins over a W1C write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sticky <= {AO_STICKY_W{1'b0}};
      reg_irq_enable <= {AO_STICKY_W{1'b0}};
      irq <= 1'b0;
    end else begin
      reg_sticky <= (reg_sticky & ~reg_sticky_w1c) | sticky_set;
      if (write_hits(reg_wr_apply, reg_wr_word, AO_REG_IRQ_ENABLE)) begin
        reg_irq_enable <= (reg_irq_enable & ~reg_wr_mask[AO_STICKY_W-1:0]) |
            reg_wr_bits[AO_STICKY_W-1:0];
      end
      irq <= |(reg_sticky & reg_irq_enable);
    end
  end

  // Time of the last time mark
  reg [TIME_W-1:0] reg_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_time <= {TIME_W{1'b0}};
    end else if (scr_time_valid) begin
      reg_time <= scr_time;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // COUNTER_CLEAR acts in the cycle the write is applied, so a read taken
  // after the write sees zero.
  wire [CNT_ALL_W-1:0] reg_cnt_value;

  genvar counter;
  generate
    for (counter = 0; counter < AO_CNT_COUNT; counter = counter + 1) begin : g_counter
      reg  [COUNTER_W-1:0] value;
      wire [  COUNTER_W:0] sum;

      assign sum = {1'b0, value} +
          {{(COUNTER_W + 1 - AO_CNT_ADD_W) {1'b0}}, cnt_add[counter*AO_CNT_ADD_W+:AO_CNT_ADD_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value <= {COUNTER_W{1'b0}};
        end else if (reg_cnt_clear_now) begin
          value <= {COUNTER_W{1'b0}};
        end else if (sum[COUNTER_W]) begin
          value <= {COUNTER_W{1'b1}};
        end else begin
          value <= sum[COUNTER_W-1:0];
        end
      end

      assign reg_cnt_value[counter*COUNTER_W+:COUNTER_W] = value;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Table write bus
  // ---------------------------------------------------------------------------
  // Tables take the whole word, because a write-only entry has no old bytes
  // to keep.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tbl_wr <= 1'b0;
    end else begin
      reg_tbl_wr <= reg_wr_apply & reg_wr_table;
    end
  end

  always @(posedge clk) begin
    if (reg_wr_apply && reg_wr_table) begin
      reg_tbl_data <= reg_w_data;
      if (reg_aw_addr[ADDR_W-1:9] == TBL_TOF_PAGE) begin
        reg_tbl_sel  <= AO_TBL_TOF;
        reg_tbl_addr <= {3'b000, reg_aw_addr[8:2]};
      end else if (reg_aw_addr[ADDR_W-1:9] == TBL_RING_PAGE) begin
        reg_tbl_sel  <= AO_TBL_RING;
        reg_tbl_addr <= {3'b000, reg_aw_addr[8:2]};
      end else begin
        reg_tbl_sel  <= reg_aw_addr[2] ? AO_TBL_INRING_Y : AO_TBL_INRING_X;
        reg_tbl_addr <= reg_aw_addr[12:3];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  wire [ADDR_W-1:0] reg_rd_word;
  wire [DEC_W-1:0] reg_rd_decode;
  wire reg_clearing;
  wire [CNT_INDEX_W-1:0] reg_rd_counter;
  integer read_counter;

  assign reg_rd_word = {reg_ar_addr, 2'b00};
  assign reg_rd_decode = addr_decode(reg_ar_addr);
  assign reg_rd_refused = ~reg_rd_decode[DEC_LISTED];
  assign reg_clearing = reg_clear_pending | (ctl_state == AO_ST_CLEAR);
  assign reg_rd_counter = reg_ar_addr[7:2];

  always @(*) begin
    reg_rd_value = {DATA_W{1'b0}};
    case (reg_rd_word)
      AO_REG_ID: reg_rd_value = AO_ID_VALUE;
      AO_REG_VERSION: reg_rd_value = AO_VERSION_VALUE;
      AO_REG_HW_SIZE: reg_rd_value = HW_SIZE_VALUE;
      AO_REG_HW_UNITS: reg_rd_value = HW_UNITS_VALUE;
      AO_REG_CTRL: begin
        reg_rd_value[AO_CTRL_RUN] = reg_run;
        reg_rd_value[AO_CTRL_CLEAR_ACC] = reg_clearing;
        reg_rd_value[AO_CTRL_FLUSH] = reg_flush_pending;
      end
      AO_REG_STATUS: begin
        reg_rd_value[AO_STATUS_STATE_LSB+:STATE_W] = ctl_state;
        reg_rd_value[AO_STATUS_BURST] = hm_burst_open;
        reg_rd_value[AO_STATUS_FLUSHING] = reg_flush_pending | swp_flushing;
        reg_rd_value[AO_STATUS_SEEDED] = scr_seeded;
        reg_rd_value[AO_STATUS_ACC_DIRTY] = ctl_acc_dirty;
      end
      AO_REG_STICKY: reg_rd_value[AO_STICKY_W-1:0] = reg_sticky;
      AO_REG_IRQ_ENABLE: reg_rd_value[AO_STICKY_W-1:0] = reg_irq_enable;
      AO_REG_RING_COUNT: reg_rd_value[RING_COUNT_W-1:0] = reg_ring_count;
      AO_REG_CRYSTALS: reg_rd_value[CRYSTALS_W-1:0] = reg_crystals;
      AO_REG_NEAR_MIN: reg_rd_value[NEAR_MIN_W-1:0] = reg_near_min;
      AO_REG_TOF_LIMIT: reg_rd_value[TOF_LIMIT_W-1:0] = reg_tof_limit;
      AO_REG_GATE_MASK: reg_rd_value[GATE_MASK_W-1:0] = reg_gate_mask;
      AO_REG_RESYNC_LEN: reg_rd_value[RESYNC_LEN_W-1:0] = reg_resync_len;
      AO_REG_SUBSET_NEXT: reg_rd_value[SUBSET_W-1:0] = reg_subset_next;
      AO_REG_SUBSET_COUNT: reg_rd_value[SUBSET_W-1:0] = reg_subset_count;
      AO_REG_OPTIONS: reg_rd_value[AO_OPT_TOF_EN] = reg_tof_en;
      AO_REG_TOF_BIN: reg_rd_value[AO_TOFREG_W-1:0] = reg_tof_bin;
      AO_REG_TOF_WINDOW: reg_rd_value[AO_TOFREG_W-1:0] = reg_tof_window;
      AO_REG_TOF_SCALE: reg_rd_value[AO_TOFREG_W-1:0] = reg_tof_scale;
      AO_REG_IMG_FRAC: reg_rd_value[IMG_FRAC_W-1:0] = reg_img_frac;
      AO_REG_ACC_FRAC: reg_rd_value[ACC_FRAC_W-1:0] = reg_acc_frac;
      AO_REG_UPDATE_SHIFT: reg_rd_value[AO_SHIFT_W-1:0] = reg_update_shift;
      AO_REG_FLOOR: reg_rd_value[FLOOR_W-1:0] = reg_floor;
      AO_REG_SENS_SCALE: reg_rd_value = reg_sens_scale;
      AO_REG_TIME_LO: reg_rd_value = reg_time[DATA_W-1:0];
      AO_REG_TIME_HI: reg_rd_value[TIME_HI_W-1:0] = reg_time[TIME_W-1:DATA_W];
      default: begin
        for (read_counter = 0; read_counter < AO_CNT_COUNT; read_counter = read_counter + 1) begin
          if (reg_rd_decode[DEC_COUNTER] && (reg_rd_counter == read_counter[CNT_INDEX_W-1:0])) begin
            reg_rd_value = reg_cnt_value[read_counter*COUNTER_W+:COUNTER_W];
          end
        end
      end
    endcase
  end

endmodule
