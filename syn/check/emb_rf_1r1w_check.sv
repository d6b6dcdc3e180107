// Register file wrapper check

module emb_rf_1r1w_check #(
  parameter int unsigned WORDS = 512,
  parameter int unsigned WIDTH = 9,
  parameter int unsigned CYCLES = 20000,
  localparam int unsigned ADDR_W = $clog2(WORDS),
  localparam int unsigned POOL = 8
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o,
  output int unsigned reads_o
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model          [WORDS];
  bit                written        [WORDS];
  logic [ADDR_W-1:0] pool           [ POOL];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  emb_rf_1r1w #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata),
    .re_i   (re),
    .raddr_i(raddr),
    .rdata_o(rdata)
  );

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(0, WORDS - 1));
  endfunction

  // Pick from the pool or a neighbour sharing its macro row
  function automatic logic [ADDR_W-1:0] pool_addr();
    return pool[$urandom_range(0, POOL - 1)] ^ ADDR_W'($urandom_range(0, 3));
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    expected_known = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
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

      // Drive the next accesses, often on one address or one macro row
      we = ($urandom_range(0, 2) != 0);
      re = ($urandom_range(0, 2) != 0);
      waddr = ($urandom_range(0, 3) == 0) ? random_addr() : pool_addr();
      raddr = ($urandom_range(0, 3) == 0) ? waddr : pool_addr();
      wdata = WIDTH'({$urandom(), $urandom()});
      if ($urandom_range(0, 63) == 0) begin
        pool[$urandom_range(0, POOL - 1)] = random_addr();
      end

      // Update the reference for the coming edge, read before write
      if (re && written[raddr]) begin
        expected = model[raddr];
        expected_known = 1'b1;
      end else if (re) begin
        expected_known = 1'b0;
      end
      if (we) begin
        model[waddr] = wdata;
        written[waddr] = 1'b1;
      end
    end
    done_o = 1'b1;
  end

endmodule
