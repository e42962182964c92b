// =============================================================================
// ao_setup_endpoint.v : crystal tables and endpoint lookup
// =============================================================================
module ao_setup_endpoint #(
    parameter integer RAM_LATENCY = 2
) (
    clk,
    rst_n,
    ept_take,
    scr_marker,
    scr_marker_bad,
    scr_ring_a,
    scr_index_a,
    scr_ring_b,
    scr_index_b,
    scr_tof,
    scr_mult,
    scr_add,
    reg_tbl_wr,
    reg_tbl_sel,
    reg_tbl_addr,
    reg_tbl_coord,
    ept_valid,
    ept_xa_s1,
    ept_ya_s1,
    ept_za_s1,
    ept_xb_s1,
    ept_yb_s1,
    ept_zb_s1,
    ept_marker_s1,
    ept_marker_bad_s1,
    ept_tof_s1,
    ept_mult_s1,
    ept_add_s1
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW = AO_COORD_W;
  localparam integer TOF_BIN_W = 10;
  localparam integer INRING_W = 2 * CW;
  localparam integer SIDE_W = 2 * AO_RING_W + TOF_BIN_W + AO_MULT_W + AO_ADD_W + 2;

  input clk;
  input rst_n;
  input ept_take;
  input scr_marker;
  input scr_marker_bad;
  input [AO_RING_W-1:0] scr_ring_a;
  input [AO_INDEX_W-1:0] scr_index_a;
  input [AO_RING_W-1:0] scr_ring_b;
  input [AO_INDEX_W-1:0] scr_index_b;
  input [TOF_BIN_W-1:0] scr_tof;
  input [AO_MULT_W-1:0] scr_mult;
  input [AO_ADD_W-1:0] scr_add;
  input reg_tbl_wr;
  input [1:0] reg_tbl_sel;
  input [AO_INDEX_W-1:0] reg_tbl_addr;
  input [CW-1:0] reg_tbl_coord;
  output ept_valid;
  output [CW-1:0] ept_xa_s1;
  output [CW-1:0] ept_ya_s1;
  output [CW-1:0] ept_za_s1;
  output [CW-1:0] ept_xb_s1;
  output [CW-1:0] ept_yb_s1;
  output [CW-1:0] ept_zb_s1;
  output ept_marker_s1;
  output ept_marker_bad_s1;
  output [TOF_BIN_W-1:0] ept_tof_s1;
  output [AO_MULT_W-1:0] ept_mult_s1;
  output [AO_ADD_W-1:0] ept_add_s1;

  // ===========================================================================
  // Crystal tables
  // ===========================================================================
  reg [CW-1:0] ring_z[0:AO_RINGS_MAX-1];

  always @(posedge clk) begin
    if (reg_tbl_wr && (reg_tbl_sel == AO_TBL_RING)) begin
      ring_z[reg_tbl_addr[AO_RING_W-1:0]] <= reg_tbl_coord;
    end
  end

  wire inring_wr = reg_tbl_wr && ((reg_tbl_sel == AO_TBL_INRING_X) || (reg_tbl_sel == AO_TBL_INRING_Y));
  wire [INRING_W-1:0] inring_wr_mask = (reg_tbl_sel == AO_TBL_INRING_X) ? {{CW{1'b0}}, {CW{1'b1}}}
                                                                        : {{CW{1'b1}}, {CW{1'b0}}};
  wire inring_rd_en;
  wire [AO_INDEX_W-1:0] inring_rd_addr;
  wire [INRING_W-1:0] inring_rd_data;

  ao_ram_1r1w #(
      .WIDTH  (INRING_W),
      .DEPTH  (AO_CRYSTALS_MAX),
      .LATENCY(RAM_LATENCY)
  ) u_inring (
      .clk        (clk),
      .ram_rd_en  (inring_rd_en),
      .ram_rd_addr(inring_rd_addr),
      .ram_rd_data(inring_rd_data),
      .ram_wr_en  (inring_wr),
      .ram_wr_addr(reg_tbl_addr),
      .ram_wr_data({2{reg_tbl_coord}}),
      .ram_wr_mask(inring_wr_mask)
  );

  // ===========================================================================
  // Two table reads an event
  // ===========================================================================
  reg second_q;
  reg [RAM_LATENCY:1] front_valid_q;
  reg [SIDE_W-1:0] intake_side;
  reg [AO_INDEX_W-1:0] intake_index_b;
  reg [SIDE_W-1:0] front_side[1:RAM_LATENCY];
  reg [INRING_W-1:0] endpoint_a;

  wire [RAM_LATENCY:0] front_valid = {front_valid_q, second_q};

  assign inring_rd_en   = ept_take || second_q;
  assign inring_rd_addr = second_q ? intake_index_b : scr_index_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q      <= 1'b0;
      front_valid_q <= {RAM_LATENCY{1'b0}};
    end else begin
      second_q      <= ept_take;
      front_valid_q <= front_valid[RAM_LATENCY-1:0];
    end
  end

  always @(posedge clk) begin
    if (ept_take) begin
      intake_side <= {
        scr_marker, scr_marker_bad, scr_ring_a, scr_ring_b, scr_tof, scr_mult, scr_add
      };
      intake_index_b <= scr_index_b;
    end
  end

  always @(posedge clk) begin : front_shift
    integer stage;
    front_side[1] <= intake_side;
    for (stage = 2; stage <= RAM_LATENCY; stage = stage + 1) begin
      front_side[stage] <= front_side[stage-1];
    end
    if (front_valid[RAM_LATENCY-1]) begin
      endpoint_a <= inring_rd_data;
    end
  end

  assign ept_valid = front_valid[RAM_LATENCY];

  // ===========================================================================
  // Stage 1: endpoints
  // ===========================================================================
  wire [SIDE_W-1:0] side_in = front_side[RAM_LATENCY];
  wire [AO_RING_W-1:0] ring_a = side_in[TOF_BIN_W+AO_MULT_W+AO_ADD_W+AO_RING_W+:AO_RING_W];
  wire [AO_RING_W-1:0] ring_b = side_in[TOF_BIN_W+AO_MULT_W+AO_ADD_W+:AO_RING_W];

  reg [CW-1:0] xa_s1;
  reg [CW-1:0] ya_s1;
  reg [CW-1:0] za_s1;
  reg [CW-1:0] xb_s1;
  reg [CW-1:0] yb_s1;
  reg [CW-1:0] zb_s1;
  reg marker_s1;
  reg marker_bad_s1;
  reg [TOF_BIN_W-1:0] tof_s1;
  reg [AO_MULT_W-1:0] mult_s1;
  reg [AO_ADD_W-1:0] add_s1;

  always @(posedge clk) begin
    xa_s1         <= endpoint_a[CW-1:0];
    ya_s1         <= endpoint_a[INRING_W-1:CW];
    za_s1         <= ring_z[ring_a];
    xb_s1         <= inring_rd_data[CW-1:0];
    yb_s1         <= inring_rd_data[INRING_W-1:CW];
    zb_s1         <= ring_z[ring_b];
    marker_s1     <= side_in[SIDE_W-1];
    marker_bad_s1 <= side_in[SIDE_W-2];
    tof_s1        <= side_in[AO_MULT_W+AO_ADD_W+:TOF_BIN_W];
    mult_s1       <= side_in[AO_ADD_W+:AO_MULT_W];
    add_s1        <= side_in[AO_ADD_W-1:0];
  end

  assign ept_xa_s1         = xa_s1;
  assign ept_ya_s1         = ya_s1;
  assign ept_za_s1         = za_s1;
  assign ept_xb_s1         = xb_s1;
  assign ept_yb_s1         = yb_s1;
  assign ept_zb_s1         = zb_s1;
  assign ept_marker_s1     = marker_s1;
  assign ept_marker_bad_s1 = marker_bad_s1;
  assign ept_tof_s1        = tof_s1;
  assign ept_mult_s1       = mult_s1;
  assign ept_add_s1        = add_s1;

endmodule
