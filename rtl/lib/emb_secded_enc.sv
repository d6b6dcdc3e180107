// SECDED encoder

module emb_secded_enc
  import emb_pkg::*;
#(
    parameter  int unsigned DATA_W    = 64,
    parameter  bit          ECC_EN    = 1'b1,
    localparam int unsigned CHECK_W   = secded_check_bits(DATA_W),
    localparam int unsigned HAMMING_W = CHECK_W - 1,
    localparam int unsigned CODE_W    = ecc_code_width(DATA_W, ECC_EN)
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  // Coverage of each Hamming bit, a constant table
  function automatic logic [HAMMING_W-1:0][DATA_W-1:0] coverage();
    logic [HAMMING_W-1:0][DATA_W-1:0] masks;
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      masks[j] = DATA_W'(secded_cover(DATA_W, j));
    end
    return masks;
  endfunction

  localparam logic [HAMMING_W-1:0][DATA_W-1:0] COVER = coverage();

  // Store the data alone in a build without SECDED
  if (ECC_EN) begin : g_code
    logic [HAMMING_W-1:0] hamming;

    // Hamming bits, then parity over the whole word
    always_comb begin
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        hamming[j] = ^(data_i & COVER[j]);
      end
    end

    assign code_o = {^{hamming, data_i}, hamming, data_i};
  end else begin : g_plain
    assign code_o = data_i;
  end

endmodule
