// =============================================================================
// ao_return.v : image read return crossbar
// =============================================================================
module ao_return #(
    parameter integer LANES       = 4,
    parameter integer BANKS       = 16,
    parameter integer RAM_LATENCY = 1,
    parameter integer BANK_AW     = 10,
    // Derived, keep the defaults
    parameter integer PORTS       = 4,
    parameter integer TAG_W       = 2,
    parameter integer WEIGHT_W    = 25,
    parameter integer VOXEL_W     = 16,
    parameter integer LANE_W      = (LANES > 1) ? $clog2(LANES) : 1,
    parameter integer PAYLOAD_W   = TAG_W + WEIGHT_W + BANK_AW,
    parameter integer ENTRY_W     = VOXEL_W + TAG_W + WEIGHT_W
) (
    clk,
    rst_n,
    arb_bank_valid,
    arb_bank_lane,
    arb_bank_payload,
    img_rd_data,
    ret_valid,
    ret_entry
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [BANKS-1:0] arb_bank_valid;
  input wire [BANKS*LANE_W-1:0] arb_bank_lane;
  // The address field drives the image RAMs at the top and is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BANKS*PAYLOAD_W-1:0] arb_bank_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS*VOXEL_W-1:0] img_rd_data;
  output reg [LANES*PORTS-1:0] ret_valid;
  output reg [LANES*PORTS*ENTRY_W-1:0] ret_entry;

  // ---------------------------------------------------------------------------
  // Match delay to the read data
  // ---------------------------------------------------------------------------
  // Element k of each line is stage s(k+1). The address bits are not carried.
  localparam integer SIDE_W = TAG_W + WEIGHT_W;

  reg  [       RAM_LATENCY*BANKS-1:0] ret_valid_s;
  reg  [RAM_LATENCY*BANKS*LANE_W-1:0] ret_lane_s;
  reg  [RAM_LATENCY*BANKS*SIDE_W-1:0] ret_side_s;
  wire [            BANKS*SIDE_W-1:0] ret_side_s0;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_side
      assign ret_side_s0[b*SIDE_W+:SIDE_W] = arb_bank_payload[b*PAYLOAD_W+BANK_AW+:SIDE_W];
    end
  endgenerate

  integer st;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_s <= {(RAM_LATENCY * BANKS) {1'b0}};
    end else begin
      ret_valid_s[0+:BANKS] <= arb_bank_valid;
      for (st = 1; st < RAM_LATENCY; st = st + 1) begin
        ret_valid_s[st*BANKS+:BANKS] <= ret_valid_s[(st-1)*BANKS+:BANKS];
      end
    end
  end

  always @(posedge clk) begin
    ret_lane_s[0+:BANKS*LANE_W] <= arb_bank_lane;
    ret_side_s[0+:BANKS*SIDE_W] <= ret_side_s0;
    for (st = 1; st < RAM_LATENCY; st = st + 1) begin
      ret_lane_s[st*BANKS*LANE_W+:BANKS*LANE_W] <= ret_lane_s[(st-1)*BANKS*LANE_W+:BANKS*LANE_W];
      ret_side_s[st*BANKS*SIDE_W+:BANKS*SIDE_W] <= ret_side_s[(st-1)*BANKS*SIDE_W+:BANKS*SIDE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Steer to lane ports
  // ---------------------------------------------------------------------------
  // Port p of a lane takes banks p, p + PORTS, p + 2 PORTS and so on, and the
  // matching puts at most one of them on a lane in any cycle.
  localparam integer LAST = (RAM_LATENCY - 1) * BANKS;

  reg     [        LANES*PORTS-1:0] ret_valid_next;
  reg     [LANES*PORTS*ENTRY_W-1:0] ret_entry_next;
  reg                               ret_hit;
  reg     [            ENTRY_W-1:0] ret_bank_entry;
  integer                           sl;
  integer                           sb;

  always @* begin
    ret_valid_next = {(LANES * PORTS) {1'b0}};
    ret_entry_next = {(LANES * PORTS * ENTRY_W) {1'b0}};
    for (sb = 0; sb < BANKS; sb = sb + 1) begin
      ret_bank_entry = {img_rd_data[sb*VOXEL_W+:VOXEL_W], ret_side_s[(LAST+sb)*SIDE_W+:SIDE_W]};
      for (sl = 0; sl < LANES; sl = sl + 1) begin
        ret_hit = ret_valid_s[LAST+sb] & (ret_lane_s[(LAST+sb)*LANE_W+:LANE_W] == sl[LANE_W-1:0]);
        ret_valid_next[sl*PORTS+(sb%PORTS)] = ret_valid_next[sl*PORTS+(sb%PORTS)] | ret_hit;
        ret_entry_next[(sl*PORTS+(sb%PORTS))*ENTRY_W+:ENTRY_W] =
            ret_entry_next[(sl*PORTS+(sb%PORTS))*ENTRY_W+:ENTRY_W]
            | ({ENTRY_W{ret_hit}} & ret_bank_entry);
      end
    end
  end

  // Registered, because the macro read path leaves little of the cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= {(LANES * PORTS) {1'b0}};
    end else begin
      ret_valid <= ret_valid_next;
    end
  end

  always @(posedge clk) begin
    ret_entry <= ret_entry_next;
  end

endmodule
