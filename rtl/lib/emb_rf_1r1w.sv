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
  end
`ifdef EMB_ASAP7_MACROS
  else if (WORDS >= 128 && (WORDS & (WORDS - 1)) == 0) begin : g_fakeregfile
    // Fold LANES consecutive words into one 128-word macro row and write one
    // lane through the bit mask, so a deep, narrow list takes few macros.
    localparam int unsigned MACRO_WORDS = 128;
    localparam int unsigned MACRO_W = 64;
    localparam int unsigned ROW_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned LANES = WORDS / MACRO_WORDS;
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
    localparam int unsigned ROW_BITS = LANES * WIDTH;
    localparam int unsigned COLUMNS = (ROW_BITS + MACRO_W - 1) / MACRO_W;

    logic [ROW_ADDR_W-1:0] write_row;
    logic [ROW_ADDR_W-1:0] read_row;
    logic [LANE_W-1:0] write_lane;
    logic [LANE_W-1:0] read_lane_d;
    logic [LANE_W-1:0] read_lane_q;
    logic [COLUMNS*MACRO_W-1:0] row_wdata;
    logic [COLUMNS*MACRO_W-1:0] row_mask;
    logic [COLUMNS*MACRO_W-1:0] row_rdata;

    // Split addresses into macro row and lane
    if (LANES > 1) begin : g_lanes
      assign write_row = waddr_i[ADDR_W-1-:ROW_ADDR_W];
      assign read_row = raddr_i[ADDR_W-1-:ROW_ADDR_W];
      assign write_lane = waddr_i[LANE_W-1:0];
      assign read_lane_d = raddr_i[LANE_W-1:0];
    end else begin : g_one_lane
      assign write_row = waddr_i;
      assign read_row = raddr_i;
      assign write_lane = '0;
      assign read_lane_d = '0;
    end

    // Place the word in its lane
    always_comb begin
      row_wdata = '0;
      row_mask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        row_wdata[lane*WIDTH+:WIDTH] = wdata_i;
        row_mask[lane*WIDTH+:WIDTH] = {WIDTH{32'(write_lane) == lane}};
      end
    end

    // Hold the lane with the macro output, which changes only on a read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_lane_q <= read_lane_d;
      end
    end

    assign rdata_o = row_rdata[32'(read_lane_q)*WIDTH+:WIDTH];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (write_row),
        .wdata_in (row_wdata[column*MACRO_W+:MACRO_W]),
        .wmask_in (row_mask[column*MACRO_W+:MACRO_W]),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (read_row),
        .rdata_out(row_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  end else begin : g_no_macro
    $fatal(1, "emb_rf_1r1w: no ASAP7 macro for %0d words of %0d bits", WORDS, WIDTH);
  end
`endif

endmodule
