// =============================================================================
// ao_lane_inc.v : backprojection increments and their pushes
// =============================================================================
module ao_lane_inc #(
    parameter integer BANKS   = 16,
    parameter integer BANK_W  = $clog2(BANKS),
    parameter integer BANK_AW = 10,
    parameter integer DEPTH   = 13
) (
    clk,
    rst_n,
    inc_reserve,
    inc_room,
    inc_in_valid,
    inc_in_tag,
    inc_in_last,
    inc_in_mask,
    inc_in_bank,
    inc_in_addr,
    inc_in_weight,
    inc_mant,
    inc_shift,
    inc_full,
    inc_push_valid,
    inc_push_bank,
    inc_push_entry,
    inc_done_valid,
    inc_done_tag,
    inc_done_last,
    inc_empty
);

  // Most of the shared constants go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire inc_reserve;
  output wire inc_room;
  input wire inc_in_valid;
  input wire [AO_TAG_W-1:0] inc_in_tag;
  input wire inc_in_last;
  input wire [AO_PORTS-1:0] inc_in_mask;
  input wire [AO_PORTS*BANK_W-1:0] inc_in_bank;
  input wire [AO_PORTS*BANK_AW-1:0] inc_in_addr;
  input wire [AO_PORTS*AO_WEIGHT_W-1:0] inc_in_weight;
  input wire [AO_MANT_W-1:0] inc_mant;
  input wire [AO_SHIFT_W-1:0] inc_shift;
  input wire [BANKS-1:0] inc_full;
  output wire [AO_PORTS-1:0] inc_push_valid;
  output wire [AO_PORTS*BANK_W-1:0] inc_push_bank;
  output wire [AO_PORTS*(BANK_AW+AO_ACC_W)-1:0] inc_push_entry;
  output wire inc_done_valid;
  output wire [AO_TAG_W-1:0] inc_done_tag;
  output wire inc_done_last;
  output wire inc_empty;

  // -----------------------------------------------------------------------------
  // Constants
  // -----------------------------------------------------------------------------
  localparam integer CORNERS = AO_PORTS;
  localparam integer ENTRY_W = BANK_AW + AO_ACC_W;
  localparam integer MANT_PART_W = 8;
  localparam integer MANT_TOP_W = AO_MANT_W - 2 * MANT_PART_W;
  localparam integer PART_W = AO_WEIGHT_W + MANT_PART_W;
  localparam integer TOP_W = AO_WEIGHT_W + MANT_TOP_W;
  localparam integer INC_W = 50;
  localparam [AO_SHIFT_W-1:0] SHIFT_ZERO = 6'd50;
  localparam [AO_ACC_W-1:0] INC_MAX = {AO_ACC_W{1'b1}};

  integer                            corner;

  // -----------------------------------------------------------------------------
  // Increment stage 0: step and event scale
  // -----------------------------------------------------------------------------
  // The scale is read from the slot by the step's tag, and that read fans out
  // to every partial product, so it is registered before the multiply. Each
  // corner takes its own copy, zero for an unused corner. The copies differ,
  // so they are not merged, and each one drives a single corner's products.
  reg                                valid_b0;
  reg     [            AO_TAG_W-1:0] tag_b0;
  reg                                last_b0;
  reg     [            AO_PORTS-1:0] mask_b0;
  reg     [     AO_PORTS*BANK_W-1:0] bank_b0;
  reg     [    AO_PORTS*BANK_AW-1:0] addr_b0;
  reg     [AO_PORTS*AO_WEIGHT_W-1:0] weight_b0;
  reg     [   CORNERS*AO_MANT_W-1:0] mant_b0;
  reg     [          AO_SHIFT_W-1:0] shift_b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b0 <= 1'b0;
    end else begin
      valid_b0 <= inc_in_valid;
    end
  end

  always @(posedge clk) begin
    tag_b0    <= inc_in_tag;
    last_b0   <= inc_in_last;
    mask_b0   <= inc_in_mask;
    bank_b0   <= inc_in_bank;
    addr_b0   <= inc_in_addr;
    weight_b0 <= inc_in_weight;
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      mant_b0[corner*AO_MANT_W+:AO_MANT_W] <= inc_mant & {AO_MANT_W{inc_in_mask[corner]}};
    end
    shift_b0 <= inc_shift;
  end

  // -----------------------------------------------------------------------------
  // Increment stage 1: partial products of W x M
  // -----------------------------------------------------------------------------
  reg                        valid_b1;
  reg [        AO_TAG_W-1:0] tag_b1;
  reg                        last_b1;
  reg [        AO_PORTS-1:0] mask_b1;
  reg [ AO_PORTS*BANK_W-1:0] bank_b1;
  reg [AO_PORTS*BANK_AW-1:0] addr_b1;
  reg [ AO_PORTS*PART_W-1:0] prod_lo_b1;
  reg [ AO_PORTS*PART_W-1:0] prod_mid_b1;
  reg [  AO_PORTS*TOP_W-1:0] prod_hi_b1;
  reg [      AO_SHIFT_W-1:0] shift_b1;
  reg                        zero_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b1 <= 1'b0;
    end else begin
      valid_b1 <= valid_b0;
    end
  end

  always @(posedge clk) begin
    tag_b1   <= tag_b0;
    last_b1  <= last_b0;
    mask_b1  <= mask_b0;
    bank_b1  <= bank_b0;
    addr_b1  <= addr_b0;
    shift_b1 <= shift_b0;
    zero_b1  <= (shift_b0 >= SHIFT_ZERO);
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      prod_lo_b1[corner*PART_W+:PART_W] <=
          weight_b0[corner*AO_WEIGHT_W+:AO_WEIGHT_W] * mant_b0[corner*AO_MANT_W+:MANT_PART_W];
      prod_mid_b1[corner*PART_W+:PART_W] <=
          weight_b0[corner*AO_WEIGHT_W+:AO_WEIGHT_W] *
          mant_b0[corner*AO_MANT_W+MANT_PART_W+:MANT_PART_W];
      prod_hi_b1[corner*TOP_W+:TOP_W] <=
          weight_b0[corner*AO_WEIGHT_W+:AO_WEIGHT_W] *
          mant_b0[corner*AO_MANT_W+2*MANT_PART_W+:MANT_TOP_W];
    end
  end

  // -----------------------------------------------------------------------------
  // Increment stage 2: product and rounding bias
  // -----------------------------------------------------------------------------
  reg valid_b2;
  reg [AO_TAG_W-1:0] tag_b2;
  reg last_b2;
  reg [AO_PORTS-1:0] mask_b2;
  reg [AO_PORTS*BANK_W-1:0] bank_b2;
  reg [AO_PORTS*BANK_AW-1:0] addr_b2;
  reg [AO_PORTS*INC_W-1:0] sum_b2;
  reg [AO_SHIFT_W-1:0] shift_b2;
  reg zero_b2;

  // Shifts of 50 and more give zero for every product, so the bias stays in 50 bits.
  wire [INC_W-1:0] round_bias = ((shift_b1 == {AO_SHIFT_W{1'b0}}) || zero_b1) ? {INC_W{1'b0}} :
      ({{(INC_W - 1) {1'b0}}, 1'b1} << (shift_b1 - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b2 <= 1'b0;
    end else begin
      valid_b2 <= valid_b1;
    end
  end

  always @(posedge clk) begin
    tag_b2   <= tag_b1;
    last_b2  <= last_b1;
    mask_b2  <= mask_b1;
    bank_b2  <= bank_b1;
    addr_b2  <= addr_b1;
    shift_b2 <= shift_b1;
    zero_b2  <= zero_b1;
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      sum_b2[corner*INC_W+:INC_W] <=
          {{(INC_W - PART_W) {1'b0}}, prod_lo_b1[corner*PART_W+:PART_W]} +
          {{(INC_W - PART_W - MANT_PART_W) {1'b0}}, prod_mid_b1[corner*PART_W+:PART_W],
           {MANT_PART_W{1'b0}}} +
          {prod_hi_b1[corner*TOP_W+:TOP_W], {(2 * MANT_PART_W) {1'b0}}} +
          round_bias;
    end
  end

  // -----------------------------------------------------------------------------
  // Increment stage 3: shift and saturate
  // -----------------------------------------------------------------------------
  reg                         valid_b3;
  reg [         AO_TAG_W-1:0] tag_b3;
  reg                         last_b3;
  reg [         AO_PORTS-1:0] mask_b3;
  reg [  AO_PORTS*BANK_W-1:0] bank_b3;
  reg [ AO_PORTS*BANK_AW-1:0] addr_b3;
  reg [AO_PORTS*AO_ACC_W-1:0] inc_b3;

  reg [            INC_W-1:0] inc_shifted;
  reg [         AO_ACC_W-1:0] inc_value;
  reg [         AO_PORTS-1:0] inc_mask;
  reg [AO_PORTS*AO_ACC_W-1:0] inc_all;

  always @(*) begin
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      inc_shifted = sum_b2[corner*INC_W+:INC_W] >> shift_b2;
      if (zero_b2) begin
        inc_value = {AO_ACC_W{1'b0}};
      end else if (|inc_shifted[INC_W-1:AO_ACC_W]) begin
        inc_value = INC_MAX;
      end else begin
        inc_value = inc_shifted[AO_ACC_W-1:0];
      end
      inc_all[corner*AO_ACC_W+:AO_ACC_W] = inc_value;
      inc_mask[corner] = mask_b2[corner] && (|inc_value);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b3 <= 1'b0;
    end else begin
      valid_b3 <= valid_b2;
    end
  end

  always @(posedge clk) begin
    tag_b3  <= tag_b2;
    last_b3 <= last_b2;
    mask_b3 <= inc_mask;
    bank_b3 <= bank_b2;
    addr_b3 <= addr_b2;
    inc_b3  <= inc_all;
  end

  // -----------------------------------------------------------------------------
  // Step buffer and pushes
  // -----------------------------------------------------------------------------
  wire [         AO_TAG_W-1:0] push_tag;
  wire [ AO_PORTS*BANK_AW-1:0] push_addr;
  wire [AO_PORTS*AO_ACC_W-1:0] push_inc;

  ao_lane_issue #(
      .BANKS  (BANKS),
      .BANK_W (BANK_W),
      .BANK_AW(BANK_AW),
      .DATA_W (AO_ACC_W),
      .DEPTH  (DEPTH)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_reserve   (inc_reserve),
      .iss_room      (inc_room),
      .iss_in_valid  (valid_b3),
      .iss_in_tag    (tag_b3),
      .iss_in_last   (last_b3),
      .iss_in_mask   (mask_b3),
      .iss_in_bank   (bank_b3),
      .iss_in_addr   (addr_b3),
      .iss_in_data   (inc_b3),
      .iss_full      (inc_full),
      .iss_push_valid(inc_push_valid),
      .iss_push_bank (inc_push_bank),
      .iss_push_addr (push_addr),
      .iss_push_data (push_inc),
      .iss_push_tag  (push_tag),
      .iss_done_valid(inc_done_valid),
      .iss_done_tag  (inc_done_tag),
      .iss_done_last (inc_done_last),
      .iss_empty     (inc_empty)
  );

  genvar entry_corner;
  generate
    for (entry_corner = 0; entry_corner < CORNERS; entry_corner = entry_corner + 1) begin : g_entry
      assign inc_push_entry[entry_corner*ENTRY_W+:ENTRY_W] = {
        push_inc[entry_corner*AO_ACC_W+:AO_ACC_W], push_addr[entry_corner*BANK_AW+:BANK_AW]
      };
    end
  endgenerate

  // Increments are not tagged on the accumulator side.
  wire unused_push_tag = &{1'b0, push_tag};

endmodule
