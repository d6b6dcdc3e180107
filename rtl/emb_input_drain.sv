// Owed copies and held cells of one input

`include "emb_assert.svh"

module emb_input_drain
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    localparam int unsigned HELD_W = $clog2(VOQ_CELLS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and release at the ingress
    input logic                 alloc_i,
    input logic                 alloc_mcast_i,
    input logic [MAX_PORTS-1:0] alloc_dest_i,
    input logic                 release_i,
    input logic                 release_mcast_i,

    // Frees of both banks, issued copies and the flush reset
    input logic [NUM_BANKS-1:0] free_i,
    input logic                 issue_valid_i,
    input logic [MAX_PORTS-1:0] copy_dest_i,
    input logic                 flush_reset_i,

    // From counters that take each event a cycle late, so each describes the cycle before
    output logic [NUM_PORTS-1:0] owes_o,
    output logic                 empty_o
);

  logic                 alloc_q;
  logic                 alloc_mcast_q;
  logic [MAX_PORTS-1:0] alloc_dest_q;
  logic                 release_q;
  logic                 release_mcast_q;
  logic [NUM_BANKS-1:0] free_q;
  logic                 issue_valid_q;
  logic [MAX_PORTS-1:0] copy_dest_q;
  logic                 flush_reset_q;

  logic [   HELD_W-1:0] held_q;
  logic [   HELD_W-1:0] held_d;
  logic [   HELD_W-1:0] freed;
  logic                 held_fault;

  // Register every event before it is counted. The allocation comes late in its cycle from the
  // input buffer's admission test, and this keeps the counters off that path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_mcast_q <= 1'b0;
      alloc_dest_q <= '0;
      release_q <= 1'b0;
      release_mcast_q <= 1'b0;
      free_q <= '0;
      issue_valid_q <= 1'b0;
      copy_dest_q <= '0;
      flush_reset_q <= 1'b0;
    end else begin
      alloc_q <= alloc_i;
      alloc_mcast_q <= alloc_mcast_i;
      alloc_dest_q <= alloc_dest_i;
      release_q <= release_i;
      release_mcast_q <= release_mcast_i;
      free_q <= free_i;
      issue_valid_q <= issue_valid_i;
      copy_dest_q <= copy_dest_i;
      flush_reset_q <= flush_reset_i;
    end
  end

  // Count the cells the buffer holds: allocated and neither released, freed nor flushed
  always_comb begin
    freed = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      freed += HELD_W'(free_q[bank]);
    end
    held_d = held_q + HELD_W'(alloc_q) - HELD_W'(release_q) - freed;
    held_fault = (32'(held_q) + 32'(alloc_q) < 32'(release_q) + 32'(freed))
        || (32'(held_q) + 32'(alloc_q) > 32'(release_q) + 32'(freed) + VOQ_CELLS);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= flush_reset_q ? '0 : held_d;
    end
  end

  assign empty_o = (held_q == '0);

  `EMB_ASSERT(a_held_in_range, held_fault == 1'b0)
  `EMB_ASSERT(a_alloc_release_apart, !(alloc_i && release_i))
  `EMB_ASSERT(a_no_free_at_flush_reset, flush_reset_i |-> free_i == '0)

  if (MCAST_EN) begin : g_owed
    logic [NUM_PORTS-1:0][HELD_W-1:0] owed_q;
    logic [NUM_PORTS-1:0][HELD_W-1:0] owed_d;
    logic [NUM_PORTS-1:0]             owed_fault;
    logic [NUM_PORTS-1:0]             owes_now;
    logic [NUM_PORTS-1:0]             fanout_q;
    logic                             fanout_mcast_q;
    logic                             fanout_open_q;

    // Keep the fanout of the latest allocation, which is the only cell a release can name
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fanout_q <= '0;
        fanout_mcast_q <= 1'b0;
        fanout_open_q <= 1'b0;
      end else if (alloc_q) begin
        fanout_q <= alloc_mcast_q ? alloc_dest_q[NUM_PORTS-1:0] : '0;
        fanout_mcast_q <= alloc_mcast_q;
        fanout_open_q <= 1'b1;
      end else if (release_q) begin
        fanout_open_q <= 1'b0;
      end
    end

    // Add the fanout at allocation, take away each issued copy and the fanout of a release
    always_comb begin
      for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
        logic add;
        logic issued;
        logic released;

        add = alloc_q && alloc_mcast_q && alloc_dest_q[output_port];
        issued = issue_valid_q && copy_dest_q[output_port];
        released = release_q && release_mcast_q && fanout_q[output_port];
        owed_d[output_port] = owed_q[output_port] + HELD_W'(add) - HELD_W'(issued)
            - HELD_W'(released);
        owed_fault[output_port] = (32'(owed_q[output_port]) + 32'(add) <
                                   32'(issued) + 32'(released))
            || (32'(owed_q[output_port]) + 32'(add) > 32'(issued) + 32'(released) + VOQ_CELLS);
        owes_now[output_port] = (owed_q[output_port] != '0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q <= '0;
      end else begin
        owed_q <= flush_reset_q ? '0 : owed_d;
      end
    end

    assign owes_o = owes_now;

    // No count leaves its range, and an input that holds no cell owes no copy
    `EMB_ASSERT(a_owed_in_range, owed_fault == '0)
    `EMB_ASSERT(a_owed_needs_cell, held_q == '0 |-> owed_q == '0)
    `EMB_ASSERT(a_release_after_alloc, release_q |-> fanout_open_q)
    `EMB_ASSERT(a_release_kind, release_q |-> release_mcast_q == fanout_mcast_q)
    `EMB_ASSERT(a_copy_owed, issue_valid_q |-> (copy_dest_q & ~MAX_PORTS'(owes_now)) == '0)
  end else begin : g_no_owed
    // Without multicast no input owes a copy
    logic unused_owed;
    assign unused_owed = ^{alloc_mcast_q, alloc_dest_q, release_mcast_q, issue_valid_q, copy_dest_q};
    assign owes_o = '0;
  end

endmodule
