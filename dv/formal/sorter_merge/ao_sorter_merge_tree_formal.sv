// =============================================================================
// ao_sorter_merge_tree_formal.sv : merged order of a two-level tree, bounded
// =============================================================================
module ao_sorter_merge_tree_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] in_valid,
    input logic [223:0] in_elem,
    input logic [  3:0] in_quiet,
    input logic         mg_ready,
    input logic [ 26:0] base_select
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int INPUTS = 4;
  localparam int TIME_W = AO_SO_TIME_W;
  localparam int KEY_W = TIME_W + AO_SO_INPUT_W;
  localparam int SPAN_W = TIME_W - 2;
  localparam int COUNT_W = 6;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [ INPUTS-1:0] in_ready;
  logic [ INPUTS-1:0] mg_wait;
  logic [ INPUTS-1:0] mg_late;
  logic               mg_valid;
  logic [AO_ME_W-1:0] mg_elem;
  logic               mg_idle;

  ao_sorter_merge #(
      .INPUTS(INPUTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_flush  (1'b0),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_elem    (in_elem),
      .in_quiet   (in_quiet),
      .in_idle    ('0),
      .mg_wait    (mg_wait),
      .mg_late    (mg_late),
      .mg_valid   (mg_valid),
      .mg_ready   (mg_ready),
      .mg_elem    (mg_elem),
      .mg_idle    (mg_idle)
  );

  function automatic logic below(input logic [KEY_W-1:0] key_a, input logic [KEY_W-1:0] key_b);
    logic [TIME_W-1:0] step;
    step = key_a[KEY_W-1-:TIME_W] - key_b[KEY_W-1-:TIME_W];
    return step[TIME_W-1] ||
        ((step == '0) && (key_a[AO_SO_INPUT_W-1:0] < key_b[AO_SO_INPUT_W-1:0]));
  endfunction

  // ---------------------------------------------------------------------------
  // Start in reset, span base held from the first cycle
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  logic [TIME_W-1:0] time_base;

  always_ff @(posedge clk) begin
    if (!started) time_base <= base_select;
  end

  // ---------------------------------------------------------------------------
  // Inputs: held offers, kinds, times inside the span; quiet marks free
  // ---------------------------------------------------------------------------
  logic [  3:0] held_valid;
  logic [223:0] held_elem;

  always_ff @(posedge clk) begin
    held_valid <= in_valid & ~in_ready;
    held_elem  <= in_elem;
  end

  genvar side;
  generate
    for (side = 0; side < INPUTS; side++) begin : g_offer
      logic [TIME_W-1:0] span;
      assign span = in_elem[side*AO_EL_W+AO_EL_TIME_LSB+:TIME_W] - time_base;

      always_comb begin
        if (started && rst_n && held_valid[side]) begin
          assume (in_valid[side]);
          assume (in_elem[side*AO_EL_W+:AO_EL_W] == held_elem[side*AO_EL_W+:AO_EL_W]);
        end
        if (in_valid[side]) begin
          assume (in_elem[side*AO_EL_W+AO_EL_KIND_LSB+1] == 1'b0);
          assume (span[TIME_W-1:SPAN_W] == '0);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Merged order by {time, input index}, and no element twice
  // ---------------------------------------------------------------------------
  wire pop = mg_valid && mg_ready;
  wire [KEY_W-1:0] pop_key = {mg_elem[AO_EL_TIME_LSB+:TIME_W], mg_elem[AO_ME_INPUT_LSB+:3]};
  logic last_valid;
  logic [KEY_W-1:0] last_key;
  logic [COUNT_W-1:0] delivered;
  logic [COUNT_W-1:0] emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_key   <= '0;
      delivered  <= '0;
      emitted    <= '0;
    end else begin
      if (pop) begin
        last_valid <= 1'b1;
        last_key   <= pop_key;
      end
      delivered <= delivered + COUNT_W'($countones(in_valid & in_ready));
      emitted   <= emitted + COUNT_W'(pop);
    end
  end

  always_comb begin
    if (checking) begin
      if (pop && last_valid) assert (!below(pop_key, last_key));
      assert (emitted <= delivered);
    end
  end

  always_comb begin
    if (checking) begin
      cover (pop && last_valid && in_quiet != 4'b0000 && mg_late != 4'b0000);
    end
  end

endmodule
