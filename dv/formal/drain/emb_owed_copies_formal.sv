// Owed copies proof harness around one input

`include "emb_assert.svh"

module emb_owed_copies_formal
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned VOQ_CELLS = 4,
    localparam int unsigned HELD_W = $clog2(VOQ_CELLS + 1),
    localparam int unsigned RECORD_W = $clog2(VOQ_CELLS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Choices of the ingress port
    input logic                 alloc_i,
    input logic                 alloc_mcast_i,
    input logic [MAX_PORTS-1:0] alloc_dest_i,
    input logic                 link_i,
    input logic                 release_i,

    // Choices of the issue step and the buffer reads
    input logic                               issue_valid_i,
    input logic [ RECORD_W-1:0]               issue_slot_i,
    input logic [NUM_PORTS-1:0]               issue_dest_i,
    input logic [MAX_PORTS-1:0]               idle_dest_i,
    input logic [NUM_BANKS-1:0]               free_i,
    input logic [NUM_BANKS-1:0][RECORD_W-1:0] free_slot_i,
    input logic                               flush_reset_i
);

  // Cells of the input as the harness records them
  typedef enum logic [1:0] {
    CELL_NONE   = 2'd0,
    CELL_OPEN   = 2'd1,
    CELL_LINKED = 2'd2
  } cell_state_e;

  typedef struct packed {
    cell_state_e          state;
    logic                 mcast;
    logic [NUM_PORTS-1:0] remaining;
  } cell_t;

`ifdef FORMAL
  // Start in reset. A later reset may come in any cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  cell_t [VOQ_CELLS-1:0] cell_q;
  logic  [ RECORD_W-1:0] new_slot;
  logic                  room;
  logic                  open;
  logic  [ RECORD_W-1:0] open_slot;
  logic  [   HELD_W-1:0] held_count;

  // Find a free record, the open cell and the cells held
  always_comb begin
    new_slot = '0;
    room = 1'b0;
    open = 1'b0;
    open_slot = '0;
    held_count = '0;
    for (int slot = VOQ_CELLS - 1; slot >= 0; slot--) begin
      if (cell_q[slot].state == CELL_NONE) begin
        new_slot = RECORD_W'(slot);
        room = 1'b1;
      end
      if (cell_q[slot].state == CELL_OPEN) begin
        open = 1'b1;
        open_slot = RECORD_W'(slot);
      end
      if (cell_q[slot].state != CELL_NONE) begin
        held_count += HELD_W'(1);
      end
    end
  end

  // Events the neighbours may give, each limited to what they really do
  logic                 do_alloc;
  logic                 do_release;
  logic                 do_link;
  logic                 do_issue;
  logic [NUM_PORTS-1:0] copies;
  logic [MAX_PORTS-1:0] copy_dest;
  logic [NUM_BANKS-1:0] do_free;

  // A release ends the latest allocation, one cycle or more after it, and comes before the
  // next allocation (Header checks and admission). Admission needs a free buffer cell.
  assign do_release = release_i && open;
  assign do_alloc = alloc_i && room && !do_release;
  assign do_link = link_i && open && !do_release;

  // Copies come from a linked cell's residue, one cell per issue (Multicast). Without an
  // issue the transfer's bitmap is not looked at, so it may hold anything.
  assign do_issue = issue_valid_i;
  assign copies = (cell_q[issue_slot_i].state == CELL_LINKED) ? (issue_dest_i &
      cell_q[issue_slot_i].remaining) : '0;
  assign copy_dest = do_issue ? MAX_PORTS'(copies) : idle_dest_i;

  // A cell is freed after the transfer that carries its last copy, one per bank and cycle,
  // and no read frees a cell at the end of a flush (Transfer, Input flush)
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      do_free[bank] = free_i[bank] && !flush_reset_i
          && (cell_q[free_slot_i[bank]].state == CELL_LINKED)
          && (cell_q[free_slot_i[bank]].remaining == '0);
    end
    if (free_slot_i[0] == free_slot_i[1]) begin
      do_free[1] = 1'b0;
    end
  end

  // Unit under proof
  logic [NUM_PORTS-1:0] owes;
  logic                 empty;

  emb_input_drain #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS),
      .MCAST_EN (1'b1)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (do_alloc),
      .alloc_mcast_i  (alloc_mcast_i),
      .alloc_dest_i   (alloc_dest_i),
      .release_i      (do_release),
      .release_mcast_i(cell_q[open_slot].mcast),
      .free_i         (do_free),
      .issue_valid_i  (do_issue),
      .copy_dest_i    (copy_dest),
      .flush_reset_i  (flush_reset_i),
      .owes_o         (owes),
      .empty_o        (empty)
  );

  // Keep the record. A flush reset empties it, whatever else comes in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q <= '0;
    end else if (flush_reset_i) begin
      cell_q <= '0;
    end else begin
      if (do_issue) begin
        cell_q[issue_slot_i].remaining <= cell_q[issue_slot_i].remaining & ~copies;
      end
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (do_free[bank]) begin
          cell_q[free_slot_i[bank]] <= '0;
        end
      end
      if (do_release) begin
        cell_q[open_slot] <= '0;
      end
      if (do_link || (do_alloc && open)) begin
        cell_q[open_slot].state <= CELL_LINKED;
      end
      if (do_alloc) begin
        cell_q[new_slot] <= '{
            state: CELL_OPEN,
            mcast: alloc_mcast_i,
            remaining: alloc_mcast_i ? alloc_dest_i[NUM_PORTS-1:0] : '0
        };
      end
    end
  end

  // Sum the remaining copies per output, the owed count the specification gives
  logic [NUM_PORTS-1:0][HELD_W-1:0] owed;

  always_comb begin
    owed = '0;
    for (int unsigned slot = 0; slot < VOQ_CELLS; slot++) begin
      for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
        owed[output_port] += HELD_W'(cell_q[slot].remaining[output_port]);
      end
    end
  end

  // The unit shows in cycle m+1 the counts of cycle m
  logic [NUM_PORTS-1:0][HELD_W-1:0] owed_q;
  logic [   HELD_W-1:0]             held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      held_q <= '0;
    end else begin
      owed_q <= owed;
      held_q <= held_count;
    end
  end

  // The unit keeps the fanout of the latest allocation for its release: the open cell's,
  // once the registered allocation has been taken
  logic fanout_lemma;

  always_comb begin
    fanout_lemma = 1'b1;
    if (open && u_drain.alloc_q) begin
      fanout_lemma = (cell_q[open_slot].mcast == u_drain.alloc_mcast_q)
          && (cell_q[open_slot].remaining
          == (u_drain.alloc_mcast_q ? u_drain.alloc_dest_q[NUM_PORTS-1:0] : '0));
    end else if (open) begin
      fanout_lemma = (cell_q[open_slot].mcast == u_drain.g_owed.fanout_mcast_q)
          && (cell_q[open_slot].remaining == u_drain.g_owed.fanout_q);
    end
  end

  // The record holds at most one open cell, and only multicast cells owe copies
  logic record_lemma;

  always_comb begin
    int unsigned opened;
    opened = 0;
    record_lemma = 1'b1;
    for (int unsigned slot = 0; slot < VOQ_CELLS; slot++) begin
      opened += 32'(cell_q[slot].state == CELL_OPEN);
      if ((cell_q[slot].state == CELL_NONE) && (cell_q[slot] != '0)) begin
        record_lemma = 1'b0;
      end
      if (!cell_q[slot].mcast && (cell_q[slot].remaining != '0)) begin
        record_lemma = 1'b0;
      end
      if (cell_q[slot].state == cell_state_e'(2'd3)) begin
        record_lemma = 1'b0;
      end
    end
    if (opened > 1) begin
      record_lemma = 1'b0;
    end
  end

  // The counts the unit takes at the next edge are those of the record now
  logic next_lemma;

  always_comb begin
    next_lemma = u_drain.flush_reset_q ? 1'b1 : (u_drain.held_d == held_count);
    for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
      if (!u_drain.flush_reset_q && (u_drain.g_owed.owed_d[output_port] != owed[output_port])) begin
        next_lemma = 1'b0;
      end
    end
    if (u_drain.flush_reset_q && ((owed != '0) || (held_count != '0))) begin
      next_lemma = 1'b0;
    end
  end

  // Owed counts, their range and the owes vector
  for (genvar output_port = 0; output_port < NUM_PORTS; output_port++) begin : g_output
`ifdef FORMAL
    a_owed_count: assert property (@(posedge clk_i)
        !rst_ni || (u_drain.g_owed.owed_q[output_port] == owed_q[output_port]));
    a_owed_range: assert property (@(posedge clk_i)
        !rst_ni || (32'(u_drain.g_owed.owed_q[output_port]) <= VOQ_CELLS));
    a_owes: assert property (@(posedge clk_i)
        !rst_ni || (owes[output_port] == (owed_q[output_port] != '0)));
`else
    `EMB_ASSERT(a_owed_count,
                $past(rst_ni) |-> u_drain.g_owed.owed_q[output_port] == $past(owed[output_port]))
    `EMB_ASSERT(a_owed_range, 32'(u_drain.g_owed.owed_q[output_port]) <= VOQ_CELLS)
    `EMB_ASSERT(a_owes, $past(rst_ni) |-> owes[output_port] == ($past(owed[output_port]) != '0))
`endif
  end

  // No count wraps, the held cells and the empty bit
`ifdef FORMAL
  a_fanout: assert property (@(posedge clk_i) !rst_ni || fanout_lemma);
  a_record: assert property (@(posedge clk_i) !rst_ni || record_lemma);
  a_next: assert property (@(posedge clk_i) !rst_ni || next_lemma);
  a_no_wrap: assert property (@(posedge clk_i)
      !rst_ni || ((u_drain.g_owed.owed_fault == '0) && !u_drain.held_fault));
  a_held_count: assert property (@(posedge clk_i) !rst_ni || (u_drain.held_q == held_q));
  a_empty: assert property (@(posedge clk_i) !rst_ni || (empty == (held_q == '0)));
`else
  `EMB_ASSERT(a_fanout, fanout_lemma)
  `EMB_ASSERT(a_record, record_lemma)
  `EMB_ASSERT(a_next, next_lemma)
  `EMB_ASSERT(a_no_wrap, (u_drain.g_owed.owed_fault == '0) && !u_drain.held_fault)
  `EMB_ASSERT(a_held_count, $past(rst_ni) |-> u_drain.held_q == $past(held_count))
  `EMB_ASSERT(a_empty, $past(rst_ni) |-> empty == ($past(held_count) == '0))
`endif

  // Reach a full count, a release and a flush that drop copies still owed, and both frees
  logic release_owed;
  logic flush_owed;

  assign release_owed = do_release && cell_q[open_slot].remaining[0] && (owed[0] > HELD_W'(1));
  assign flush_owed   = flush_reset_i && (owed != '0) && (cell_q != '0);

`ifdef FORMAL
  c_full_count: cover property (@(posedge clk_i) rst_ni && (owed_q[0] == HELD_W'(VOQ_CELLS)));
  c_release_owed: cover property (@(posedge clk_i) rst_ni && release_owed);
  c_flush_owed: cover property (@(posedge clk_i) rst_ni && flush_owed);
  c_alloc_with_copy: cover property (@(posedge clk_i)
      rst_ni && do_alloc && alloc_mcast_i && alloc_dest_i[1] && copies[1]);
  c_two_frees: cover property (@(posedge clk_i) rst_ni && (do_free == '1));
`endif

endmodule
