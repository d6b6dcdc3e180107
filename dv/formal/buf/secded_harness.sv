// SECDED proof harness

module emb_secded_formal
  import emb_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned WIDE_W = 64,
    localparam int unsigned CHECK_W = secded_check_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHECK_W,
    localparam int unsigned POS_W = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] data_i,
    input logic [CODE_W-1:0] word_i,
    input logic [ POS_W-1:0] first_i,
    input logic [ POS_W-1:0] second_i,
    input logic [       1:0] errors_i
);

  // Restrict the solver's choice to stored bits and distinct positions
  always_comb begin
    assume (32'(first_i) < CODE_W);
    assume (32'(second_i) < CODE_W);
    assume (errors_i != 2'd3);
    assume ((errors_i != 2'd2) || (first_i != second_i));
  end

  // Flip no bit, one bit or two distinct bits of a stored word
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] flip_first;
  logic [CODE_W-1:0] flip_second;

  always_comb begin
    flip_first = '0;
    flip_second = '0;
    flip_first[first_i] = 1'b1;
    flip_second[second_i] = 1'b1;
    flip = '0;
    if (errors_i != 2'd0) begin
      flip = flip_first;
    end
    if (errors_i == 2'd2) begin
      flip = flip_first | flip_second;
    end
  end

  if (DATA_W <= WIDE_W) begin : g_direct
    logic [ CODE_W-1:0] code;
    logic [ CODE_W-1:0] stored;
    logic [ DATA_W-1:0] data;
    logic [CHECK_W-1:0] syndrome;
    logic               corrected;
    logic               uncorrectable;
    logic               unused;

    assign unused = ^word_i;

    emb_secded_enc #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_enc (
        .data_i(data_i),
        .code_o(code)
    );

    assign stored = code ^ flip;

    emb_secded_dec #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_dec (
        .code_i         (stored),
        .data_o         (data),
        .syndrome_o     (syndrome),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    // A clean word passes unflagged, a single error is corrected and
    // flagged, and a double error is flagged uncorrectable with the data as stored
    always_comb begin
      if (errors_i == 2'd0) begin
        assert (!corrected && !uncorrectable && (data == data_i) && (syndrome == '0));
      end
      if (errors_i == 2'd1) begin
        assert (corrected && !uncorrectable && (data == data_i));
      end
      if (errors_i == 2'd2) begin
        assert (uncorrectable && !corrected && (data == stored[DATA_W-1:0]));
      end
    end

    // Reach a corrected data bit, a corrected check bit and a double error in data
    always_comb begin
      cover ((errors_i == 2'd1) && (32'(first_i) < DATA_W) && corrected);
      cover ((errors_i == 2'd1) && (32'(first_i) >= DATA_W) && corrected);
      cover ((errors_i == 2'd2) && (32'(first_i) < DATA_W) && (32'(second_i) < DATA_W) &&
             uncorrectable);
    end
  end else begin : g_split
    // The solver cannot close exclusive-OR trees of 512 free bits, so wide
    // words are proved in four steps. Syndrome and parity are exclusive-OR
    // sums of the stored bits, so the outcome for data d and error e is the
    // outcome for the zero word and e, with d added to the data.
    logic [ CODE_W-1:0] code;
    logic [ DATA_W-1:0] clean_data;
    logic [CHECK_W-1:0] clean_syndrome;
    logic               clean_corrected;
    logic               clean_uncorrectable;
    logic [ CODE_W-1:0] zero_code;
    logic [ DATA_W-1:0] single_data;
    logic [CHECK_W-1:0] single_syndrome;
    logic               single_corrected;
    logic               single_uncorrectable;
    logic [ DATA_W-1:0] other_data;
    logic [CHECK_W-1:0] other_syndrome;
    logic               other_corrected;
    logic               other_uncorrectable;
    logic [ DATA_W-1:0] word_data;
    logic [CHECK_W-1:0] word_syndrome;
    logic               word_corrected;
    logic               word_uncorrectable;

    emb_secded_enc #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_enc (
        .data_i(data_i),
        .code_o(code)
    );

    emb_secded_enc #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_enc_zero (
        .data_i('0),
        .code_o(zero_code)
    );

    // Any data: a clean word passes unflagged
    emb_secded_dec #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_dec_clean (
        .code_i         (code),
        .data_o         (clean_data),
        .syndrome_o     (clean_syndrome),
        .corrected_o    (clean_corrected),
        .uncorrectable_o(clean_uncorrectable)
    );

    // Zero word: two single errors at distinct positions
    emb_secded_dec #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_dec_single (
        .code_i         (zero_code ^ flip_first),
        .data_o         (single_data),
        .syndrome_o     (single_syndrome),
        .corrected_o    (single_corrected),
        .uncorrectable_o(single_uncorrectable)
    );

    emb_secded_dec #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_dec_other (
        .code_i         (zero_code ^ flip_second),
        .data_o         (other_data),
        .syndrome_o     (other_syndrome),
        .corrected_o    (other_corrected),
        .uncorrectable_o(other_uncorrectable)
    );

    // Any word of even parity
    emb_secded_dec #(
        .DATA_W(DATA_W),
        .ECC_EN(1'b1)
    ) u_dec_word (
        .code_i         (word_i),
        .data_o         (word_data),
        .syndrome_o     (word_syndrome),
        .corrected_o    (word_corrected),
        .uncorrectable_o(word_uncorrectable)
    );

    logic unused;

    assign unused = ^{errors_i, other_data, other_corrected, other_uncorrectable};

    // Clean words of any data, single errors of the zero word, distinct
    // single-error syndromes (so two errors never cancel) and the outcome of
    // every even-parity word with a syndrome, which a double error gives
    always_comb begin
      assert (!clean_corrected && !clean_uncorrectable && (clean_data == data_i) &&
              (clean_syndrome == '0));
      assert (single_corrected && !single_uncorrectable && (single_data == '0));
      assert ((first_i == second_i) || (single_syndrome != other_syndrome));
      if (!(^word_i) && (word_syndrome != '0)) begin
        assert (word_uncorrectable && !word_corrected && (word_data == word_i[DATA_W-1:0]));
      end
    end

    always_comb begin
      cover ((32'(first_i) < DATA_W) && single_corrected);
      cover ((32'(first_i) >= DATA_W) && single_corrected);
      cover (!(^word_i) && word_uncorrectable);
    end
  end

endmodule
