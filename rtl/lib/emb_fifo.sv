// Synchronous FIFO

`include "emb_assert.svh"

module emb_fifo #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] mem_q[DEPTH]  /* verilator public_flat_rw */;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = mem_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o = (32'(count_q) == DEPTH);
  assign count_o = count_q;

  // Handshake rules
  `EMB_ASSERT(a_no_overflow, full_o && !clear_i |-> !push_i || pop_i)
  `EMB_ASSERT(a_no_underflow, empty_o && !clear_i |-> !pop_i)

endmodule
