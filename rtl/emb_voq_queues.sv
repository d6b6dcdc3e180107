// VOQ queue descriptors and pop

`include "emb_assert.svh"

module emb_voq_queues
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned OUTPUT_W = $clog2(NUM_PORTS),
    localparam int unsigned FREE_W = $clog2(BANK_CELLS + 1),
    localparam int unsigned LINKED_W = $clog2(VOQ_CELLS + 1),
    localparam int unsigned LINK_W = CELL_W + AGE_W,
    localparam int unsigned LINK_CODE_W = ecc_code_width(LINK_W, ECC_EN),
    localparam int unsigned LINK_CHECK_W = secded_check_bits(LINK_W)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [AGE_W-1:0] stamp_i,

    // Bank choice and allocation, and the release of a cell dropped after it
    input  logic                alloc_mcast_i,
    input  logic [OUTPUT_W-1:0] alloc_output_i,
    input  logic [ CLASS_W-1:0] alloc_cls_i,
    output logic                alloc_bank_o,
    input  logic                alloc_req_i,
    input  logic                alloc_take_i,
    input  logic [  CELL_W-1:0] alloc_addr_i,
    input  logic                release_i,
    input  logic                release_mcast_i,
    input  logic                release_bank_i,
    input  logic [OUTPUT_W-1:0] release_output_i,
    input  logic [ CLASS_W-1:0] release_cls_i,

    // Sublist of the last row, for the link step
    input  logic                row_mcast_i,
    input  logic [OUTPUT_W-1:0] row_output_i,
    input  logic [ CLASS_W-1:0] row_cls_i,
    input  logic                row_bank_i,
    output logic                row_to_head_o,
    output logic [  CELL_W-1:0] row_tail_o,

    // Link step
    input logic                   link_apply_i,
    input logic                   link_mcast_i,
    input logic                   link_bank_i,
    input logic [     CELL_W-1:0] link_addr_i,
    input logic [   OUTPUT_W-1:0] link_output_i,
    input logic [    CLASS_W-1:0] link_cls_i,
    input logic                   link_to_head_i,
    input logic [     CELL_W-1:0] link_tail_i,
    input logic [  NUM_BANKS-1:0] link_we_i,
    input logic [LINK_CODE_W-1:0] link_wcode_i,

    // Pop
    input  logic        [   PORT_W-1:0]             match_output_i,
    input  logic                                    pop_valid_i,
    input  logic                                    pop_mcast_i,
    input  logic                                    pop_last_i,
    input  logic        [   PORT_W-1:0]             pop_output_i,
    input  logic        [  CLASS_W-1:0]             pop_cls_i,
    input  logic        [          1:0]             pop_count_i,
    input  logic                                    pop_head_bank_i,
    output logic        [NUM_BANKS-1:0][CELL_W-1:0] pop_addr_o,
    output logic                                    pop_mcast_o,
    output head_stamp_t                             head_stamp_o,

    // Multicast queues and the link memory reads of a window refill
    output logic [NUM_CLASSES-1:0][LINKED_W-1:0] mcast_linked_o,
    input  logic [  NUM_BANKS-1:0]               refill_link_read_i,
    input  logic [  NUM_BANKS-1:0]               refill_link_used_i,
    output logic [  NUM_BANKS-1:0][  CELL_W-1:0] link_next_o,

    // Link memory checks, in the cycle the word returns
    output logic [NUM_BANKS-1:0]                   check_corrected_o,
    output logic [NUM_BANKS-1:0]                   check_uncorrectable_o,
    output logic [NUM_BANKS-1:0][      CELL_W-1:0] check_addr_o,
    output logic [NUM_BANKS-1:0][LINK_CHECK_W-1:0] check_syndrome_o,

    // Input flush
    input logic flush_i,
    input logic flush_reset_i,

    // Free cells and read frees of each bank, for the conservation checks
    input logic [NUM_BANKS-1:0][FREE_W-1:0] free_count_i,
    input logic [NUM_BANKS-1:0]             read_free_i,

    // Outputs with a linked or pending unicast cell, registered
    output logic [NUM_PORTS-1:0] holds_unicast_o
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned MCAST_QUEUES = MCAST_EN ? NUM_CLASSES : 0;
  localparam int unsigned TOTAL_QUEUES = NUM_QUEUES + MCAST_QUEUES;
  localparam int unsigned QUEUE_W = $clog2(TOTAL_QUEUES);
  localparam int unsigned PENDING_W = 2;

  // Unicast queue (output, class) or the multicast queue of a class
  function automatic logic [QUEUE_W-1:0] queue_of(
      input logic mcast, input logic [OUTPUT_W-1:0] output_port, input logic [CLASS_W-1:0] cls);
    if (MCAST_EN && mcast) begin
      return QUEUE_W'(NUM_QUEUES) + QUEUE_W'(cls);
    end
    return QUEUE_W'({output_port, cls});
  endfunction

  // A queue is the interleave of its two sublists from the head bank, so the
  // head bank sublist holds ceil(linked/2) cells and the other floor(linked/2).
  function automatic logic sublist_busy(input logic [LINKED_W-1:0] linked, input logic head_bank,
                                        input logic bank);
    return (linked != '0) && ((head_bank == bank) || (linked != LINKED_W'(1'b1)));
  endfunction

  // Queue descriptors
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][CELL_W-1:0] head_q;
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][CELL_W-1:0] head_d;
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][CELL_W-1:0] tail_q;
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][CELL_W-1:0] tail_d;
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][ AGE_W-1:0] sublist_stamp_q;
  logic        [TOTAL_QUEUES-1:0][  NUM_BANKS-1:0][ AGE_W-1:0] sublist_stamp_d;
  logic        [TOTAL_QUEUES-1:0][   LINKED_W-1:0]             linked_q;
  logic        [TOTAL_QUEUES-1:0][   LINKED_W-1:0]             linked_d;
  logic        [TOTAL_QUEUES-1:0][  PENDING_W-1:0]             pending_q;
  logic        [TOTAL_QUEUES-1:0][  PENDING_W-1:0]             pending_d;
  logic        [TOTAL_QUEUES-1:0]                              head_bank_q;
  logic        [TOTAL_QUEUES-1:0]                              head_bank_d;
  logic        [TOTAL_QUEUES-1:0]                              next_bank_q;
  logic        [TOTAL_QUEUES-1:0]                              next_bank_d;
  logic        [TOTAL_QUEUES-1:0]                              pending_fault;
  logic        [TOTAL_QUEUES-1:0]                              linked_fault;

  // Allocation, release and link
  logic        [     QUEUE_W-1:0]                              alloc_queue;
  logic                                                        alloc_empty;
  logic        [     QUEUE_W-1:0]                              release_queue;
  logic        [     QUEUE_W-1:0]                              row_queue;
  logic        [     QUEUE_W-1:0]                              link_queue;

  // Pop and head advance
  logic        [     QUEUE_W-1:0]                              pop_queue;
  logic                                                        pop_valid;
  logic                                                        pop_unicast;
  logic                                                        pop_mcast;
  logic        [             1:0]                              pop_taken;
  logic        [   NUM_BANKS-1:0]                              pop_bank;
  logic        [   NUM_BANKS-1:0]                              advance_q;
  logic        [     QUEUE_W-1:0]                              advance_queue_q;
  logic        [   NUM_BANKS-1:0]                              bypass_valid_q;
  logic        [   NUM_BANKS-1:0][     CELL_W-1:0]             bypass_addr_q;
  logic        [   NUM_BANKS-1:0][      AGE_W-1:0]             bypass_stamp_q;
  logic        [   NUM_BANKS-1:0]                              bypass_valid_d;
  logic        [   NUM_BANKS-1:0][     CELL_W-1:0]             next_head;
  logic        [   NUM_BANKS-1:0][      AGE_W-1:0]             next_stamp;
  logic        [   NUM_BANKS-1:0]                              advance_apply;
  logic        [      PORT_W-1:0]                              match_output_q;
  logic        [ NUM_CLASSES-1:0][  NUM_BANKS-1:0][CELL_W-1:0] match_head_q;

  // Head stamp after a unicast pop
  logic                                                        stamp_due_q;
  logic                                                        stamp_pair_q;
  logic                                                        stamp_bank_q;
  logic        [      PORT_W-1:0]                              stamp_output_q;
  logic        [     CLASS_W-1:0]                              stamp_cls_q;
  head_stamp_t                                                 head_stamp_q;

  // Link memories
  logic        [   NUM_BANKS-1:0]                              link_re;
  logic        [   NUM_BANKS-1:0][     LINK_W-1:0]             link_rdata;
  logic        [   NUM_BANKS-1:0][LINK_CODE_W-1:0]             link_rcode;
  logic        [   NUM_BANKS-1:0]                              link_used;
  logic        [   NUM_BANKS-1:0][     CELL_W-1:0]             link_raddr_q;

  // Choose the bank: 0 for an empty queue, otherwise the one after the last allocation
  assign alloc_queue = queue_of(alloc_mcast_i, alloc_output_i, alloc_cls_i);
  assign alloc_empty = (linked_q[alloc_queue] == '0) && (pending_q[alloc_queue] == '0);
  assign alloc_bank_o = alloc_empty ? 1'b0 : next_bank_q[alloc_queue];

  assign release_queue = queue_of(release_mcast_i, release_output_i, release_cls_i);

  // Look up the sublist of the last row for the link step. Rows come in even
  // cycles and pops and links in odd ones, so the queue cannot change before
  // the link.
  assign row_queue = queue_of(row_mcast_i, row_output_i, row_cls_i);
  assign row_to_head_o = !sublist_busy(linked_q[row_queue], head_bank_q[row_queue], row_bank_i);
  assign row_tail_o = tail_q[row_queue][row_bank_i];

  // Append to the sublist, through the link memory unless the sublist is empty
  assign link_queue = queue_of(link_mcast_i, link_output_i, link_cls_i);

  // A multicast pop takes the head cell out only with its last copy
  assign pop_queue = queue_of(pop_mcast_i, pop_output_i[OUTPUT_W-1:0], pop_cls_i);
  assign pop_valid = pop_valid_i && !flush_i;
  assign pop_mcast = MCAST_EN && pop_valid && pop_mcast_i;
  assign pop_unicast = pop_valid && !pop_mcast;
  assign pop_taken = pop_unicast ? pop_count_i : {1'b0, pop_mcast && pop_last_i};
  assign pop_mcast_o = pop_mcast;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_pop
    localparam bit BANK_SEL = (bank != 0);

    if (MCAST_EN) begin : g_pop_head
      assign pop_addr_o[bank] = pop_mcast_i ? head_q[queue_of(
          1'b1, '0, pop_cls_i
      )][bank] : match_head_q[pop_cls_i][bank];
    end else begin : g_pop_head_unicast
      assign pop_addr_o[bank] = match_head_q[pop_cls_i][bank];
    end
    assign pop_bank[bank] = (pop_taken == 2'd2) ||
        ((pop_taken == 2'd1) && (pop_head_bank_i == BANK_SEL));
    assign link_re[bank] = pop_bank[bank] || refill_link_read_i[bank];

    // A cell linked behind a head popped in the same cycle is written while the
    // head's entry is read, so catch the written value for the head advance.
    assign bypass_valid_d[bank] = pop_bank[bank] && link_we_i[bank] &&
        (link_tail_i == pop_addr_o[bank]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_valid_q[bank] <= 1'b0;
        bypass_addr_q[bank]  <= '0;
        bypass_stamp_q[bank] <= '0;
        link_raddr_q[bank]   <= '0;
      end else begin
        if (link_re[bank]) begin
          link_raddr_q[bank] <= pop_addr_o[bank];
        end
        bypass_valid_q[bank] <= bypass_valid_d[bank];
        if (bypass_valid_d[bank]) begin
          bypass_addr_q[bank]  <= link_addr_i;
          bypass_stamp_q[bank] <= stamp_i;
        end
      end
    end

    assign next_head[bank] = bypass_valid_q[bank] ? bypass_addr_q[bank] :
        link_rdata[bank][LINK_W-1:AGE_W];
    assign next_stamp[bank] = bypass_valid_q[bank] ? bypass_stamp_q[bank] :
        link_rdata[bank][AGE_W-1:0];
    assign link_next_o[bank] = link_rdata[bank][LINK_W-1:AGE_W];

    // Skip the advance when the pop emptied the sublist. A cell linked into an
    // empty sublist loads the head itself.
    assign advance_apply[bank] = advance_q[bank] && sublist_busy(
        linked_q[advance_queue_q], head_bank_q[advance_queue_q], BANK_SEL
    );

    // A bypassed read and a pop that empties its sublist leave the word unused
    assign link_used[bank] = (advance_apply[bank] && !bypass_valid_q[bank]) ||
        refill_link_used_i[bank];

    // The write port comes from the link step's registers, and the read port
    // from the pop of the same cycle
    emb_rf_1r1w #(
        .WORDS(BANK_CELLS),
        .WIDTH(LINK_CODE_W)
    ) u_link (
        .clk_i  (clk_i),
        .we_i   (link_we_i[bank]),
        .waddr_i(link_tail_i),
        .wdata_i(link_wcode_i),
        .re_i   (link_re[bank]),
        .raddr_i(pop_addr_o[bank]),
        .rdata_o(link_rcode[bank])
    );

    assign check_addr_o[bank] = link_raddr_q[bank];

    logic corrected;
    logic uncorrectable;

    emb_secded_dec #(
        .DATA_W(LINK_W),
        .ECC_EN(ECC_EN)
    ) u_dec (
        .code_i         (link_rcode[bank]),
        .data_o         (link_rdata[bank]),
        .syndrome_o     (check_syndrome_o[bank]),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    assign check_corrected_o[bank] = link_used[bank] && corrected;
    assign check_uncorrectable_o[bank] = link_used[bank] && uncorrectable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= '0;
      advance_queue_q <= '0;
    end else begin
      advance_q <= pop_bank;
      if (pop_valid) begin
        advance_queue_q <= pop_queue;
      end
    end
  end

  // Send the new head's stamp after a unicast pop that leaves cells behind.
  // A single pop exposes the other sublist's head, a pair the next cell of
  // the head bank, which the advance reads from the link memory.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_due_q <= 1'b0;
      stamp_pair_q <= 1'b0;
      stamp_bank_q <= 1'b0;
      stamp_output_q <= '0;
      stamp_cls_q <= '0;
      head_stamp_q <= '0;
    end else begin
      stamp_due_q <= pop_unicast && (linked_q[pop_queue] != LINKED_W'(pop_count_i));
      if (pop_unicast) begin
        stamp_pair_q <= (pop_count_i == 2'd2);
        stamp_bank_q <= pop_head_bank_i;
        stamp_output_q <= pop_output_i;
        stamp_cls_q <= pop_cls_i;
      end
      head_stamp_q.valid <= stamp_due_q && !flush_reset_i;
      if (stamp_due_q) begin
        head_stamp_q.output_port <= stamp_output_q;
        head_stamp_q.cls <= stamp_cls_q;
        head_stamp_q.stamp <= stamp_pair_q ? next_stamp[stamp_bank_q] :
            sublist_stamp_q[advance_queue_q][!stamp_bank_q];
      end
    end
  end

  // A head stamp is held back in a flush, because the flush clears the committed head
  always_comb begin
    head_stamp_o = head_stamp_q;
    head_stamp_o.valid = head_stamp_q.valid && !flush_i;
  end

  // Update the queue descriptors
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    sublist_stamp_d = sublist_stamp_q;
    linked_d = linked_q;
    pending_d = pending_q;
    head_bank_d = head_bank_q;
    next_bank_d = next_bank_q;
    pending_fault = '0;
    linked_fault = '0;

    for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
      logic alloc_hit;
      logic release_hit;
      logic link_hit;
      logic pop_hit;
      logic advance_hit;
      logic [LINKED_W-1:0] remaining;

      alloc_hit = alloc_take_i && (alloc_queue == QUEUE_W'(queue));
      release_hit = release_i && (release_queue == QUEUE_W'(queue));
      link_hit = link_apply_i && (link_queue == QUEUE_W'(queue));
      pop_hit = pop_valid && (pop_queue == QUEUE_W'(queue));
      advance_hit = (advance_queue_q == QUEUE_W'(queue));

      // Next bank and pending count
      if (alloc_hit) begin
        next_bank_d[queue] = !alloc_bank_o;
      end else if (release_hit) begin
        next_bank_d[queue] = release_bank_i;
      end
      pending_d[queue] = pending_q[queue] + PENDING_W'(alloc_hit) - PENDING_W'(release_hit)
          - PENDING_W'(link_hit);
      pending_fault[queue] = (32'(pending_q[queue]) + 32'(alloc_hit) <
                              32'(release_hit) + 32'(link_hit)) ||
          (32'(pending_q[queue]) + 32'(alloc_hit) >
           32'(release_hit) + 32'(link_hit) + (1 << PENDING_W) - 1);

      // Linked count and head bank
      remaining = linked_q[queue] - (pop_hit ? LINKED_W'(pop_taken) : '0);
      linked_d[queue] = remaining + LINKED_W'(link_hit);
      linked_fault[queue] = pop_hit && (linked_q[queue] < LINKED_W'(pop_taken));
      if (pop_hit && pop_taken[0]) begin
        head_bank_d[queue] = !head_bank_q[queue];
      end
      if (link_hit && (remaining == '0)) begin
        head_bank_d[queue] = link_bank_i;
      end

      // Sublist heads, their stamps and tails
      if (link_hit) begin
        tail_d[queue][link_bank_i] = link_addr_i;
        if (link_to_head_i) begin
          head_d[queue][link_bank_i] = link_addr_i;
          sublist_stamp_d[queue][link_bank_i] = stamp_i;
        end
      end
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (advance_hit && advance_apply[bank]) begin
          head_d[queue][bank] = next_head[bank];
          sublist_stamp_d[queue][bank] = next_stamp[bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      sublist_stamp_q <= '0;
      linked_q <= '0;
      pending_q <= '0;
      head_bank_q <= '0;
      next_bank_q <= '0;
    end else if (flush_reset_i) begin
      linked_q <= '0;
      pending_q <= '0;
      head_bank_q <= '0;
      next_bank_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      sublist_stamp_q <= sublist_stamp_d;
      linked_q <= linked_d;
      pending_q <= pending_d;
      head_bank_q <= head_bank_d;
      next_bank_q <= next_bank_d;
    end
  end

  // Take the heads of the matched output's queues in the issue cycle, from
  // the next state, so that the pop of the following cycle selects among
  // registers by class alone. The output comes from the engine a cycle before
  // the transfer does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_output_q <= '0;
      match_head_q   <= '0;
    end else begin
      match_output_q <= match_output_i;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (flush_reset_i) begin
          match_head_q[cls] <= head_q[queue_of(1'b0, match_output_i[OUTPUT_W-1:0], CLASS_W'(cls))];
        end else begin
          match_head_q[cls] <= head_d[queue_of(1'b0, match_output_i[OUTPUT_W-1:0], CLASS_W'(cls))];
        end
      end
    end
  end

  // Register the outputs that some unicast queue holds a cell for, for the drain status
  logic [NUM_PORTS-1:0] holds_unicast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_unicast_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
        holds_unicast_q[output_port] <= 1'b0;
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if ((linked_q[queue_of(
                  1'b0, OUTPUT_W'(output_port), CLASS_W'(cls)
              )] != '0) || (pending_q[queue_of(
                  1'b0, OUTPUT_W'(output_port), CLASS_W'(cls)
              )] != '0)) begin
            holds_unicast_q[output_port] <= 1'b1;
          end
        end
      end
    end
  end

  assign holds_unicast_o = holds_unicast_q;

  // Show the multicast queues to the window
  if (MCAST_EN) begin : g_mcast_linked
    assign mcast_linked_o = linked_q[NUM_QUEUES+:NUM_CLASSES];
  end else begin : g_no_mcast_linked
    assign mcast_linked_o = '0;
  end

  // Queue invariants
  `EMB_ASSERT(a_alloc_release_apart, !(alloc_req_i && release_i && (alloc_queue == release_queue)))
  `EMB_ASSERT(a_pop_head_bank, pop_valid |-> pop_head_bank_i == head_bank_q[pop_queue])
  `EMB_ASSERT(a_pop_not_empty, linked_fault == '0)
  `EMB_ASSERT(a_pending_in_range, pending_fault == '0)
  `EMB_ASSERT(a_link_after_alloc, link_apply_i |-> pending_q[link_queue] != '0)
  `EMB_ASSERT(a_link_ahead_head, link_apply_i |-> link_to_head_i == !sublist_busy(
                                 linked_q[link_queue], head_bank_q[link_queue], link_bank_i))
  `EMB_ASSERT(a_link_ahead_tail, link_apply_i |-> link_tail_i == tail_q[link_queue][link_bank_i])
  `EMB_ASSERT(a_stamp_one_per_slot, stamp_due_q |-> !pop_valid_i)
  `EMB_ASSERT(a_pop_matched_output, pop_unicast |-> pop_output_i == match_output_q)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_pop_check
    `EMB_ASSERT(a_pop_head, pop_valid |-> pop_addr_o[bank] == head_q[pop_queue][bank])
  end

  // Linking cells continue the bank alternation of their queue, and so does
  // the next bank of a queue with no pending cell
  logic [TOTAL_QUEUES-1:0] next_bank_fault;

  always_comb begin
    for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
      next_bank_fault[queue] = (linked_q[queue] != '0) && (pending_q[queue] == '0) &&
          (next_bank_q[queue] != (head_bank_q[queue] ^ linked_q[queue][0]));
    end
  end

  `EMB_ASSERT(
      a_link_alternates,
      link_apply_i && (linked_q[link_queue] != '0) |-> link_bank_i == (head_bank_q[link_queue] ^ linked_q[link_queue][0]))
  `EMB_ASSERT(a_next_bank_alternates, next_bank_fault == '0)

`ifndef SYNTHESIS
  // Per-bank conservation, simulation only
  logic [NUM_BANKS-1:0][31:0] linked_cells_q;
  logic [NUM_BANKS-1:0][31:0] pending_cells_q;
  logic [NUM_BANKS-1:0][31:0] moving_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_cells_q  <= '0;
      pending_cells_q <= '0;
      moving_cells_q  <= '0;
    end else if (flush_reset_i) begin
      linked_cells_q  <= '0;
      pending_cells_q <= '0;
      moving_cells_q  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        logic take_here;
        logic release_here;
        logic link_here;

        take_here = alloc_take_i && (alloc_bank_o == 1'(bank));
        release_here = release_i && (release_bank_i == 1'(bank));
        link_here = link_apply_i && (link_bank_i == 1'(bank));
        pending_cells_q[bank] <= pending_cells_q[bank] + 32'(take_here) - 32'(release_here) -
            32'(link_here);
        linked_cells_q[bank] <= linked_cells_q[bank] + 32'(link_here) - 32'(pop_bank[bank]);
        moving_cells_q[bank] <= moving_cells_q[bank] + 32'(pop_bank[bank]) - 32'(read_free_i[bank]);
      end
    end
  end

  // Queued cells per bank from the descriptors: the head bank's sublist
  // holds the odd places of its queue and the other bank the even ones
  logic [NUM_BANKS-1:0][31:0] queued_cells;

  always_comb begin
    queued_cells = '0;
    for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (head_bank_q[queue] == 1'(bank)) begin
          queued_cells[bank] = queued_cells[bank] + (32'(linked_q[queue]) + 1) / 2;
        end else begin
          queued_cells[bank] = queued_cells[bank] + 32'(linked_q[queue]) / 2;
        end
      end
    end
  end

  // Count each output's unicast cells from the events alone, and check the registered vector
  // against the count of the cycle before
  logic [NUM_PORTS-1:0][31:0] unicast_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unicast_cells_q <= '0;
    end else if (flush_reset_i) begin
      unicast_cells_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
        logic [31:0] added;
        logic [31:0] removed;

        added = 32'(alloc_take_i && !(MCAST_EN && alloc_mcast_i)
                    && (alloc_output_i == OUTPUT_W'(output_port)));
        removed = 32'(release_i && !(MCAST_EN && release_mcast_i)
                      && (release_output_i == OUTPUT_W'(output_port)));
        if (pop_unicast && (pop_output_i[OUTPUT_W-1:0] == OUTPUT_W'(output_port))) begin
          removed += 32'(pop_taken);
        end
        unicast_cells_q[output_port] <= unicast_cells_q[output_port] + added - removed;
      end
    end
  end

  for (genvar output_port = 0; output_port < NUM_PORTS; output_port++) begin : g_holds_check
    `EMB_ASSERT(a_holds_unicast, holds_unicast_q[output_port] == $past(
                unicast_cells_q[output_port] != '0))
  end

  // Number each queue's cells at allocation. A pop must take the oldest
  // numbers in order, the head bank's cell first.
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0][15:0] order_q;
  logic [TOTAL_QUEUES-1:0][15:0] alloc_order_q;
  logic [TOTAL_QUEUES-1:0][15:0] pop_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_order_q <= '0;
      pop_order_q   <= '0;
    end else if (flush_reset_i) begin
      alloc_order_q <= '0;
      pop_order_q   <= '0;
    end else begin
      if (alloc_take_i) begin
        order_q[alloc_bank_o][alloc_addr_i] <= alloc_order_q[alloc_queue];
        alloc_order_q[alloc_queue] <= alloc_order_q[alloc_queue] + 16'd1;
      end
      if (release_i) begin
        alloc_order_q[release_queue] <= alloc_order_q[release_queue] - 16'd1;
      end
      if (pop_valid) begin
        pop_order_q[pop_queue] <= pop_order_q[pop_queue] + 16'(pop_taken);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    localparam bit BANK_SEL = (bank != 0);

    `EMB_ASSERT(a_pop_in_order,
                pop_bank[bank] |-> order_q[bank][pop_addr_o[bank]] ==
                pop_order_q[pop_queue] + 16'(pop_head_bank_i != BANK_SEL))
    `EMB_ASSERT(a_conservation_queues,
                32'(free_count_i[bank]) + queued_cells[bank] + pending_cells_q[bank] +
                moving_cells_q[bank] == BANK_CELLS)
    `EMB_ASSERT(a_conservation,
                32'(free_count_i[bank]) + linked_cells_q[bank] + pending_cells_q[bank] +
                moving_cells_q[bank] == BANK_CELLS)
  end
`endif

endmodule
