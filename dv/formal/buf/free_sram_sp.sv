// Cell bank stand-in for proofs that do not look at cell data

module emb_sram_sp #(
    parameter  int unsigned WORDS  = 2048,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Return any word, so a proof over it holds whatever the bank stores
  (* anyseq *) logic [WIDTH-1:0] any_word;

  logic unused;

  assign unused  = ^{clk_i, en_i, we_i, addr_i, wdata_i};
  assign rdata_o = any_word;

endmodule
