// =============================================================================
// ao_rmw_cover.sv : accumulator forwarding and saturation cover points
// =============================================================================
module ao_rmw_cover #(
    parameter integer HISTORY = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               rmw_valid_s0,
    input wire [HISTORY-1:0] rmw_hit_s0,
    input wire               rmw_sat_pulse,
    input wire               rmw_neighbour_add,
    input wire               dir_sel,
    input wire               dir_wr_en
);

  // ===========================================================================
  // Forward distance
  // ===========================================================================
  // Distance d means the older add to the same word issued d cycles earlier.
  // Zero stands for no hit, and a second hit is counted apart because only
  // the youngest one is used.
  integer distance;
  integer hits;
  integer k;

  always @* begin
    distance = 0;
    hits     = 0;
    for (k = HISTORY - 1; k >= 0; k = k - 1) begin
      if (rmw_hit_s0[k]) begin
        distance = k + 1;
        hits     = hits + 1;
      end
    end
  end

  covergroup cg_rmw @(posedge clk);
    cp_distance: coverpoint distance iff (rst_n && rmw_valid_s0) {
      bins none = {0}; bins distance[] = {[1 : HISTORY]};
    }
    cp_multiple_hits: coverpoint (hits > 1) iff (rst_n && rmw_valid_s0) {bins seen = {1'b1};}
    cp_saturation: coverpoint rmw_sat_pulse iff (rst_n) {bins seen = {1'b1};}
    cp_neighbour_add: coverpoint rmw_neighbour_add iff (rst_n) {bins seen = {1'b1};}
    cp_direct_write: coverpoint (dir_sel && dir_wr_en) iff (rst_n) {bins seen = {1'b1};}
  endgroup

  cg_rmw rmw_cover = new;

endmodule

bind ao_rmw ao_rmw_cover #(
    .HISTORY(HISTORY)
) u_rmw_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rmw_valid_s0 (rmw_valid_s0),
    .rmw_hit_s0   (rmw_hit_s0),
    .rmw_sat_pulse(rmw_sat_pulse),
    // an add based on the other word of the row written just before
    .rmw_neighbour_add(rmw_valid_s[PIPE-1] & rmw_fwd_add[0] & ~rmw_same_half_q),
    .dir_sel      (dir_sel),
    .dir_wr_en    (dir_wr_en)
);
