// =============================================================================
// ao_ratio_checker.sv : ratio unit assertions
// =============================================================================
module ao_ratio_checker #(
    parameter integer LANES   = 4,
    parameter integer LANE_W  = 2,
    parameter integer RET_W   = 33,
    parameter integer LATENCY = 25
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ LANES-1:0] lan_rat_valid,
    input wire [ LANES-1:0] rat_grant,
    input wire [LANE_W-1:0] pick_lane,
    input wire              rat_ret_valid,
    input wire [LANE_W-1:0] rat_ret_lane,
    input wire [ RET_W-1:0] rat_ret_entry,
    input wire              rat_clamp_pulse,
    input wire              rat_idle
);

  localparam integer MANT_MSB = 26;
  localparam integer MANT_LSB = 2;
  localparam integer SHIFT_LSB = 27;
  localparam integer WAIT_W = 8;

  // ===========================================================================
  // Grants
  // ===========================================================================
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rat_grant));

  a_grant_to_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rat_grant & ~lan_rat_valid) == '0);

  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (|lan_rat_valid) |-> (|rat_grant));

  // Rotating order: a waiting lane is served within LANES cycles
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      reg [WAIT_W-1:0] wait_cycles;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cycles <= '0;
        end else if (lan_rat_valid[gl] && !rat_grant[gl]) begin
          wait_cycles <= wait_cycles + 1'b1;
        end else begin
          wait_cycles <= '0;
        end
      end

      a_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          lan_rat_valid[gl] && !rat_grant[gl] |=> lan_rat_valid[gl]);

      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < LANES);
    end
  endgenerate

  // ===========================================================================
  // Results
  // ===========================================================================
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|rat_grant) |-> ##LATENCY rat_ret_valid && (rat_ret_lane == $past(
      pick_lane, LATENCY
  )));

  a_result_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !(|rat_grant) |-> ##LATENCY !rat_ret_valid);

  a_result_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rat_ret_valid |-> rat_ret_entry[MANT_MSB]
      || (rat_ret_entry[MANT_MSB:MANT_LSB] == '0 && rat_ret_entry[RET_W-1:SHIFT_LSB] == '0));

  // ===========================================================================
  // Idle
  // ===========================================================================
  a_busy_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (|rat_grant) |=> !rat_idle);

  a_busy_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) rat_ret_valid |-> !rat_idle);

  a_busy_with_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) rat_clamp_pulse |-> !rat_idle);

endmodule

bind ao_ratio ao_ratio_checker #(
    .LANES  (LANES),
    .LANE_W (LANE_W),
    .RET_W  (RET_W),
    .LATENCY(ST_OUT)
) u_ao_ratio_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .lan_rat_valid  (lan_rat_valid),
    .rat_grant      (rat_grant),
    .pick_lane      (pick_lane),
    .rat_ret_valid  (rat_ret_valid),
    .rat_ret_lane   (rat_ret_lane),
    .rat_ret_entry  (rat_ret_entry),
    .rat_clamp_pulse(rat_clamp_pulse),
    .rat_idle       (rat_idle)
);
