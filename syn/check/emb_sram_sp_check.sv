// Single-port SRAM wrapper check

module emb_sram_sp_check #(
  parameter int unsigned WORDS = 2048,
  parameter int unsigned WIDTH = 512,
  parameter int unsigned CYCLES = 20000,
  localparam int unsigned ADDR_W = $clog2(WORDS),
  localparam int unsigned POOL = 8
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o,
  output int unsigned reads_o
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model          [WORDS];
  bit                written        [WORDS];
  logic [ADDR_W-1:0] pool           [ POOL];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  emb_sram_sp #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .en_i   (en),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(0, WORDS - 1));
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    expected_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int entry = 0; entry < POOL; entry++) begin
      pool[entry] = random_addr();
    end

    repeat (CYCLES) begin
      @(negedge clk_i);

      // Compare the output of the last edge
      if (expected_known) begin
        reads_o++;
        if (rdata !== expected) begin
          errors_o++;
          if (errors_o <= 4) begin
            $display("ram check: %0dx%0d read data %h, expected %h", WORDS, WIDTH, rdata, expected);
          end
        end
      end

      // Drive the next access, mostly within a small address pool
      en = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 1) != 0);
      addr = ($urandom_range(0, 3) == 0) ? random_addr() : pool[$urandom_range(0, POOL - 1)];
      wdata = random_word();
      if ($urandom_range(0, 63) == 0) begin
        pool[$urandom_range(0, POOL - 1)] = random_addr();
      end

      // Update the reference for the coming edge
      if (en && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        expected = model[addr];
        expected_known = 1'b1;
      end else if (en) begin
        expected_known = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule
