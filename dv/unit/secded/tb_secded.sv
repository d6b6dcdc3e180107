// SECDED encoder and decoder test

module tb_secded;


  int unsigned failures = 0;
  int unsigned checks = 0;

  for (genvar width_index = 0; width_index < 7; width_index++) begin : g_width
    localparam int unsigned WIDTHS[7] = '{6, 7, 9, 19, 32, 64, 512};
    localparam int unsigned DATA_W = WIDTHS[width_index];
    localparam int unsigned CHECK_W = emb_pkg::secded_check_bits(DATA_W);
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] received;
    logic [DATA_W-1:0] decoded;
    logic [CHECK_W-1:0] syndrome;
    logic corrected;
    logic uncorrectable;

    emb_secded_enc #(.DATA_W(DATA_W)) u_enc (
        .data_i(data),
        .code_o(code)
    );

    emb_secded_dec #(.DATA_W(DATA_W)) u_dec (
        .code_i         (received),
        .data_o         (decoded),
        .syndrome_o     (syndrome),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    // Compare one decode with the expected outcome
    task automatic expect_outcome(input int flips, input string what);
      #1;
      checks++;
      if (flips == 0 && (corrected || uncorrectable || decoded != data || syndrome != '0)) begin
        failures++;
        $display("FAIL width %0d %s: clean word flagged", DATA_W, what);
      end
      if (flips == 1 && (!corrected || uncorrectable || decoded != data)) begin
        failures++;
        $display("FAIL width %0d %s: single flip not corrected", DATA_W, what);
      end
      if (flips == 2 && (corrected || !uncorrectable)) begin
        failures++;
        $display("FAIL width %0d %s: double flip not detected", DATA_W, what);
      end
    endtask

    initial begin
      #(width_index * 100000 + 1);
      for (int trial = 0; trial < 40; trial++) begin
        // Draw a data word
        for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
          data[bit_index] = 1'($urandom);
        end
        #1;
        received = code;
        expect_outcome(0, "clean");

        // Flip every bit alone
        for (int unsigned position = 0; position < CODE_W; position++) begin
          received = code;
          received[position] = !received[position];
          expect_outcome(1, $sformatf("bit %0d", position));
        end

        // Flip random pairs
        for (int pair = 0; pair < 64; pair++) begin
          int unsigned first;
          int unsigned second;
          first = $urandom_range(CODE_W - 1);
          second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
          received = code;
          received[first] = !received[first];
          received[second] = !received[second];
          expect_outcome(2, $sformatf("bits %0d and %0d", first, second));
        end
      end
      $display("secded: width %0d done", DATA_W);
    end
  end

  initial begin
    #(8 * 100000);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $fatal(1, "secded: failures");
    end
    $finish;
  end

endmodule
