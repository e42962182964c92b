// =============================================================================
// ao_reset_sync.v : reset synchronizer
// =============================================================================
module ao_reset_sync (
    clk,
    arst_n,
    rst_n
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire arst_n;
  output wire rst_n;

  reg rst_meta_q;
  reg rst_sync_q;

  // Asynchronous assert, release on the second edge
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n = rst_sync_q;

endmodule
