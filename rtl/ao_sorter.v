// =============================================================================
// ao_sorter.v : coincidence sorter top level
// =============================================================================
module ao_sorter #(
    parameter integer INPUTS       = 4,
    parameter integer MULT_MAX     = 4,
    parameter integer OPENER_DEPTH = 32
) (
    aclk,
    aresetn,
    s_axis_single_tdata,
    s_axis_single_tvalid,
    s_axis_single_tready,
    m_axis_prompt_tdata,
    m_axis_prompt_tvalid,
    m_axis_prompt_tready,
    m_axis_delayed_tdata,
    m_axis_delayed_tvalid,
    m_axis_delayed_tready,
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
    irq
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  `include "ao_sorter_ports.vh"

  // ===========================================================================
  // Derived widths
  // ===========================================================================
  localparam integer GI_W = AO_GI_MEMBER_LSB + MULT_MAX * AO_MEMBER_W;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  generate
    if ((INPUTS != 2) && (INPUTS != 4) && (INPUTS != 8)) begin : g_bad_inputs
      ao_sorter_inputs_must_be_2_4_or_8 u_stop ();
    end
    if ((MULT_MAX < 2) || (MULT_MAX > 15)) begin : g_bad_mult
      ao_sorter_mult_max_must_be_2_to_15 u_stop ();
    end
    if (OPENER_DEPTH < 4) begin : g_bad_depth
      ao_sorter_opener_depth_must_be_4_or_more u_stop ();
    end
  endgenerate

  // ===========================================================================
  // Signals
  // ===========================================================================
  wire                                 rst_n;

  // configuration
  wire                                 cfg_run;
  wire                                 cfg_flush;
  wire [           AO_SO_WINDOW_W-1:0] cfg_window;
  wire [            AO_SO_DELAY_W-1:0] cfg_delay;
  wire [           AO_SO_ENERGY_W-1:0] cfg_e_low;
  wire [           AO_SO_ENERGY_W-1:0] cfg_e_high;
  wire [           AO_SO_RCOUNT_W-1:0] cfg_ring_count;
  wire [           AO_SO_CCOUNT_W-1:0] cfg_crystals;
  wire [            AO_SO_INDEX_W-1:0] cfg_near_min;
  wire [             AO_SO_RING_W-1:0] cfg_ring_diff_max;
  wire [           AO_SO_POLICY_W-1:0] cfg_policy;
  wire [            AO_SO_RECIP_W-1:0] cfg_tof_recip;
  wire [             AO_SO_MULT_W-1:0] cfg_mult;
  wire [              AO_SO_ADD_W-1:0] cfg_add;
  wire [             AO_SO_GATE_W-1:0] cfg_gate;
  wire [            AO_SO_SHIFT_W-1:0] cfg_mark_shift;
  wire [          AO_SO_TIMEOUT_W-1:0] cfg_timeout;
  wire [             AO_SO_JUMP_W-1:0] cfg_jump_max;
  wire [           AO_SO_RESYNC_W-1:0] cfg_resync_length;

  // input screens to merge
  wire [                   INPUTS-1:0] in_valid;
  wire [                   INPUTS-1:0] in_ready;
  wire [           INPUTS*AO_EL_W-1:0] in_elem;
  wire [                   INPUTS-1:0] in_quiet;
  wire [                   INPUTS-1:0] in_idle;
  wire [                   INPUTS-1:0] mg_wait;
  wire [                   INPUTS-1:0] mg_late;
  wire [INPUTS*AO_CI_SCREEN_COUNT-1:0] in_count;

  // merged stream and its fork
  wire                                 mg_valid;
  wire                                 mg_ready;
  wire [                  AO_ME_W-1:0] mg_elem;
  wire                                 mg_idle;
  wire                                 win_ready;
  wire                                 dly_ready;

  // openers
  wire                                 op_valid;
  wire                                 op_ready;
  wire [                  AO_ME_W-1:0] op_elem;

  // groups
  wire                                 pg_valid;
  wire                                 pg_ready;
  wire [                     GI_W-1:0] pg_item;
  wire                                 dg_valid;
  wire                                 dg_ready;
  wire [                     GI_W-1:0] dg_item;
  wire                                 win_single;
  wire                                 win_idle;
  wire                                 dly_idle;

  // pairs
  wire                                 pp_valid;
  wire                                 pp_ready;
  wire [                  AO_PI_W-1:0] pp_item;
  wire                                 dp_valid;
  wire                                 dp_ready;
  wire [                  AO_PI_W-1:0] dp_item;
  wire [                  AO_PP_W-1:0] pp_count;
  wire [                  AO_PP_W-1:0] dp_count;
  wire                                 pp_idle;
  wire                                 dp_idle;

  // formatters
  wire                                 pf_word;
  wire                                 pf_mark;
  wire                                 pf_end;
  wire                                 pf_idle;
  wire                                 df_word;
  wire                                 df_mark;
  wire                                 df_end;
  wire                                 df_idle;

  // counters and status
  wire [       INPUTS*AO_CI_COUNT-1:0] cnt_input_inc;
  wire [              AO_CG_COUNT-1:0] cnt_global_inc;
  wire                                 st_empty;

  // ===========================================================================
  // Reset
  // ===========================================================================
  ao_reset_sync u_reset_sync (
      .clk   (aclk),
      .arst_n(aresetn),
      .rst_n (rst_n)
  );

  // ===========================================================================
  // Input screens
  // ===========================================================================
  genvar input_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      ao_sorter_input u_input (
          .clk              (aclk),
          .rst_n            (rst_n),
          .s_axis_tdata     (s_axis_single_tdata[input_index*64+:64]),
          .s_axis_tvalid    (s_axis_single_tvalid[input_index]),
          .s_axis_tready    (s_axis_single_tready[input_index]),
          .cfg_run          (cfg_run),
          .cfg_flush        (cfg_flush),
          .cfg_ring_count   (cfg_ring_count),
          .cfg_crystals     (cfg_crystals),
          .cfg_e_low        (cfg_e_low),
          .cfg_e_high       (cfg_e_high),
          .cfg_jump_max     (cfg_jump_max),
          .cfg_resync_length(cfg_resync_length),
          .cfg_timeout      (cfg_timeout),
          .in_valid         (in_valid[input_index]),
          .in_ready         (in_ready[input_index]),
          .in_elem          (in_elem[input_index*AO_EL_W+:AO_EL_W]),
          .in_quiet         (in_quiet[input_index]),
          .mg_wait          (mg_wait[input_index]),
          .in_count         (in_count[input_index*AO_CI_SCREEN_COUNT+:AO_CI_SCREEN_COUNT]),
          .in_idle          (in_idle[input_index])
      );

      assign cnt_input_inc[input_index*AO_CI_COUNT+:AO_CI_COUNT] = {
        mg_late[input_index], in_count[input_index*AO_CI_SCREEN_COUNT+:AO_CI_SCREEN_COUNT]
      };
    end
  endgenerate

  // ===========================================================================
  // Merge tree
  // ===========================================================================
  ao_sorter_merge #(
      .INPUTS(INPUTS)
  ) u_merge (
      .clk        (aclk),
      .rst_n      (rst_n),
      .cfg_flush  (cfg_flush),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_elem    (in_elem),
      .in_quiet   (in_quiet),
      .in_idle    (in_idle),
      .mg_wait    (mg_wait),
      .mg_late    (mg_late),
      .mg_valid   (mg_valid),
      .mg_ready   (mg_ready),
      .mg_elem    (mg_elem),
      .mg_idle    (mg_idle)
  );

  // Both windows take every merged element, the delayed one through its FIFO
  assign mg_ready = win_ready & dly_ready;

  // ===========================================================================
  // Prompt window
  // ===========================================================================
  ao_sorter_window #(
      .MULT_MAX(MULT_MAX)
  ) u_window (
      .clk           (aclk),
      .rst_n         (rst_n),
      .cfg_window    (cfg_window),
      .cfg_mark_shift(cfg_mark_shift),
      .win_valid     (mg_valid & dly_ready),
      .win_ready     (win_ready),
      .win_elem      (mg_elem),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_elem       (op_elem),
      .grp_valid     (pg_valid),
      .grp_ready     (pg_ready),
      .grp_item      (pg_item),
      .win_single    (win_single),
      .win_idle      (win_idle)
  );

  // ===========================================================================
  // Delayed window
  // ===========================================================================
  ao_sorter_delayed #(
      .MULT_MAX    (MULT_MAX),
      .OPENER_DEPTH(OPENER_DEPTH)
  ) u_delayed (
      .clk       (aclk),
      .rst_n     (rst_n),
      .cfg_window(cfg_window),
      .cfg_delay (cfg_delay),
      .op_valid  (op_valid),
      .op_ready  (op_ready),
      .op_elem   (op_elem),
      .dly_valid (mg_valid & win_ready),
      .dly_ready (dly_ready),
      .dly_elem  (mg_elem),
      .grp_valid (dg_valid),
      .grp_ready (dg_ready),
      .grp_item  (dg_item),
      .dly_idle  (dly_idle)
  );

  // ===========================================================================
  // Pair formers
  // ===========================================================================
  ao_sorter_pair #(
      .MULT_MAX(MULT_MAX),
      .DELAYED (0)
  ) u_prompt_pair (
      .clk              (aclk),
      .rst_n            (rst_n),
      .cfg_policy       (cfg_policy),
      .cfg_near_min     (cfg_near_min),
      .cfg_ring_diff_max(cfg_ring_diff_max),
      .cfg_crystals     (cfg_crystals),
      .cfg_tof_recip    (cfg_tof_recip),
      .cfg_delay        (cfg_delay),
      .grp_valid        (pg_valid),
      .grp_ready        (pg_ready),
      .grp_item         (pg_item),
      .pr_valid         (pp_valid),
      .pr_ready         (pp_ready),
      .pr_item          (pp_item),
      .pr_count         (pp_count),
      .pr_idle          (pp_idle)
  );

  ao_sorter_pair #(
      .MULT_MAX(MULT_MAX),
      .DELAYED (1)
  ) u_delayed_pair (
      .clk              (aclk),
      .rst_n            (rst_n),
      .cfg_policy       (cfg_policy),
      .cfg_near_min     (cfg_near_min),
      .cfg_ring_diff_max(cfg_ring_diff_max),
      .cfg_crystals     (cfg_crystals),
      .cfg_tof_recip    (cfg_tof_recip),
      .cfg_delay        (cfg_delay),
      .grp_valid        (dg_valid),
      .grp_ready        (dg_ready),
      .grp_item         (dg_item),
      .pr_valid         (dp_valid),
      .pr_ready         (dp_ready),
      .pr_item          (dp_item),
      .pr_count         (dp_count),
      .pr_idle          (dp_idle)
  );

  // ===========================================================================
  // Output formatters
  // ===========================================================================
  ao_sorter_format u_prompt_format (
      .clk          (aclk),
      .rst_n        (rst_n),
      .cfg_mult     (cfg_mult),
      .cfg_add      (cfg_add),
      .cfg_gate     (cfg_gate),
      .pr_valid     (pp_valid),
      .pr_ready     (pp_ready),
      .pr_item      (pp_item),
      .m_axis_tdata (m_axis_prompt_tdata),
      .m_axis_tvalid(m_axis_prompt_tvalid),
      .m_axis_tready(m_axis_prompt_tready),
      .fmt_word     (pf_word),
      .fmt_mark     (pf_mark),
      .fmt_end      (pf_end),
      .fmt_idle     (pf_idle)
  );

  ao_sorter_format u_delayed_format (
      .clk          (aclk),
      .rst_n        (rst_n),
      .cfg_mult     (cfg_mult),
      .cfg_add      (cfg_add),
      .cfg_gate     (cfg_gate),
      .pr_valid     (dp_valid),
      .pr_ready     (dp_ready),
      .pr_item      (dp_item),
      .m_axis_tdata (m_axis_delayed_tdata),
      .m_axis_tvalid(m_axis_delayed_tvalid),
      .m_axis_tready(m_axis_delayed_tready),
      .fmt_word     (df_word),
      .fmt_mark     (df_mark),
      .fmt_end      (df_end),
      .fmt_idle     (df_idle)
  );

  // ===========================================================================
  // Counter pulses and status
  // ===========================================================================
  assign cnt_global_inc = {win_single, pf_mark | df_mark, df_word, dp_count, pf_word, pp_count};

  assign st_empty = (&in_idle) & mg_idle & win_idle & dly_idle & pp_idle & dp_idle
                  & pf_idle & df_idle;

  // ===========================================================================
  // Registers
  // ===========================================================================
  ao_sorter_regs #(
      .INPUTS      (INPUTS),
      .MULT_MAX    (MULT_MAX),
      .OPENER_DEPTH(OPENER_DEPTH)
  ) u_regs (
      .clk              (aclk),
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
      .cfg_run          (cfg_run),
      .cfg_flush        (cfg_flush),
      .cfg_window       (cfg_window),
      .cfg_delay        (cfg_delay),
      .cfg_e_low        (cfg_e_low),
      .cfg_e_high       (cfg_e_high),
      .cfg_ring_count   (cfg_ring_count),
      .cfg_crystals     (cfg_crystals),
      .cfg_near_min     (cfg_near_min),
      .cfg_ring_diff_max(cfg_ring_diff_max),
      .cfg_policy       (cfg_policy),
      .cfg_tof_recip    (cfg_tof_recip),
      .cfg_mult         (cfg_mult),
      .cfg_add          (cfg_add),
      .cfg_gate         (cfg_gate),
      .cfg_mark_shift   (cfg_mark_shift),
      .cfg_timeout      (cfg_timeout),
      .cfg_jump_max     (cfg_jump_max),
      .cfg_resync_length(cfg_resync_length),
      .cnt_input_inc    (cnt_input_inc),
      .cnt_global_inc   (cnt_global_inc),
      .st_quiet         (in_quiet),
      .st_empty         (st_empty),
      .st_end_prompt    (pf_end),
      .st_end_delayed   (df_end),
      .irq              (irq)
  );

endmodule
