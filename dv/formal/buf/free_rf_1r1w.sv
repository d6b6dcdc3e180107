// Register file stand-in for proofs that count cells and never look at words

module emb_rf_1r1w #(
    parameter  int unsigned WORDS  = 512,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Return any word, corrupted or not, so every check may find an error
  (* anyseq *) logic [WIDTH-1:0] any_word;

  logic unused;

  assign unused  = ^{clk_i, we_i, waddr_i, wdata_i, re_i, raddr_i};
  assign rdata_o = any_word;

endmodule
