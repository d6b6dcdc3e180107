// Plane status against a mutated copy, from reset
module emb_plane_status_equiv
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input plane_fence_e                         fence_i,
    input plane_fence_e                         next_fence_i,
    input logic                                 copy_i,
    input logic [NUM_PORTS-1:0][NUM_PLANES-1:0] fenced_beat_i,
    input logic [           PORT_W-1:0]         read_port_i,
    input logic                                 read_plane_i
);
  logic               gold_drained;
  logic               gold_drained_set;
  logic [COUNT_W-1:0] gold_count;
  logic               gate_drained;
  logic               gate_drained_set;
  logic [COUNT_W-1:0] gate_count;

  emb_plane_status #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fence_i      (fence_i),
      .next_fence_i (next_fence_i),
      .copy_i       (copy_i),
      .drained_o    (gold_drained),
      .drained_set_o(gold_drained_set),
      .fenced_beat_i(fenced_beat_i),
      .read_port_i  (read_port_i),
      .read_plane_i (read_plane_i),
      .read_count_o (gold_count)
  );

  emb_plane_status_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fence_i      (fence_i),
      .next_fence_i (next_fence_i),
      .copy_i       (copy_i),
      .drained_o    (gate_drained),
      .drained_set_o(gate_drained_set),
      .fenced_beat_i(fenced_beat_i),
      .read_port_i  (read_port_i),
      .read_plane_i (read_plane_i),
      .read_count_o (gate_count)
  );

  // Start in reset, then compare the outputs. The control block maps the counters of built
  // ports only, and a read of another port returns 0 with an error whatever the count says.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assert (gold_drained == gate_drained);
      assert (gold_drained_set == gate_drained_set);
      if (32'(read_port_i) < NUM_PORTS) assert (gold_count == gate_count);
    end
  end
endmodule
