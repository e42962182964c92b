// =============================================================================
// ao_sorter_merge_checker.sv : merged order, END and element balance
// =============================================================================

module ao_sorter_merge_checker #(
    parameter integer INPUTS = 4,
    parameter integer EL_W   = 56,
    parameter integer ME_W   = 59,
    parameter integer TIME_W = 27
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   cfg_flush,
    input wire [     INPUTS-1:0] in_valid,
    input wire [     INPUTS-1:0] in_ready,
    input wire [INPUTS*EL_W-1:0] in_elem,
    input wire [     INPUTS-1:0] in_idle,
    input wire [     INPUTS-1:0] mg_late,
    input wire                   mg_valid,
    input wire                   mg_ready,
    input wire [       ME_W-1:0] mg_elem,
    input wire                   mg_idle,
    input wire                   end_push,
    input wire                   end_sent,
    input wire                   tree_idle,
    input wire [     INPUTS-1:0] in_quiet,
    input wire [     INPUTS-1:0] late_drop
);

  // The shared header holds every unit's constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ao_sorter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INPUT_W = AO_SO_INPUT_W;

  reg after_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  wire pop = mg_valid & mg_ready;
  wire [1:0] pop_kind = mg_elem[AO_EL_KIND_LSB+:2];
  wire pop_end = pop && (pop_kind == AO_EL_KIND_END);
  wire [TIME_W-1:0] pop_time = mg_elem[AO_EL_TIME_LSB+:TIME_W];
  wire [INPUT_W-1:0] pop_input = mg_elem[AO_ME_INPUT_LSB+:INPUT_W];

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_merged_held :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      mg_valid && !mg_ready |=> mg_valid && $stable(
      mg_elem
  ));

  a_input_index :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      mg_valid && (mg_elem[AO_EL_KIND_LSB+:2] != AO_EL_KIND_END) |-> int'(pop_input) < INPUTS);

  a_inputs_idle_offer :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) (in_idle & in_valid) == '0);

  // The per-input drain relies on an empty input staying empty under FLUSH
  a_flush_idle_kept :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      cfg_flush ##1 cfg_flush |-> (in_idle & $past(in_idle)) == $past(in_idle));

  // ---------------------------------------------------------------------------
  // Merged order by {time, input index}
  // ---------------------------------------------------------------------------
  reg               last_valid;
  reg [ TIME_W-1:0] last_time;
  reg [INPUT_W-1:0] last_input;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_time  <= '0;
      last_input <= '0;
    end else if (pop_end) begin
      last_valid <= 1'b0;
    end else if (pop) begin
      last_valid <= 1'b1;
      last_time  <= pop_time;
      last_input <= pop_input;
    end
  end

  wire [TIME_W-1:0] step = pop_time - last_time;
  wire below_last = step[TIME_W-1] || ((step == '0) && (pop_input < last_input));

  a_merged_order :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset)
      pop && !pop_end && last_valid |-> !below_last);

  // ---------------------------------------------------------------------------
  // END once a flush, after everything else
  // ---------------------------------------------------------------------------
  a_end_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) end_push |-> cfg_flush && (&in_idle));

  a_end_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) end_push |-> tree_idle);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) end_sent |-> !end_push);

  // Nothing follows END until FLUSH clears
  reg end_taken;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_taken <= 1'b0;
    else if (!cfg_flush) end_taken <= 1'b0;
    else if (pop_end) end_taken <= 1'b1;
  end

  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n || after_reset) end_taken |-> !mg_valid);

  // ---------------------------------------------------------------------------
  // Every single delivered is emitted once or counted late
  // ---------------------------------------------------------------------------
  genvar input_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_balance
      wire [EL_W-1:0] elem = in_elem[input_index*EL_W+:EL_W];
      wire deliver_single = in_valid[input_index] && in_ready[input_index] &&
          (elem[AO_EL_KIND_LSB+:2] == AO_EL_KIND_SINGLE);
      wire emit_single = pop && (pop_kind == AO_EL_KIND_SINGLE) && (int'(pop_input) == input_index);
      integer delivered;
      integer emitted;
      integer late;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delivered <= 0;
          emitted   <= 0;
          late      <= 0;
        end else begin
          delivered <= delivered + int'(deliver_single);
          emitted   <= emitted + int'(emit_single);
          late      <= late + int'(mg_late[input_index]);
        end
      end

      // A late drop needs a cause: the input was quiet, or went back in time,
      // since the last END
      reg               seen_quiet;
      reg               seen_back;
      reg               sent_before;
      reg  [TIME_W-1:0] sent_time;
      wire [TIME_W-1:0] send_step = elem[AO_EL_TIME_LSB+:TIME_W] - sent_time;
      wire              deliver = in_valid[input_index] && in_ready[input_index];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_quiet  <= 1'b0;
          seen_back   <= 1'b0;
          sent_before <= 1'b0;
          sent_time   <= '0;
        end else if (end_push) begin
          seen_quiet  <= 1'b0;
          seen_back   <= 1'b0;
          sent_before <= 1'b0;
        end else begin
          if (in_quiet[input_index]) seen_quiet <= 1'b1;
          if (deliver && sent_before && send_step[TIME_W-1]) seen_back <= 1'b1;
          if (deliver) begin
            sent_before <= 1'b1;
            sent_time   <= elem[AO_EL_TIME_LSB+:TIME_W];
          end
        end
      end

      a_late_has_cause :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          late_drop[input_index] |-> seen_quiet || seen_back);

      a_late_pulse :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          mg_late[input_index] == $past(
          late_drop[input_index]
      ));

      a_no_duplicate :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          emitted + late <= delivered);

      a_nothing_lost :
      assert property (@(posedge clk) disable iff (!rst_n || after_reset)
          mg_idle |-> emitted + late == delivered);
    end
  endgenerate

endmodule

bind ao_sorter_merge ao_sorter_merge_checker #(
    .INPUTS(INPUTS),
    .EL_W  (AO_EL_W),
    .ME_W  (AO_ME_W),
    .TIME_W(AO_SO_TIME_W)
) u_merge_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_flush  (cfg_flush),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_elem    (in_elem),
    .in_idle    (in_idle),
    .mg_late    (mg_late),
    .mg_valid   (mg_valid),
    .mg_ready   (mg_ready),
    .mg_elem    (mg_elem),
    .mg_idle    (mg_idle),
    .end_push   (mg_end_push),
    .end_sent   (mg_end_sent),
    .tree_idle  (mg_tree_idle),
    .in_quiet   (in_quiet),
    .late_drop  (ch_late[2*INPUTS-1:INPUTS])
);
