// =============================================================================
// ao_lane_issue.v : step buffer and per-bank corner pushes
// =============================================================================
module ao_lane_issue #(
    parameter integer BANKS   = 16,
    parameter integer BANK_W  = $clog2(BANKS),
    parameter integer BANK_AW = 10,
    parameter integer DATA_W  = 25,
    parameter integer DEPTH   = 8,
    parameter integer CNT_W   = $clog2(DEPTH + 1)
) (
    clk,
    rst_n,
    iss_reserve,
    iss_room,
    iss_in_valid,
    iss_in_tag,
    iss_in_last,
    iss_in_mask,
    iss_in_bank,
    iss_in_addr,
    iss_in_data,
    iss_full,
    iss_push_valid,
    iss_push_bank,
    iss_push_addr,
    iss_push_data,
    iss_push_tag,
    iss_done_valid,
    iss_done_tag,
    iss_done_last,
    iss_empty
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_reserve;
  output wire iss_room;
  input wire iss_in_valid;
  input wire [1:0] iss_in_tag;
  input wire iss_in_last;
  input wire [3:0] iss_in_mask;
  input wire [4*BANK_W-1:0] iss_in_bank;
  input wire [4*BANK_AW-1:0] iss_in_addr;
  input wire [4*DATA_W-1:0] iss_in_data;
  input wire [BANKS-1:0] iss_full;
  output wire [3:0] iss_push_valid;
  output wire [4*BANK_W-1:0] iss_push_bank;
  output wire [4*BANK_AW-1:0] iss_push_addr;
  output wire [4*DATA_W-1:0] iss_push_data;
  output wire [1:0] iss_push_tag;
  output wire iss_done_valid;
  output wire [1:0] iss_done_tag;
  output wire iss_done_last;
  output wire iss_empty;

  localparam integer CORNERS = 4;
  localparam integer TAG_W = 2;
  localparam integer ENTRY_W = TAG_W + 1 + CORNERS + CORNERS * (BANK_W + BANK_AW + DATA_W);
  localparam integer MASK_LSB = TAG_W + 1;
  localparam integer BANK_LSB = MASK_LSB + CORNERS;
  localparam integer ADDR_LSB = BANK_LSB + CORNERS * BANK_W;
  localparam integer DATA_LSB = ADDR_LSB + CORNERS * BANK_AW;
  localparam [CNT_W-1:0] DEPTH_COUNT = DEPTH[CNT_W-1:0];

  // -----------------------------------------------------------------------------
  // Credits for steps in flight and stored
  // -----------------------------------------------------------------------------
  reg  [CNT_W-1:0] iss_used;
  wire             iss_fifo_pop;

  assign iss_room = (iss_used < DEPTH_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_used <= {CNT_W{1'b0}};
    end else if (iss_reserve && !iss_fifo_pop) begin
      iss_used <= iss_used + 1'b1;
    end else if (iss_fifo_pop && !iss_reserve) begin
      iss_used <= iss_used - 1'b1;
    end
  end

  // -----------------------------------------------------------------------------
  // Step buffer
  // -----------------------------------------------------------------------------
  wire [ENTRY_W-1:0] iss_in_entry;
  wire [ENTRY_W-1:0] iss_fifo_head;
  wire               iss_fifo_empty;
  wire               iss_fifo_full;

  assign iss_in_entry = {
    iss_in_data, iss_in_addr, iss_in_bank, iss_in_mask, iss_in_last, iss_in_tag
  };

  ao_lane_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (iss_in_valid),
      .fifo_push_data(iss_in_entry),
      .fifo_pop      (iss_fifo_pop),
      .fifo_head     (iss_fifo_head),
      .fifo_empty    (iss_fifo_empty),
      .fifo_full     (iss_fifo_full)
  );

  // -----------------------------------------------------------------------------
  // Head step
  // -----------------------------------------------------------------------------
  reg                     iss_head_valid;
  reg     [          3:0] iss_head_rem;
  reg     [          1:0] iss_head_tag;
  reg                     iss_head_last;
  reg     [ 4*BANK_W-1:0] iss_head_bank;
  reg     [4*BANK_AW-1:0] iss_head_addr;
  reg     [ 4*DATA_W-1:0] iss_head_data;

  reg     [          3:0] iss_push;
  reg     [          3:0] iss_conflict;
  integer                 corner;
  integer                 earlier;

  // A later corner waits while an earlier one of the same bank is pending, so
  // two corners never enter one bank queue in one cycle.
  always @(*) begin
    for (corner = 0; corner < CORNERS; corner = corner + 1) begin
      iss_conflict[corner] = 1'b0;
      for (earlier = 0; earlier < corner; earlier = earlier + 1) begin
        if (iss_head_rem[earlier] &&
            (iss_head_bank[earlier*BANK_W+:BANK_W] == iss_head_bank[corner*BANK_W+:BANK_W])) begin
          iss_conflict[corner] = 1'b1;
        end
      end
      iss_push[corner] = iss_head_valid && iss_head_rem[corner] && !iss_conflict[corner] &&
          !iss_full[iss_head_bank[corner*BANK_W+:BANK_W]];
    end
  end

  wire [3:0] iss_rem_next = iss_head_rem & ~iss_push;
  wire       iss_step_done = iss_head_valid && (iss_rem_next == 4'b0000);
  wire       iss_head_load = !iss_fifo_empty && (!iss_head_valid || iss_step_done);

  assign iss_fifo_pop = iss_head_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_head_valid <= 1'b0;
      iss_head_rem   <= 4'b0000;
    end else if (iss_head_load) begin
      iss_head_valid <= 1'b1;
      iss_head_rem   <= iss_fifo_head[MASK_LSB+:CORNERS];
    end else if (iss_step_done) begin
      iss_head_valid <= 1'b0;
      iss_head_rem   <= 4'b0000;
    end else begin
      iss_head_rem <= iss_rem_next;
    end
  end

  always @(posedge clk) begin
    if (iss_head_load) begin
      iss_head_tag  <= iss_fifo_head[0+:TAG_W];
      iss_head_last <= iss_fifo_head[TAG_W];
      iss_head_bank <= iss_fifo_head[BANK_LSB+:CORNERS*BANK_W];
      iss_head_addr <= iss_fifo_head[ADDR_LSB+:CORNERS*BANK_AW];
      iss_head_data <= iss_fifo_head[DATA_LSB+:CORNERS*DATA_W];
    end
  end

  // -----------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------
  assign iss_push_valid = iss_push;
  assign iss_push_bank  = iss_head_bank;
  assign iss_push_addr  = iss_head_addr;
  assign iss_push_data  = iss_head_data;
  assign iss_push_tag   = iss_head_tag;
  assign iss_done_valid = iss_step_done;
  assign iss_done_tag   = iss_head_tag;
  assign iss_done_last  = iss_head_last;
  assign iss_empty      = (iss_used == {CNT_W{1'b0}}) && !iss_head_valid;

  // The full flag only feeds the checker.
  wire unused_fifo_full = iss_fifo_full;

endmodule
