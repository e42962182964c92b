// =============================================================================
// ao_sorter_queue_checker.sv : queue order and occupancy assertions
// =============================================================================

module ao_sorter_queue_checker #(
    parameter integer WIDTH   = 64,
    parameter integer DEPTH   = 16,
    parameter integer COUNT_W = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire               q_write,
    input wire [  WIDTH-1:0] q_push_data,
    input wire               q_full,
    input wire               q_pop,
    input wire               q_valid,
    input wire [  WIDTH-1:0] q_head,
    input wire               q_pop_second,
    input wire               q_valid_second,
    input wire [  WIDTH-1:0] q_head_second,
    input wire               q_empty,
    input wire [COUNT_W-1:0] q_level
);

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) int'(q_level) <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) q_full == (int'(q_level) == DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) q_empty == (q_level == 0));

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) q_valid |-> !q_empty);

  a_second_pop :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      q_pop_second |-> q_pop && q_valid_second);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) q_pop |-> q_valid);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) q_write |-> !q_full);

  // ---------------------------------------------------------------------------
  // Words leave in the order they came
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] expected [$];
  logic             order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      order_ok <= 1'b1;
    end else begin
      order_ok <= 1'b1;
      if (q_pop && q_valid) begin
        order_ok <= (expected.size() != 0) && (expected[0] == q_head) &&
            (!q_valid_second || (expected.size() > 1 && expected[1] == q_head_second));
        if (expected.size() != 0) void'(expected.pop_front());
        if (q_pop_second && q_valid_second && expected.size() != 0) void'(expected.pop_front());
      end
      if (q_write) expected.push_back(q_push_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) order_ok);

  // The head is offered no later than two cycles after the queue fills it
  a_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) !q_empty |-> ##[0:2] q_valid || q_pop);

endmodule

bind ao_sorter_queue ao_sorter_queue_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .q_write       (q_write),
    .q_push_data   (q_push_data),
    .q_full        (q_full),
    .q_pop         (q_pop),
    .q_valid       (q_valid),
    .q_head        (q_head),
    .q_pop_second  (q_pop_second),
    .q_valid_second(q_valid_second),
    .q_head_second (q_head_second),
    .q_empty       (q_empty),
    .q_level       (q_level)
);
