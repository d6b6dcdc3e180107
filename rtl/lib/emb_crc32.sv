// Header CRC-32

module emb_crc32 (
  input  logic [95:0] data_i,
  output logic [31:0] crc_o
);

  assign crc_o = emb_pkg::crc32_hdr(data_i);

endmodule
