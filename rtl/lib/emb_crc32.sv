// Header CRC-32

`include "emb_assert.svh"

module emb_crc32 (
  input  logic [95:0] data_i,
  output logic [31:0] crc_o
);

  localparam int unsigned DATA_W = 96;
  localparam int unsigned CRC_W = 32;

  // Column j of the CRC's matrix is the CRC of data bit j alone, less the CRC of zero data.
  // Both come from the bit-serial definition in emb_pkg, evaluated at elaboration.
  function automatic logic [CRC_W-1:0][DATA_W-1:0] crc_matrix();
    logic [CRC_W-1:0][DATA_W-1:0] matrix;
    logic [CRC_W-1:0]             column;
    matrix = '0;
    for (int j = 0; j < DATA_W; j++) begin
      column = emb_pkg::crc32_hdr(DATA_W'(1) << j) ^ emb_pkg::crc32_hdr('0);
      for (int i = 0; i < CRC_W; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][DATA_W-1:0] MATRIX = crc_matrix();
  localparam logic [CRC_W-1:0] CRC_OF_ZERO = emb_pkg::crc32_hdr('0);

  // Take each CRC bit as the parity of its matrix row, which maps to a balanced XOR tree
  // where the serial form leaves a chain of about 30 gates
  for (genvar i = 0; i < CRC_W; i++) begin : g_bit
    assign crc_o[i] = ^(data_i & MATRIX[i]) ^ CRC_OF_ZERO[i];
  end

`ifndef SYNTHESIS
  // The matrix form equals the serial definition
  always_comb begin
    `EMB_ASSERT_COMB(a_crc_matches_serial, crc_o == emb_pkg::crc32_hdr(data_i))
  end
`endif

endmodule
