// SECDED decoder

`include "emb_assert.svh"

module emb_secded_dec
  import emb_pkg::*;
#(
    parameter  int unsigned DATA_W    = 64,
    parameter  bit          ECC_EN    = 1'b1,
    localparam int unsigned CHECK_W   = secded_check_bits(DATA_W),
    localparam int unsigned HAMMING_W = CHECK_W - 1,
    localparam int unsigned CODE_W    = ecc_code_width(DATA_W, ECC_EN)
) (
    input  logic [ CODE_W-1:0] code_i,
    output logic [ DATA_W-1:0] data_o,
    output logic [CHECK_W-1:0] syndrome_o,
    output logic               corrected_o,
    output logic               uncorrectable_o
);

  localparam int unsigned INDEX_W = HAMMING_W + 1;

  // Coverage of each Hamming bit, a constant table
  function automatic logic [HAMMING_W-1:0][DATA_W-1:0] coverage();
    logic [HAMMING_W-1:0][DATA_W-1:0] masks;
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      masks[j] = DATA_W'(secded_cover(DATA_W, j));
    end
    return masks;
  endfunction

  localparam logic [HAMMING_W-1:0][DATA_W-1:0] COVER = coverage();

  // Pass the word through and report nothing in a build without SECDED
  if (ECC_EN) begin : g_check
    logic [   DATA_W-1:0] data;
    logic [HAMMING_W-1:0] stored;
    logic [HAMMING_W-1:0] syndrome;
    logic                 parity_error;
    logic                 check_bit;
    logic [  INDEX_W-1:0] top_bit;
    logic [  INDEX_W-1:0] data_index;
    logic                 data_bit;
    logic [   DATA_W-1:0] flip;

    assign data = code_i[DATA_W-1:0];
    assign stored = code_i[DATA_W+:HAMMING_W];
    assign parity_error = ^code_i;

    always_comb begin
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        syndrome[j] = stored[j] ^ (^(data & COVER[j]));
      end
    end

    // Find the position of the highest syndrome bit
    always_comb begin
      top_bit = '0;
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        if (syndrome[j]) begin
          top_bit = INDEX_W'(j);
        end
      end
    end

    // A syndrome that is not a power of two names data bit s - log2(s) - 2
    assign check_bit = (syndrome & (syndrome - 1'b1)) == '0;
    assign data_index = INDEX_W'(syndrome) - top_bit - INDEX_W'(2);
    assign data_bit = !check_bit && (32'(data_index) < DATA_W);
    assign flip = (parity_error && data_bit) ? (DATA_W'(1) << data_index) : '0;

    assign data_o = data ^ flip;
    assign syndrome_o = {parity_error, syndrome};
    assign corrected_o = parity_error && (check_bit || data_bit);
    assign uncorrectable_o = (syndrome != '0) && !(parity_error && (check_bit || data_bit));

`ifndef SYNTHESIS
    // Code word of the decoded data, for the outcome checks below
    function automatic logic [CODE_W-1:0] encode(input logic [DATA_W-1:0] value);
      logic [HAMMING_W-1:0] bits;
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        bits[j] = ^(value & COVER[j]);
      end
      return {^{bits, value}, bits, value};
    endfunction

    // A corrected word lies one bit from the code word of its output, and an
    // uncorrectable word leaves the data as stored
    always_comb begin
      if (corrected_o) begin
        `EMB_ASSERT_COMB(a_corrected_one_bit, $countones(encode(data_o) ^ code_i) == 1)
      end
      if (uncorrectable_o) begin
        `EMB_ASSERT_COMB(a_uncorrectable_as_stored, data_o == data)
      end
      `EMB_ASSERT_COMB(a_one_outcome, !(corrected_o && uncorrectable_o))
    end
`endif
  end else begin : g_plain
    assign data_o = code_i;
    assign syndrome_o = '0;
    assign corrected_o = 1'b0;
    assign uncorrectable_o = 1'b0;
  end

endmodule
