// =============================================================================
// ao_motion_sat.v : signed saturation to a narrower width
// =============================================================================
module ao_motion_sat #(
    parameter integer IN_W  = 32,
    parameter integer OUT_W = 16
) (
    sat_in,
    sat_out
);

  input wire [IN_W-1:0] sat_in;
  output wire [OUT_W-1:0] sat_out;

  wire sign = sat_in[IN_W-1];
  wire [IN_W-OUT_W:0] top = sat_in[IN_W-1:OUT_W-1];
  wire fits = (&top) | (~|top);

  assign sat_out = fits ? sat_in[OUT_W-1:0] : {sign, {(OUT_W - 1) {~sign}}};

endmodule
