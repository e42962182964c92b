// =============================================================================
// ao_axil_slave_checker.sv : AXI4-Lite front end assertions
// =============================================================================

module ao_axil_slave_checker #(
    parameter integer ADDR_W       = 16,
    parameter integer DATA_W       = 32,
    parameter integer READ_LATENCY = 0
) (
    input wire                clk,
    input wire                rst_n,
    input wire [  ADDR_W-1:0] s_axil_awaddr,
    input wire                s_axil_awvalid,
    input wire                s_axil_awready,
    input wire [  DATA_W-1:0] s_axil_wdata,
    input wire [DATA_W/8-1:0] s_axil_wstrb,
    input wire                s_axil_wvalid,
    input wire                s_axil_wready,
    input wire [         1:0] s_axil_bresp,
    input wire                s_axil_bvalid,
    input wire                s_axil_bready,
    input wire [  ADDR_W-1:0] s_axil_araddr,
    input wire                s_axil_arvalid,
    input wire                s_axil_arready,
    input wire [  DATA_W-1:0] s_axil_rdata,
    input wire [         1:0] s_axil_rresp,
    input wire                s_axil_rvalid,
    input wire                s_axil_rready,
    input wire                write_strobe,
    input wire [  ADDR_W-3:0] write_word,
    input wire [  DATA_W-1:0] write_data,
    input wire [DATA_W/8-1:0] write_strb,
    input wire                write_error,
    input wire                read_strobe,
    input wire                read_sample,
    input wire [  DATA_W-1:0] read_data,
    input wire                read_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  wire aw_take = s_axil_awvalid & s_axil_awready;
  wire w_take = s_axil_wvalid & s_axil_wready;
  wire b_take = s_axil_bvalid & s_axil_bready;
  wire ar_take = s_axil_arvalid & s_axil_arready;
  wire r_take = s_axil_rvalid & s_axil_rready;

  // Reset and the cycle after it
  reg  after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // Transfers open until their response
  reg aw_open;
  reg w_open;
  reg ar_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_take) aw_open <= 1'b1;
      else if (b_take) aw_open <= 1'b0;
      if (w_take) w_open <= 1'b1;
      else if (b_take) w_open <= 1'b0;
      if (ar_take) ar_open <= 1'b1;
      else if (r_take) ar_open <= 1'b0;
    end
  end

  // Cycles from the read strobe to the decode answer
  reg [7:0] read_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_age <= 8'd0;
    else if (ar_take) read_age <= 8'd0;
    else if (read_age != 8'hFF) read_age <= read_age + 8'd1;
  end

  // ---------------------------------------------------------------------------
  // Nothing taken in reset or the release cycle
  // ---------------------------------------------------------------------------
  a_idle_after_reset :
  assert property (@(posedge clk)
      after_reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid);

  a_no_request_after_reset :
  assert property (@(posedge clk) after_reset |-> !write_strobe && !read_strobe && !read_sample);

  // ---------------------------------------------------------------------------
  // Master side held until ready
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Responses held until ready
  // ---------------------------------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  // ---------------------------------------------------------------------------
  // One write and one read outstanding
  // ---------------------------------------------------------------------------
  a_one_aw :
  assert property (@(posedge clk) disable iff (after_reset) aw_open |-> !s_axil_awready);

  a_one_w :
  assert property (@(posedge clk) disable iff (after_reset) w_open |-> !s_axil_wready);

  a_one_ar :
  assert property (@(posedge clk) disable iff (after_reset) ar_open |-> !s_axil_arready);

  a_b_answers :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_bvalid |-> aw_open && w_open);

  a_r_answers :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_rvalid |-> ar_open);

  // ---------------------------------------------------------------------------
  // Decode requests and their responses
  // ---------------------------------------------------------------------------
  a_write_strobe_open :
  assert property (@(posedge clk) disable iff (after_reset)
      write_strobe |-> aw_open && w_open && !s_axil_bvalid);

  a_write_strobe_once :
  assert property (@(posedge clk) disable iff (after_reset) write_strobe |=> !write_strobe);

  a_write_strobe_prompt :
  assert property (@(posedge clk) disable iff (after_reset)
      aw_open && w_open && !s_axil_bvalid |-> write_strobe);

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (after_reset)
      write_strobe && !write_error |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY);

  a_bresp_slverr :
  assert property (@(posedge clk) disable iff (after_reset)
      write_strobe && write_error |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  a_read_strobe_first :
  assert property (@(posedge clk) disable iff (after_reset)
      read_strobe |-> ar_open && read_age == 8'd0 && !s_axil_rvalid);

  a_read_sample_time :
  assert property (@(posedge clk) disable iff (after_reset)
      read_sample |-> ar_open && read_age == READ_LATENCY && !s_axil_rvalid);

  a_read_strobe_once :
  assert property (@(posedge clk) disable iff (after_reset) read_strobe |=> !read_strobe);

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (after_reset)
      read_sample && !read_error |=>
      s_axil_rvalid && s_axil_rresp == RESP_OKAY && s_axil_rdata == $past(
      read_data
  ));

  a_rresp_slverr :
  assert property (@(posedge clk) disable iff (after_reset)
      read_sample && read_error |=>
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR && s_axil_rdata == '0);

  a_slverr_data_zero :
  assert property (@(posedge clk) disable iff (after_reset)
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0);

  a_r_from_sample :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_rvalid && !$past(
      s_axil_rvalid
  ) |-> $past(
      read_sample
  ));

  a_b_from_strobe :
  assert property (@(posedge clk) disable iff (after_reset) s_axil_bvalid && !$past(
      s_axil_bvalid
  ) |-> $past(
      write_strobe
  ));

  // Request payloads are the ones taken from the port
  a_write_word :
  assert property (@(posedge clk) disable iff (after_reset) aw_take |=> write_word == $past(
      s_axil_awaddr[ADDR_W-1:2]
  ));

  a_write_data :
  assert property (@(posedge clk) disable iff (after_reset) w_take |=> write_data == $past(
      s_axil_wdata
  ) && write_strb == $past(
      s_axil_wstrb
  ));

endmodule

bind ao_axil_slave ao_axil_slave_checker #(
    .ADDR_W      (ADDR_W),
    .DATA_W      (DATA_W),
    .READ_LATENCY(READ_LATENCY)
) u_axil_checker (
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
    .write_strobe  (write_strobe),
    .write_word    (write_word),
    .write_data    (write_data),
    .write_strb    (write_strb),
    .write_error   (write_error),
    .read_strobe   (read_strobe),
    .read_sample   (axl_rd_sample),
    .read_data     (read_data),
    .read_error    (read_error)
);
