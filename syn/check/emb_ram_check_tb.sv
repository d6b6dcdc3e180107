// RAM wrapper check

module emb_ram_check_tb;

  localparam int unsigned CHECKS = 6;

  logic clk;
  logic [CHECKS-1:0] done;
  int unsigned errors[CHECKS];
  int unsigned reads[CHECKS];
  string names[CHECKS] = '{
    "sram 2048x512",
    "sram 256x512",
    "sram 64x16",
    "rf 512x9",
    "rf 512x19",
    "rf 64x8"
  };

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Input bank, egress bank and a small array
  emb_sram_sp_check #(
    .WORDS(2048),
    .WIDTH(512)
  ) u_input_bank (
    .clk_i   (clk),
    .done_o  (done[0]),
    .errors_o(errors[0]),
    .reads_o (reads[0])
  );

  emb_sram_sp_check #(
    .WORDS(256),
    .WIDTH(512)
  ) u_egress_bank (
    .clk_i   (clk),
    .done_o  (done[1]),
    .errors_o(errors[1]),
    .reads_o (reads[1])
  );

  emb_sram_sp_check #(
    .WORDS(64),
    .WIDTH(16)
  ) u_small_sram (
    .clk_i   (clk),
    .done_o  (done[2]),
    .errors_o(errors[2]),
    .reads_o (reads[2])
  );

  // Link and free lists, with and without stamps, and a small list
  emb_rf_1r1w_check #(
    .WORDS(512),
    .WIDTH(9)
  ) u_free_list (
    .clk_i   (clk),
    .done_o  (done[3]),
    .errors_o(errors[3]),
    .reads_o (reads[3])
  );

  emb_rf_1r1w_check #(
    .WORDS(512),
    .WIDTH(19)
  ) u_link_list (
    .clk_i   (clk),
    .done_o  (done[4]),
    .errors_o(errors[4]),
    .reads_o (reads[4])
  );

  emb_rf_1r1w_check #(
    .WORDS(64),
    .WIDTH(8)
  ) u_small_rf (
    .clk_i   (clk),
    .done_o  (done[5]),
    .errors_o(errors[5]),
    .reads_o (reads[5])
  );

  // Report every shape and fail on any mismatch or an idle check
  initial begin
    int unsigned failed;
    failed = 0;
`ifdef EMB_ASAP7_MACROS
    $display("ram check: wrappers with ASAP7 macro models");
`else
    $display("ram check: wrappers with behavioural arrays");
`endif
    wait (&done);
    for (int check = 0; check < CHECKS; check++) begin
      $display("ram check: %-14s %0d reads compared, %0d mismatches", names[check], reads[check],
               errors[check]);
      if (errors[check] != 0 || reads[check] < 1000) begin
        failed++;
      end
    end
    if (failed != 0) begin
      $fatal(1, "ram check: FAILED, %0d shapes", failed);
    end
    $display("ram check: passed");
    $finish;
  end

endmodule
