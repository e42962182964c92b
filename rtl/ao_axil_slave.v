// =============================================================================
// ao_axil_slave.v : AXI4-Lite slave front end
// =============================================================================
module ao_axil_slave #(
    parameter integer ADDR_W       = 16,
    parameter integer DATA_W       = 32,
    parameter integer READ_LATENCY = 0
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
    write_strobe,
    write_word,
    write_data,
    write_strb,
    write_error,
    read_strobe,
    read_word,
    read_data,
    read_error
);

  // ---------------------------------------------------------------------------
  // Widths and responses
  // ---------------------------------------------------------------------------
  localparam integer STRB_W = DATA_W / 8;
  localparam integer WORD_W = ADDR_W - 2;
  localparam integer STAGE_W = READ_LATENCY + 1;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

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
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;

  output wire write_strobe;
  output reg [WORD_W-1:0] write_word;
  output reg [DATA_W-1:0] write_data;
  output reg [STRB_W-1:0] write_strb;
  input wire write_error;

  output wire read_strobe;
  output reg [WORD_W-1:0] read_word;
  input wire [DATA_W-1:0] read_data;
  input wire read_error;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    if ((READ_LATENCY < 0) || (DATA_W % 8 != 0) || (ADDR_W < 3)) begin : g_bad_parameter
      ao_axil_slave_parameters_out_of_range u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Ready after reset
  // ---------------------------------------------------------------------------
  // Ready rises one cycle after the synchronized release, so no transfer is
  // taken in the release cycle.
  reg axl_ready_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axl_ready_en <= 1'b0;
    end else begin
      axl_ready_en <= 1'b1;
    end
  end

  // Address bits 1:0 are ignored
  wire unused_byte_offset;
  assign unused_byte_offset = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  reg  axl_aw_held;
  reg  axl_w_held;

  wire axl_aw_take;
  wire axl_w_take;

  assign s_axil_awready = axl_ready_en & ~axl_aw_held & ~s_axil_bvalid;
  assign s_axil_wready = axl_ready_en & ~axl_w_held & ~s_axil_bvalid;
  assign axl_aw_take = s_axil_awvalid & s_axil_awready;
  assign axl_w_take = s_axil_wvalid & s_axil_wready;
  assign write_strobe = axl_aw_held & axl_w_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axl_aw_held <= 1'b0;
      axl_w_held  <= 1'b0;
    end else begin
      if (axl_aw_take) begin
        axl_aw_held <= 1'b1;
      end else if (write_strobe) begin
        axl_aw_held <= 1'b0;
      end
      if (axl_w_take) begin
        axl_w_held <= 1'b1;
      end else if (write_strobe) begin
        axl_w_held <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (axl_aw_take) begin
      write_word <= s_axil_awaddr[ADDR_W-1:2];
    end
    if (axl_w_take) begin
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
  end

  // Write response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (write_strobe) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  // Stage 0 is the read strobe, and the decode answers on stage
  // READ_LATENCY. The address stays busy until the R handshake.
  reg axl_rd_busy;
  reg [STAGE_W-1:0] axl_rd_stage;

  wire axl_ar_take;
  wire [STAGE_W:0] axl_rd_shift;
  wire axl_rd_sample;

  assign s_axil_arready = axl_ready_en & ~axl_rd_busy;
  assign axl_ar_take = s_axil_arvalid & s_axil_arready;
  assign axl_rd_shift = {axl_rd_stage, axl_ar_take};
  assign read_strobe = axl_rd_stage[0];
  assign axl_rd_sample = axl_rd_stage[READ_LATENCY];

  // The last stage leaves the shift
  wire unused_rd_shift;
  assign unused_rd_shift = axl_rd_shift[STAGE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axl_rd_busy  <= 1'b0;
      axl_rd_stage <= {STAGE_W{1'b0}};
    end else begin
      if (axl_ar_take) begin
        axl_rd_busy <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        axl_rd_busy <= 1'b0;
      end
      axl_rd_stage <= axl_rd_shift[STAGE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (axl_ar_take) begin
      read_word <= s_axil_araddr[ADDR_W-1:2];
    end
  end

  // Read response, zero data with SLVERR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= {DATA_W{1'b0}};
    end else if (axl_rd_sample) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= read_error ? RESP_SLVERR : RESP_OKAY;
      s_axil_rdata  <= read_error ? {DATA_W{1'b0}} : read_data;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
