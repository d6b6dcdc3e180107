// Plane drain and discarded beats

`include "emb_assert.svh"

module emb_plane_status
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Active fence and the commit copy at the end of this cycle
    input  plane_fence_e fence_i,
    input  plane_fence_e next_fence_i,
    input  logic         copy_i,
    output logic         drained_o,
    output logic         drained_set_o,

    // Beats discarded at each output, in their arrival cycle
    input logic [NUM_PORTS-1:0][NUM_PLANES-1:0] fenced_beat_i,

    // Counter read
    input  logic [ PORT_W-1:0] read_port_i,
    input  logic               read_plane_i,
    output logic [COUNT_W-1:0] read_count_o
);

  localparam int unsigned DRAIN_W = $clog2(PLANE_DRAIN_CYCLES);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(PLANE_DRAIN_CYCLES - 1);

  logic                                              change;
  logic                                              drain_start;
  logic                                              drained_d;
  logic                                              drained_q;
  logic [  DRAIN_W-1:0]                              drain_count_d;
  logic [  DRAIN_W-1:0]                              drain_count_q;
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0]              fenced_q;
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0][COUNT_W-1:0] count_q;
  logic [  COUNT_W-1:0]                              count_words   [MAX_PORTS][NUM_PLANES];

  // Classify the copy
  assign change = copy_i && (next_fence_i != fence_i);
  assign drain_start = change && (next_fence_i != FENCE_NONE);

  // Clear the bit for a newly fenced plane, set it when the fence goes or the drain ends
  always_comb begin
    drained_d = drained_q;
    drain_count_d = drain_count_q;
    drained_set_o = 1'b0;
    if (drain_start) begin
      drained_d = 1'b0;
      drain_count_d = DRAIN_LAST;
    end else if (change) begin
      drained_d = 1'b1;
      drained_set_o = 1'b1;
    end else if (!drained_q) begin
      if (drain_count_q == '0) begin
        drained_d = 1'b1;
        drained_set_o = 1'b1;
      end else begin
        drain_count_d = drain_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b1;
      drain_count_q <= '0;
    end else begin
      drained_q <= drained_d;
      drain_count_q <= drain_count_d;
    end
  end

  assign drained_o = drained_q;

  // Register the pulses from the outputs, then count them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q <= '0;
      count_q  <= '0;
    end else begin
      fenced_q <= fenced_beat_i;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned plane = 0; plane < NUM_PLANES; plane++) begin
          if (fenced_q[port][plane]) begin
            count_q[port][plane] <= count_q[port][plane] + 1'b1;
          end
        end
      end
    end
  end

  // Arrange the counters for the read, absent ports tied to zero
  for (genvar port = 0; port < MAX_PORTS; port++) begin : g_count_words
    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      if (port < NUM_PORTS) begin : g_present
        assign count_words[port][plane] = count_q[port][plane];
      end else begin : g_absent
        assign count_words[port][plane] = '0;
      end
    end
  end

  assign read_count_o = count_words[read_port_i][read_plane_i];

  // Drain countdown, which a commit that keeps the fence leaves running
  `EMB_ASSERT(a_drain_start, drain_start |=> !drained_q && (drain_count_q == DRAIN_LAST))
  `EMB_ASSERT(a_drain_step, !drained_q && (drain_count_q != '0) && !change |=> !drained_q)
  `EMB_ASSERT(a_drain_count, !drained_q && !change |=> drain_count_q == $past(drain_count_q)
                             - 1'b1 || drained_q)
  `EMB_ASSERT(a_drain_end, !drained_q && (drain_count_q == '0) && !change |=> drained_q)
  `EMB_ASSERT(a_drain_bound, drained_q || (drain_count_q <= DRAIN_LAST))
  `EMB_ASSERT(a_fence_removed, change && (next_fence_i == FENCE_NONE) |=> drained_q)
  `EMB_ASSERT(a_kept_drained, drained_q && !drain_start |=> drained_q)

  // The interrupt event marks every edge that sets the bit, and only those
  `EMB_ASSERT(a_drained_set, drained_set_o |=> drained_q)
  `EMB_ASSERT(a_drained_rise, $rose(drained_q) |-> $past(drained_set_o))

  // Every registered pulse adds one, and nothing else moves a counter
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_count_check
    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      logic [COUNT_W-1:0] step;

      assign step = COUNT_W'(fenced_q[port][plane]);

      `EMB_ASSERT(a_count_step, count_q[port][plane] == $past(count_q[port][plane] + step))
    end
  end

endmodule
