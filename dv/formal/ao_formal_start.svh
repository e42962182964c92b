// =============================================================================
// ao_formal_start.svh : formal harness start in reset
// =============================================================================
// Included in the body of a harness with clk and rst_n. The first cycle is
// held in reset, and checking is high once the design is out of it.
logic started = 1'b0;

always_ff @(posedge clk) started <= 1'b1;

always_comb begin
  if (!started) assume (!rst_n);
end

wire checking = started && rst_n;
