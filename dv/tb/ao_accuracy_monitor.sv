// =============================================================================
// ao_accuracy_monitor.sv : ratio unit inputs written to a file
// =============================================================================
module ao_accuracy_monitor #(
    parameter integer LANES  = 4,
    parameter integer REQ_W  = 115,
    parameter integer TAG_W  = 2,
    parameter integer FSUM_W = 48,
    parameter integer MULT_W = 24,
    parameter integer ADD_W  = 24,
    parameter integer LEN_W  = 17
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [      LANES-1:0] lan_rat_valid,
    input wire [      LANES-1:0] rat_grant,
    input wire [LANES*REQ_W-1:0] lan_rat_entry
);

  localparam integer FSUM_LSB = TAG_W;
  localparam integer MULT_LSB = FSUM_LSB + FSUM_W;
  localparam integer ADD_LSB = MULT_LSB + MULT_W;
  localparam integer LEN_LSB = ADD_LSB + ADD_W;

  integer fd;
  bit     in_reset;
  string  path;

  // ===========================================================================
  // Log file
  // ===========================================================================
  initial begin
    fd = 0;
    in_reset = 1'b0;
    if ($value$plusargs("ratio_log=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $error("cannot open the ratio log %s", path);
    end
  end

  final if (fd != 0) $fclose(fd);

  // ===========================================================================
  // Granted events
  // ===========================================================================
  // A reset line opens every segment, so events cut by a reset can be told
  // from the ones after it.
  always @(posedge clk) begin
    if (fd != 0) begin
      if (rst_n !== 1'b1) begin
        if (!in_reset) begin
          $fdisplay(fd, "reset");
          $fflush(fd);
        end
        in_reset <= 1'b1;
      end else begin
        in_reset <= 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (rat_grant[lane] && lan_rat_valid[lane]) begin
            $fdisplay(fd, "%h %h %h %h",
                      lan_rat_entry[lane*REQ_W+FSUM_LSB+:FSUM_W],
                      lan_rat_entry[lane*REQ_W+MULT_LSB+:MULT_W],
                      lan_rat_entry[lane*REQ_W+ADD_LSB+:ADD_W],
                      lan_rat_entry[lane*REQ_W+LEN_LSB+:LEN_W]);
            $fflush(fd);
          end
        end
      end
    end
  end

endmodule

bind ao_ratio ao_accuracy_monitor #(
    .LANES(LANES),
    .REQ_W(REQ_W)
) u_ao_accuracy_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .lan_rat_valid(lan_rat_valid),
    .rat_grant    (rat_grant),
    .lan_rat_entry(lan_rat_entry)
);
