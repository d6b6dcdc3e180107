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

`ifdef EMB_ASAP7_MACROS
  // Arrays above this size go to macros, smaller ones stay in flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_FLOPS = WORDS * WIDTH <= FLOP_LIMIT_BITS;
`else
  localparam bit USE_FLOPS = 1'b1;
`endif

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS]  /* verilator public_flat_rw */;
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
  end
`ifdef EMB_ASAP7_MACROS
  else if (WORDS == 2048) begin : g_fakeram_2048x39
    localparam int unsigned MACRO_W = 39;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

    logic [COLUMNS*MACRO_W-1:0] macro_wdata;
    logic [COLUMNS*MACRO_W-1:0] macro_rdata;

    // Pad the word to whole macros
    assign macro_wdata = (COLUMNS * MACRO_W)'(wdata_i);
    assign rdata_o = macro_rdata[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[column*MACRO_W+:MACRO_W]),
        .rd_out (macro_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  end else if (WORDS == 256) begin : g_fakeram_256x256
    localparam int unsigned MACRO_W = 256;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

    logic [COLUMNS*MACRO_W-1:0] macro_wdata;
    logic [COLUMNS*MACRO_W-1:0] macro_rdata;

    // Pad the word to whole macros
    assign macro_wdata = (COLUMNS * MACRO_W)'(wdata_i);
    assign rdata_o = macro_rdata[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[column*MACRO_W+:MACRO_W]),
        .rd_out (macro_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  end else begin : g_no_macro
    $fatal(1, "emb_sram_sp: no ASAP7 macro for %0d words of %0d bits", WORDS, WIDTH);
  end
`endif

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
