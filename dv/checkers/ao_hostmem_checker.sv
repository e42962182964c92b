// =============================================================================
// ao_hostmem_checker.sv : AXI4 host port assertions
// =============================================================================
module ao_hostmem_checker (
    input wire         clk,
    input wire         rst_n,
    input wire [  3:0] s_axi_awid,
    input wire [ 23:0] s_axi_awaddr,
    input wire [  7:0] s_axi_awlen,
    input wire [  2:0] s_axi_awsize,
    input wire [  1:0] s_axi_awburst,
    input wire         s_axi_awvalid,
    input wire         s_axi_awready,
    input wire [255:0] s_axi_wdata,
    input wire [ 31:0] s_axi_wstrb,
    input wire         s_axi_wlast,
    input wire         s_axi_wvalid,
    input wire         s_axi_wready,
    input wire [  3:0] s_axi_bid,
    input wire [  1:0] s_axi_bresp,
    input wire         s_axi_bvalid,
    input wire         s_axi_bready,
    input wire [  3:0] s_axi_arid,
    input wire [ 23:0] s_axi_araddr,
    input wire [  7:0] s_axi_arlen,
    input wire [  2:0] s_axi_arsize,
    input wire [  1:0] s_axi_arburst,
    input wire         s_axi_arvalid,
    input wire         s_axi_arready,
    input wire [  3:0] s_axi_rid,
    input wire [255:0] s_axi_rdata,
    input wire [  1:0] s_axi_rresp,
    input wire         s_axi_rlast,
    input wire         s_axi_rvalid,
    input wire         s_axi_rready,
    input wire [  2:0] ctl_state,
    input wire         ctl_cmd_pending,
    input wire         bank_access,
    input wire         hm_burst_open
);

  localparam [2:0] STATE_IDLE = 3'd0;

  // ===========================================================================
  // Burst tracking
  // ===========================================================================
  reg [8:0] len_q;
  reg [8:0] w_beats_q;
  reg [8:0] r_beats_q;
  reg       write_open_q;
  reg       read_open_q;
  reg [3:0] id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
      read_open_q  <= 1'b0;
      w_beats_q    <= '0;
      r_beats_q    <= '0;
      len_q        <= '0;
      id_q         <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        write_open_q <= 1'b1;
        w_beats_q    <= '0;
        len_q        <= {1'b0, s_axi_awlen};
        id_q         <= s_axi_awid;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        read_open_q <= 1'b1;
        r_beats_q   <= '0;
        len_q       <= {1'b0, s_axi_arlen};
        id_q        <= s_axi_arid;
      end
      if (s_axi_wvalid && s_axi_wready) w_beats_q <= w_beats_q + 1'b1;
      if (s_axi_rvalid && s_axi_rready) r_beats_q <= r_beats_q + 1'b1;
      if (s_axi_bvalid && s_axi_bready) write_open_q <= 1'b0;
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) read_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Master side
  // ===========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}))
  else $error("AW dropped or changed under back-pressure");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}))
  else $error("AR dropped or changed under back-pressure");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable({s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
  else $error("W dropped or changed under back-pressure");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> s_axi_wlast == (w_beats_q == len_q))
  else $error("WLAST not on beat AWLEN");

  // ===========================================================================
  // Slave side
  // ===========================================================================
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable({s_axi_bid, s_axi_bresp}))
  else $error("B dropped or changed under back-pressure");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}))
  else $error("R dropped or changed under back-pressure");

  a_b_after_last_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> write_open_q && (w_beats_q == len_q + 1'b1))
  else $error("B before the last W beat");

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bid == id_q)
  else $error("BID differs from AWID");

  a_r_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> read_open_q && (r_beats_q <= len_q) && (s_axi_rid == id_q))
  else $error("R beat outside a read burst or past ARLEN");

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (r_beats_q == len_q))
  else $error("RLAST not on beat ARLEN");

  a_r_err_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rresp != 2'b00 |-> s_axi_rdata == '0)
  else $error("read data not zero on SLVERR");

  a_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awready || s_axi_arready |-> !hm_burst_open && !(s_axi_awready && s_axi_arready))
  else $error("burst taken while one is open");

  a_open_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      hm_burst_open == (write_open_q || read_open_q))
  else $error("hm_burst_open differs from the open burst");

  a_no_burst_on_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awready || s_axi_arready |-> !ctl_cmd_pending)
  else $error("burst taken while a command is pending");

  a_banks_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n) bank_access |-> ctl_state == STATE_IDLE)
  else $error("bank access outside IDLE");

  // Ready outputs stay low in the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !s_axi_awready && !s_axi_arready && !s_axi_wready)
  else $error("ready in the first cycle after reset");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_arready && !s_axi_wready
      && !s_axi_bvalid && !s_axi_rvalid)
  else $error("ready or valid in reset");

endmodule

bind ao_hostmem ao_hostmem_checker u_ao_hostmem_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awid     (s_axi_awid),
    .s_axi_awaddr   (s_axi_awaddr),
    .s_axi_awlen    (s_axi_awlen),
    .s_axi_awsize   (s_axi_awsize),
    .s_axi_awburst  (s_axi_awburst),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_wdata    (s_axi_wdata),
    .s_axi_wstrb    (s_axi_wstrb),
    .s_axi_wlast    (s_axi_wlast),
    .s_axi_wvalid   (s_axi_wvalid),
    .s_axi_wready   (s_axi_wready),
    .s_axi_bid      (s_axi_bid),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_arid     (s_axi_arid),
    .s_axi_araddr   (s_axi_araddr),
    .s_axi_arlen    (s_axi_arlen),
    .s_axi_arsize   (s_axi_arsize),
    .s_axi_arburst  (s_axi_arburst),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_rid      (s_axi_rid),
    .s_axi_rdata    (s_axi_rdata),
    .s_axi_rresp    (s_axi_rresp),
    .s_axi_rlast    (s_axi_rlast),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .ctl_state      (ctl_state),
    .ctl_cmd_pending(ctl_cmd_pending),
    .bank_access    (|{hm_img_rd_en, hm_img_wr_en, hm_acc_rd_en, hm_acc_wr_en}),
    .hm_burst_open  (hm_burst_open)
);
