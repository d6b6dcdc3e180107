// Single-port SRAM wrapper

module emb_sram_sp #(
  parameter int unsigned WORDS = 2048,
  parameter int unsigned WIDTH = 512,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // Behavioural model; the layout flow maps this array to a macro
  logic [WIDTH-1:0] mem [WORDS];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Address in range
  always @(posedge clk_i) begin
    if (en_i) begin
      assert (32'(addr_i) < WORDS)
      else $error("emb_sram_sp: address %0d out of range", addr_i);
    end
  end
`endif

endmodule
