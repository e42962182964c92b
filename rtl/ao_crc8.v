// =============================================================================
// ao_crc8.v : CRC-8 of one data word, one XOR tree a CRC bit
// =============================================================================
module ao_crc8 #(
    parameter integer DATA_W = 120,
    parameter [7:0] POLY = 8'h07,
    parameter [7:0] INIT = 8'hFF
) (
    crc_data,
    crc_value
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer CRC_W = 8;
  localparam integer COL_W = DATA_W + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [DATA_W-1:0] crc_data;
  output wire [CRC_W-1:0] crc_value;

  // ---------------------------------------------------------------------------
  // CRC-8 matrix
  // ---------------------------------------------------------------------------
  // Column k holds the data bits that feed CRC bit k, with the share of the
  // initial value in its top bit. It is built from the serial register at
  // elaboration, so each CRC bit is one XOR tree.
  function [CRC_W*COL_W-1:0] crc_matrix;
    input [CRC_W-1:0] poly;
    input [CRC_W-1:0] init;
    reg [CRC_W*COL_W-1:0] state;
    reg [COL_W-1:0] feedback;
    reg [COL_W-1:0] shifted;
    integer data_bit;
    integer k;
    begin
      state = {CRC_W * COL_W{1'b0}};
      for (k = 0; k < CRC_W; k = k + 1) begin
        state[k*COL_W+DATA_W] = init[k];
      end
      for (data_bit = DATA_W - 1; data_bit >= 0; data_bit = data_bit - 1) begin
        feedback = state[(CRC_W-1)*COL_W+:COL_W];
        feedback[data_bit] = ~feedback[data_bit];
        for (k = CRC_W - 1; k >= 0; k = k - 1) begin
          if (k == 0) begin
            shifted = {COL_W{1'b0}};
          end else begin
            shifted = state[(k-1)*COL_W+:COL_W];
          end
          state[k*COL_W+:COL_W] = poly[k] ? (shifted ^ feedback) : shifted;
        end
      end
      crc_matrix = state;
    end
  endfunction

  localparam [CRC_W*COL_W-1:0] CRC_MATRIX = crc_matrix(POLY, INIT);

  // ---------------------------------------------------------------------------
  // XOR trees
  // ---------------------------------------------------------------------------
  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < CRC_W; crc_bit = crc_bit + 1) begin : g_crc
      assign crc_value[crc_bit] = (^(crc_data & CRC_MATRIX[crc_bit*COL_W+:DATA_W])) ^
          CRC_MATRIX[crc_bit*COL_W+DATA_W];
    end
  endgenerate

endmodule
