// =============================================================================
// ao_floor_formal.sv : FLOOR never reads zero out of reset
// =============================================================================
`include "ao_size_formal.vh"

module ao_floor_formal (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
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
    cnt_add
);

  `include "ao_defs.vh"

  // ---------------------------------------------------------------------------
  // Free inputs
  // ---------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [15:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_bready;
  input logic [15:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_rready;
  input logic [2:0] ctl_state;
  input logic ctl_clear_ack;
  input logic ctl_run_clear;
  input logic ctl_subset_next;
  input logic ctl_acc_dirty;
  input logic swp_flush_done;
  input logic swp_flushing;
  input logic hm_burst_open;
  input logic scr_seeded;
  input logic scr_time_valid;
  input logic [47:0] scr_time;
  input logic [AO_STICKY_W-1:0] sticky_set;
  input logic [AO_CNT_COUNT*AO_CNT_ADD_W-1:0] cnt_add;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [           31:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic [            7:0] reg_ring_count;
  logic [           10:0] reg_crystals;
  logic [            9:0] reg_near_min;
  logic [            8:0] reg_tof_limit;
  logic [           15:0] reg_gate_mask;
  logic [            7:0] reg_resync_len;
  logic [           15:0] reg_subset_next;
  logic [           15:0] reg_subset_count;
  logic                   reg_tof_en;
  logic [AO_TOFREG_W-1:0] reg_tof_bin;
  logic [AO_TOFREG_W-1:0] reg_tof_window;
  logic [AO_TOFREG_W-1:0] reg_tof_scale;
  logic [            4:0] reg_img_frac;
  logic [            5:0] reg_acc_frac;
  logic [ AO_SHIFT_W-1:0] reg_update_shift;
  logic [           23:0] reg_floor;
  logic [           31:0] reg_sens_scale;
  logic                   reg_run;
  logic                   reg_clear_pending;
  logic                   reg_flush_pending;
  logic                   reg_cnt_clear;
  logic                   reg_resync;
  logic                   reg_tbl_wr;
  logic [            1:0] reg_tbl_sel;
  logic [            9:0] reg_tbl_addr;
  logic [           31:0] reg_tbl_data;
  logic                   irq;

  ao_regs #(
      .NX         (CFG_NX),
      .NY         (CFG_NY),
      .NZ         (CFG_NZ),
      .LANES      (CFG_LANES),
      .BANKS      (CFG_BANKS),
      .RAM_LATENCY(CFG_RAM_LATENCY)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .ctl_state        (ctl_state),
      .ctl_clear_ack    (ctl_clear_ack),
      .ctl_run_clear    (ctl_run_clear),
      .ctl_subset_next  (ctl_subset_next),
      .ctl_acc_dirty    (ctl_acc_dirty),
      .swp_flush_done   (swp_flush_done),
      .swp_flushing     (swp_flushing),
      .hm_burst_open    (hm_burst_open),
      .scr_seeded       (scr_seeded),
      .scr_time_valid   (scr_time_valid),
      .scr_time         (scr_time),
      .sticky_set       (sticky_set),
      .cnt_add          (cnt_add),
      .reg_ring_count   (reg_ring_count),
      .reg_crystals     (reg_crystals),
      .reg_near_min     (reg_near_min),
      .reg_tof_limit    (reg_tof_limit),
      .reg_gate_mask    (reg_gate_mask),
      .reg_resync_len   (reg_resync_len),
      .reg_subset_next  (reg_subset_next),
      .reg_subset_count (reg_subset_count),
      .reg_tof_en       (reg_tof_en),
      .reg_tof_bin      (reg_tof_bin),
      .reg_tof_window   (reg_tof_window),
      .reg_tof_scale    (reg_tof_scale),
      .reg_img_frac     (reg_img_frac),
      .reg_acc_frac     (reg_acc_frac),
      .reg_update_shift (reg_update_shift),
      .reg_floor        (reg_floor),
      .reg_sens_scale   (reg_sens_scale),
      .reg_run          (reg_run),
      .reg_clear_pending(reg_clear_pending),
      .reg_flush_pending(reg_flush_pending),
      .reg_cnt_clear    (reg_cnt_clear),
      .reg_resync       (reg_resync),
      .reg_tbl_wr       (reg_tbl_wr),
      .reg_tbl_sel      (reg_tbl_sel),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_data     (reg_tbl_data),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  // ---------------------------------------------------------------------------
  // FLOOR limit
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started) assert (reg_floor != '0);
  end

endmodule
