// Register file wrapper, one read and one write port

module emb_rf_1r1w #(
  parameter int unsigned WORDS = 512,
  parameter int unsigned WIDTH = 16,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] mem [WORDS];
  logic [WIDTH-1:0] rdata_q;

  // Read returns the old word when both ports hit one address
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
