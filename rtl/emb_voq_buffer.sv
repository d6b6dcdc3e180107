// VOQ input buffer

`include "emb_assert.svh"

module emb_voq_buffer
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [PHASE_W-1:0] phase_i,
    input logic [ SLOT_W-1:0] slot_i,
    input cfg_t               cfg_i,

    // Admission and allocation
    input  logic                 alloc_req_i,
    input  logic                 alloc_mcast_i,
    input  logic [MAX_PORTS-1:0] alloc_dest_i,
    input  logic [   PORT_W-1:0] alloc_output_i,
    input  logic [  CLASS_W-1:0] alloc_cls_i,
    output logic                 alloc_ok_o,
    output logic                 alloc_bank_o,
    output logic [   CELL_W-1:0] alloc_addr_o,

    // Release of a cell dropped after allocation
    input logic               release_i,
    input logic               release_mcast_i,
    input logic               release_bank_i,
    input logic [ CELL_W-1:0] release_addr_i,
    input logic [ PORT_W-1:0] release_output_i,
    input logic [CLASS_W-1:0] release_cls_i,

    // Row writes
    input logic                 row_valid_i,
    input logic                 row_bank_i,
    input logic [   CELL_W-1:0] row_addr_i,
    input logic [ROW_IDX_W-1:0] row_index_i,
    input logic                 row_last_i,
    input logic                 row_mcast_i,
    input logic [   PORT_W-1:0] row_output_i,
    input logic [  CLASS_W-1:0] row_cls_i,

    // Row writes of the next cycle and the next state of the row
    input logic                 row_valid_next_i,
    input logic                 row_alloc_next_i,
    input logic [ROW_IDX_W-1:0] row_index_next_i,
    input logic                 row_load_i,
    input logic [    ROW_W-1:0] row_data_next_i,

    // Enqueue notice, head stamps and the multicast window
    output enq_notice_t                                     enq_o,
    output head_stamp_t                                     head_stamp_o,
    output mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window_o,

    // Pop
    input  logic                             pop_valid_i,
    input  logic                             pop_mcast_i,
    input  logic                             pop_last_i,
    input  logic [   PORT_W-1:0]             pop_output_i,
    input  logic [  CLASS_W-1:0]             pop_cls_i,
    input  logic [          1:0]             pop_count_i,
    input  logic                             pop_head_bank_i,
    output logic [NUM_BANKS-1:0][CELL_W-1:0] pop_addr_o,

    // Row reads
    input  logic [NUM_BANKS-1:0]                 rd_valid_i,
    input  logic [NUM_BANKS-1:0]                 rd_valid_next_i,
    input  logic [NUM_BANKS-1:0][    CELL_W-1:0] rd_addr_i,
    input  logic [NUM_BANKS-1:0][ ROW_IDX_W-1:0] rd_index_i,
    input  logic [NUM_BANKS-1:0]                 rd_last_i,
    input  logic [NUM_BANKS-1:0][   CLASS_W-1:0] rd_cls_i,
    output logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data_o,

    // Ingress pause
    output logic [NUM_CLASSES-1:0] ingress_xoff_o,

    // Queue memory checks and the input flush
    output ecc_report_t  queue_report_o,
    output logic         flush_o,
    output logic         flush_start_o,
    output flush_count_t flush_count_o
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned MCAST_QUEUES = MCAST_EN ? NUM_CLASSES : 0;
  localparam int unsigned TOTAL_QUEUES = NUM_QUEUES + MCAST_QUEUES;
  localparam int unsigned QUEUE_W = $clog2(TOTAL_QUEUES);
  localparam int unsigned OUTPUT_W = $clog2(NUM_PORTS);
  localparam int unsigned FREE_W = $clog2(BANK_CELLS + 1);
  localparam int unsigned LINKED_W = $clog2(VOQ_CELLS + 1);
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned BANK_WORDS = BANK_CELLS * ROWS_PER_CELL;
  localparam int unsigned WORD_W = CELL_W + ROW_IDX_W;
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS_PER_CELL - 1);
  localparam int unsigned FREE_SUM_W = $clog2(VOQ_CELLS + 1);
  localparam int unsigned LIMIT_W = FREE_SUM_W + 3;
  localparam int unsigned LINK_W = CELL_W + AGE_W;
  localparam int unsigned LINK_CODE_W = ecc_code_width(LINK_W, ECC_EN);
  localparam int unsigned FANOUT_CODE_W = ecc_code_width(NUM_PORTS, ECC_EN);
  localparam int unsigned CHECK_SOURCES = 3 * NUM_BANKS;
  localparam int unsigned FREE_CHECK_W = secded_check_bits(CELL_W);

  if (VOQ_CELLS > (1 << OCC_W) - 1 || (NUM_PORTS & (NUM_PORTS - 1)) != 0) begin : g_bad_size
    $fatal(1, "emb_voq_buffer: VOQ_CELLS must fit OCC_W and NUM_PORTS must be a power of two");
  end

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
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][CELL_W-1:0] head_q;
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][CELL_W-1:0] head_d;
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][CELL_W-1:0] tail_q;
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][CELL_W-1:0] tail_d;
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][ AGE_W-1:0] sublist_stamp_q;
  logic        [ TOTAL_QUEUES-1:0][     NUM_BANKS-1:0][ AGE_W-1:0] sublist_stamp_d;
  logic        [ TOTAL_QUEUES-1:0][      LINKED_W-1:0]             linked_q;
  logic        [ TOTAL_QUEUES-1:0][      LINKED_W-1:0]             linked_d;
  logic        [ TOTAL_QUEUES-1:0][     PENDING_W-1:0]             pending_q;
  logic        [ TOTAL_QUEUES-1:0][     PENDING_W-1:0]             pending_d;
  logic        [ TOTAL_QUEUES-1:0]                                 head_bank_q;
  logic        [ TOTAL_QUEUES-1:0]                                 head_bank_d;
  logic        [ TOTAL_QUEUES-1:0]                                 next_bank_q;
  logic        [ TOTAL_QUEUES-1:0]                                 next_bank_d;
  logic        [ TOTAL_QUEUES-1:0]                                 pending_fault;
  logic        [ TOTAL_QUEUES-1:0]                                 linked_fault;

  // Allocation
  logic        [      QUEUE_W-1:0]                                 alloc_queue;
  logic                                                            alloc_empty;
  logic                                                            alloc_bank;
  logic                                                            alloc_take;
  logic        [   FREE_SUM_W-1:0]                                 free_total;
  logic        [      LIMIT_W-1:0]                                 admit_limit;
  logic        [    NUM_BANKS-1:0][        FREE_W-1:0]             free_count;
  logic        [    NUM_BANKS-1:0][        CELL_W-1:0]             offer_addr;
  logic        [      QUEUE_W-1:0]                                 release_queue;

  // Link stage
  logic                                                            link_valid_q;
  logic                                                            link_mcast_q;
  logic                                                            link_bank_q;
  logic        [       CELL_W-1:0]                                 link_addr_q;
  logic        [       PORT_W-1:0]                                 link_output_q;
  logic        [      CLASS_W-1:0]                                 link_cls_q;
  logic        [        AGE_W-1:0]                                 link_stamp;
  logic        [      QUEUE_W-1:0]                                 link_queue;
  logic                                                            link_to_head;
  logic        [       CELL_W-1:0]                                 link_tail;
  logic        [      QUEUE_W-1:0]                                 row_queue;
  logic                                                            link_to_head_q;
  logic        [       CELL_W-1:0]                                 link_tail_q;
  logic        [    NUM_BANKS-1:0]                                 link_we_q;
  logic        [  LINK_CODE_W-1:0]                                 link_wcode_next;
  logic        [  LINK_CODE_W-1:0]                                 link_wcode_q;

  // Pop and head advance
  logic        [      QUEUE_W-1:0]                                 pop_queue;
  logic                                                            pop_unicast;
  logic                                                            pop_mcast;
  logic        [              1:0]                                 pop_taken;
  logic        [    NUM_BANKS-1:0]                                 pop_bank;
  logic        [    NUM_BANKS-1:0]                                 advance_q;
  logic        [      QUEUE_W-1:0]                                 advance_queue_q;
  logic        [    NUM_BANKS-1:0]                                 bypass_valid_q;
  logic        [    NUM_BANKS-1:0][        CELL_W-1:0]             bypass_addr_q;
  logic        [    NUM_BANKS-1:0][         AGE_W-1:0]             bypass_stamp_q;
  logic        [    NUM_BANKS-1:0]                                 bypass_valid_d;
  logic        [    NUM_BANKS-1:0][        CELL_W-1:0]             next_head;
  logic        [    NUM_BANKS-1:0][         AGE_W-1:0]             next_stamp;
  logic        [    NUM_BANKS-1:0]                                 advance_apply;

  // Head stamp after a unicast pop
  logic                                                            stamp_due_q;
  logic                                                            stamp_pair_q;
  logic                                                            stamp_bank_q;
  logic        [       PORT_W-1:0]                                 stamp_output_q;
  logic        [      CLASS_W-1:0]                                 stamp_cls_q;
  head_stamp_t                                                     head_stamp_q;

  // Link memories
  logic        [    NUM_BANKS-1:0]                                 link_re;
  logic        [    NUM_BANKS-1:0]                                 refill_link_read;
  logic        [    NUM_BANKS-1:0]                                 refill_link_used;
  logic        [    NUM_BANKS-1:0][        LINK_W-1:0]             link_rdata;
  logic        [    NUM_BANKS-1:0][   LINK_CODE_W-1:0]             link_rcode;
  logic        [    NUM_BANKS-1:0]                                 link_used;
  logic        [    NUM_BANKS-1:0][        CELL_W-1:0]             link_raddr_q;

  // Flush
  logic                                                            link_apply;
  logic                                                            pop_valid;
  logic                                                            flush_reset;
  logic                                                            flush_next;

  // Cell banks and free lists
  logic        [    NUM_BANKS-1:0]                                 row_we;
  logic        [    NUM_BANKS-1:0]                                 bank_take;
  logic        [    NUM_BANKS-1:0]                                 bank_release;
  logic        [    NUM_BANKS-1:0]                                 read_free;
  logic                                                            row_write_next;
  logic                                                            row_bank_next;
  logic        [       CELL_W-1:0]                                 row_addr_next;
  logic        [   ROW_CODE_W-1:0]                                 row_code_next;
  logic        [   ROW_CODE_W-1:0]                                 row_code_q;
  logic        [    NUM_BANKS-1:0][        CELL_W-1:0]             free_check_addr;
  logic        [    NUM_BANKS-1:0][  FREE_CHECK_W-1:0]             free_check_syndrome;

  // Checks of the queue memories, in the cycle the word returns
  logic        [CHECK_SOURCES-1:0]                                 check_corrected;
  logic        [CHECK_SOURCES-1:0]                                 check_uncorrectable;
  logic        [CHECK_SOURCES-1:0][    ECC_ADDR_W-1:0]             check_addr;
  logic        [CHECK_SOURCES-1:0][ECC_SYNDROME_W-1:0]             check_syndrome;

  // Occupancy and pause
  logic        [  NUM_CLASSES-1:0][         OCC_W-1:0]             occ_q;
  logic        [  NUM_CLASSES-1:0][         OCC_W-1:0]             occ_d;
  logic        [  NUM_CLASSES-1:0]                                 occ_fault;
  logic        [  NUM_CLASSES-1:0]                                 xoff_q;
  logic        [  NUM_CLASSES-1:0]                                 xoff_d;

  // Choose the bank and admit
  assign alloc_queue = queue_of(alloc_mcast_i, alloc_output_i[OUTPUT_W-1:0], alloc_cls_i);
  assign alloc_empty = (linked_q[alloc_queue] == '0) && (pending_q[alloc_queue] == '0);
  assign alloc_bank = alloc_empty ? 1'b0 : next_bank_q[alloc_queue];
  assign free_total = FREE_SUM_W'(free_count[0]) + FREE_SUM_W'(free_count[1]);
  assign admit_limit = {free_total, 3'b000} >> cfg_i.admit_shift[alloc_cls_i];

  assign alloc_ok_o = (LIMIT_W'(occ_q[alloc_cls_i]) < admit_limit) &&
      (free_count[alloc_bank] != '0) && !flush_o;
  assign alloc_bank_o = alloc_bank;
  assign alloc_addr_o = offer_addr[alloc_bank];
  assign alloc_take = alloc_req_i && alloc_ok_o;

  assign release_queue = queue_of(release_mcast_i, release_output_i[OUTPUT_W-1:0], release_cls_i);

  // Register the last row for linking. The sublist test and the tail are taken
  // here, a cycle ahead, to keep the queue select off the link memory's write
  // enable. Rows come in even cycles and pops and links in odd ones, so the
  // queue cannot change in between.
  assign row_queue = queue_of(row_mcast_i, row_output_i[OUTPUT_W-1:0], row_cls_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_mcast_q <= 1'b0;
      link_bank_q <= 1'b0;
      link_addr_q <= '0;
      link_output_q <= '0;
      link_cls_q <= '0;
      link_to_head_q <= 1'b0;
      link_tail_q <= '0;
      link_we_q <= '0;
      link_wcode_q <= '0;
    end else begin
      link_valid_q <= row_valid_i && row_last_i && !flush_reset;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        link_we_q[bank] <= row_valid_i && row_last_i && !flush_reset && !flush_next &&
            (row_bank_i == 1'(bank)) &&
            sublist_busy(linked_q[row_queue], head_bank_q[row_queue], row_bank_i);
      end
      if (row_valid_i && row_last_i) begin
        link_mcast_q <= MCAST_EN && row_mcast_i;
        link_bank_q <= row_bank_i;
        link_addr_q <= row_addr_i;
        link_output_q <= (MCAST_EN && row_mcast_i) ? '0 : row_output_i;
        link_cls_q <= row_cls_i;
        link_to_head_q <= !sublist_busy(
            linked_q[row_queue], head_bank_q[row_queue], row_bank_i
        );
        link_tail_q <= tail_q[row_queue][row_bank_i];
        link_wcode_q <= link_wcode_next;
      end
    end
  end

  // A cell that would link in a flush is left out, because the flush resets its queue
  assign link_apply = link_valid_q && !flush_o;

  assign enq_o = '{
          valid: link_apply,
          mcast: link_mcast_q,
          output_port: link_output_q,
          cls: link_cls_q,
          bank: link_bank_q
      };

  // Stamp the cell with the slot of its enqueue notice
  assign link_stamp = slot_i[AGE_W-1:0];

  // Append to the sublist, through the link memory unless the sublist is empty
  assign link_queue = queue_of(link_mcast_q, link_output_q[OUTPUT_W-1:0], link_cls_q);
  assign link_to_head = link_to_head_q;
  assign link_tail = link_tail_q;

  // A multicast pop takes the head cell out only with its last copy
  assign pop_queue = queue_of(pop_mcast_i, pop_output_i[OUTPUT_W-1:0], pop_cls_i);
  assign pop_valid = pop_valid_i && !flush_o;
  assign pop_mcast = MCAST_EN && pop_valid && pop_mcast_i;
  assign pop_unicast = pop_valid && !pop_mcast;
  assign pop_taken = pop_unicast ? pop_count_i : {1'b0, pop_mcast && pop_last_i};

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_pop
    localparam bit BANK_SEL = (bank != 0);

    assign pop_addr_o[bank] = head_q[pop_queue][bank];
    assign pop_bank[bank] = (pop_taken == 2'd2) ||
        ((pop_taken == 2'd1) && (pop_head_bank_i == BANK_SEL));
    assign link_re[bank] = pop_bank[bank] || refill_link_read[bank];

    // A cell linked behind a head popped in the same cycle is written while the
    // head's entry is read, so catch the written value for the head advance.
    assign bypass_valid_d[bank] = pop_bank[bank] && link_we_q[bank] &&
        (link_tail == pop_addr_o[bank]);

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
          bypass_addr_q[bank]  <= link_addr_q;
          bypass_stamp_q[bank] <= link_stamp;
        end
      end
    end

    assign next_head[bank] = bypass_valid_q[bank] ? bypass_addr_q[bank] :
        link_rdata[bank][LINK_W-1:AGE_W];
    assign next_stamp[bank] = bypass_valid_q[bank] ? bypass_stamp_q[bank] :
        link_rdata[bank][AGE_W-1:0];

    // Skip the advance when the pop emptied the sublist. A cell linked into an
    // empty sublist loads the head itself.
    assign advance_apply[bank] = advance_q[bank] && sublist_busy(
        linked_q[advance_queue_q], head_bank_q[advance_queue_q], BANK_SEL
    );

    // A bypassed read and a pop that empties its sublist leave the word unused
    assign link_used[bank] = (advance_apply[bank] && !bypass_valid_q[bank]) ||
        refill_link_used[bank];

    emb_rf_1r1w #(
        .WORDS(BANK_CELLS),
        .WIDTH(LINK_CODE_W)
    ) u_link (
        .clk_i  (clk_i),
        .we_i   (link_we_q[bank]),
        .waddr_i(link_tail),
        .wdata_i(link_wcode_q),
        .re_i   (link_re[bank]),
        .raddr_i(pop_addr_o[bank]),
        .rdata_o(link_rcode[bank])
    );

    assign check_addr[bank] = ECC_ADDR_W'(link_raddr_q[bank]);

    logic corrected;
    logic uncorrectable;
    logic [secded_check_bits(LINK_W)-1:0] syndrome;

    emb_secded_dec #(
        .DATA_W(LINK_W),
        .ECC_EN(ECC_EN)
    ) u_dec (
        .code_i         (link_rcode[bank]),
        .data_o         (link_rdata[bank]),
        .syndrome_o     (syndrome),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    assign check_syndrome[bank] = ECC_SYNDROME_W'(syndrome);

    assign check_corrected[bank] = link_used[bank] && corrected;
    assign check_uncorrectable[bank] = link_used[bank] && uncorrectable;
  end

  // Encode link entries and rows on their way into the registers in front of the
  // RAMs. The link entry's stamp is the slot of the last row's write, which is the
  // slot of the link cycle, because rows are written in even cycles.
  emb_secded_enc #(
      .DATA_W(LINK_W),
      .ECC_EN(ECC_EN)
  ) u_link_enc (
      .data_i({row_addr_i, slot_i[AGE_W-1:0]}),
      .code_o(link_wcode_next)
  );

  emb_secded_enc #(
      .DATA_W(ROW_W),
      .ECC_EN(ECC_EN)
  ) u_row_enc (
      .data_i(row_data_next_i),
      .code_o(row_code_next)
  );

  always_ff @(posedge clk_i) begin
    if (row_load_i) begin
      row_code_q <= row_code_next;
    end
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
      head_stamp_q.valid <= stamp_due_q && !flush_reset;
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
    head_stamp_o.valid = head_stamp_q.valid && !flush_o;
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

      alloc_hit = alloc_take && (alloc_queue == QUEUE_W'(queue));
      release_hit = release_i && (release_queue == QUEUE_W'(queue));
      link_hit = link_apply && (link_queue == QUEUE_W'(queue));
      pop_hit = pop_valid && (pop_queue == QUEUE_W'(queue));
      advance_hit = (advance_queue_q == QUEUE_W'(queue));

      // Next bank and pending count
      if (alloc_hit) begin
        next_bank_d[queue] = !alloc_bank;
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
        head_bank_d[queue] = link_bank_q;
      end

      // Sublist heads, their stamps and tails
      if (link_hit) begin
        tail_d[queue][link_bank_q] = link_addr_q;
        if (link_to_head) begin
          head_d[queue][link_bank_q] = link_addr_q;
          sublist_stamp_d[queue][link_bank_q] = link_stamp;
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
    end else if (flush_reset) begin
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

  // Multicast window, with the fanout RAMs kept here beside the other memories
  if (MCAST_EN) begin : g_mcast
    localparam int unsigned FANOUT_CHECK_W = secded_check_bits(NUM_PORTS);

    logic [NUM_BANKS-1:0] fanout_we;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_waddr;
    logic [FANOUT_CODE_W-1:0] fanout_wcode;
    logic [NUM_BANKS-1:0] fanout_re;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_raddr;
    logic [NUM_BANKS-1:0][FANOUT_CODE_W-1:0] fanout_rcode;
    logic [NUM_BANKS-1:0][CELL_W-1:0] link_next;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_check_addr;
    logic [NUM_BANKS-1:0][FANOUT_CHECK_W-1:0] fanout_check_syndrome;

    emb_voq_mcast_window #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .ECC_EN   (ECC_EN)
    ) u_window (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .odd_cycle_i          (phase_i[0]),
        .alloc_i              (alloc_take && alloc_mcast_i),
        .alloc_bank_i         (alloc_bank),
        .alloc_addr_i         (alloc_addr_o),
        .alloc_dest_i         (alloc_dest_i),
        .last_row_i           (row_valid_i && row_last_i && row_mcast_i),
        .last_row_bank_i      (row_bank_i),
        .last_row_addr_i      (row_addr_i),
        .last_row_next_i      (row_write_next && (row_index_next_i == LAST_ROW) && row_mcast_i),
        .last_row_next_bank_i (row_bank_next),
        .last_row_next_addr_i (row_addr_next),
        .link_i               (link_apply && link_mcast_q),
        .link_bank_i          (link_bank_q),
        .link_cls_i           (link_cls_q),
        .pop_i                (pop_mcast),
        .pop_last_i           (pop_last_i),
        .pop_cls_i            (pop_cls_i),
        .pop_count_i          (pop_count_i),
        .pop_head_bank_i      (pop_head_bank_i),
        .linked_i             (linked_q[NUM_QUEUES+:NUM_CLASSES]),
        .refill_link_read_o   (refill_link_read),
        .refill_link_used_o   (refill_link_used),
        .link_next_i          (link_next),
        .fanout_we_o          (fanout_we),
        .fanout_waddr_o       (fanout_waddr),
        .fanout_wcode_o       (fanout_wcode),
        .fanout_re_o          (fanout_re),
        .fanout_raddr_o       (fanout_raddr),
        .fanout_rcode_i       (fanout_rcode),
        .flush_reset_i        (flush_reset),
        .window_o             (mcast_window_o),
        .check_corrected_o    (check_corrected[2*NUM_BANKS+:NUM_BANKS]),
        .check_uncorrectable_o(check_uncorrectable[2*NUM_BANKS+:NUM_BANKS]),
        .check_addr_o         (fanout_check_addr),
        .check_syndrome_o     (fanout_check_syndrome)
    );

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign link_next[bank] = link_rdata[bank][LINK_W-1:AGE_W];
      assign check_addr[2*NUM_BANKS+bank] = ECC_ADDR_W'(fanout_check_addr[bank]);
      assign check_syndrome[2*NUM_BANKS+bank] = ECC_SYNDROME_W'(fanout_check_syndrome[bank]);

      emb_rf_1r1w #(
          .WORDS(BANK_CELLS),
          .WIDTH(FANOUT_CODE_W)
      ) u_fanout (
          .clk_i  (clk_i),
          .we_i   (fanout_we[bank]),
          .waddr_i(fanout_waddr[bank]),
          .wdata_i(fanout_wcode),
          .re_i   (fanout_re[bank]),
          .raddr_i(fanout_raddr[bank]),
          .rdata_o(fanout_rcode[bank])
      );
    end
  end else begin : g_no_mcast
    // Multicast inputs stay low in a build without multicast
    logic unused_mcast;

    assign unused_mcast = ^{alloc_mcast_i, alloc_dest_i, release_mcast_i, row_mcast_i,
                            pop_mcast_i, pop_last_i};
    assign refill_link_read = '0;
    assign refill_link_used = '0;
    assign mcast_window_o = '0;
    assign check_corrected[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_uncorrectable[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_addr[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_syndrome[2*NUM_BANKS+:NUM_BANKS] = '0;

    `EMB_ASSERT(a_no_mcast, !alloc_req_i || !alloc_mcast_i)
  end

  if (NUM_PORTS < MAX_PORTS) begin : g_dest_unused
    // Destination bits beyond the built ports are always zero
    logic unused_dest;

    assign unused_dest = ^alloc_dest_i[MAX_PORTS-1:NUM_PORTS];
  end

  // Rows of the next cycle. A row that waits for this cycle's allocation goes to
  // the allocated cell, which the ingress port's cell register takes at the same edge.
  assign row_write_next = row_valid_next_i || (row_alloc_next_i && alloc_take);
  assign row_bank_next  = alloc_take ? alloc_bank : row_bank_i;
  assign row_addr_next  = alloc_take ? alloc_addr_o : row_addr_i;

  // Cell banks and free lists
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam bit BANK_SEL = (bank != 0);

    assign row_we[bank] = row_valid_i && (row_bank_i == BANK_SEL);
    assign bank_take[bank] = alloc_take && (alloc_bank == BANK_SEL);
    assign bank_release[bank] = release_i && (release_bank_i == BANK_SEL);
    assign read_free[bank] = rd_valid_i[bank] && rd_last_i[bank];

    // Drive every bank pin from a register loaded a cycle ahead. A read's cell
    // and row are held from its pop on, so they need no next state.
    logic              bank_we_next;
    logic              bank_en_q;
    logic              bank_we_q;
    logic [WORD_W-1:0] bank_addr_q;

    assign bank_we_next = row_write_next && (row_bank_next == BANK_SEL);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_en_q <= 1'b0;
        bank_we_q <= 1'b0;
      end else begin
        bank_en_q <= bank_we_next || rd_valid_next_i[bank];
        bank_we_q <= bank_we_next;
      end
    end

    always_ff @(posedge clk_i) begin
      bank_addr_q <= bank_we_next ? {row_addr_next, row_index_next_i} :
          {rd_addr_i[bank], rd_index_i[bank]};
    end

    emb_sram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(ROW_CODE_W)
    ) u_cells (
        .clk_i  (clk_i),
        .en_i   (bank_en_q),
        .we_i   (bank_we_q),
        .addr_i (bank_addr_q),
        .wdata_i(row_code_q),
        .rdata_o(rd_data_o[bank])
    );

    // The bank pins are what the row and the read of this cycle ask for
    `EMB_ASSERT(a_bank_en_ahead, bank_en_q == (row_we[bank] || rd_valid_i[bank]))
    `EMB_ASSERT(a_bank_we_ahead, bank_we_q == row_we[bank])
    `EMB_ASSERT(a_bank_addr_ahead,
                bank_en_q |-> bank_addr_q == (row_we[bank] ? {row_addr_i, row_index_i} :
                                              {rd_addr_i[bank], rd_index_i[bank]}))

    emb_voq_free_list #(
        .BANK_CELLS(BANK_CELLS),
        .ECC_EN    (ECC_EN)
    ) u_free (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .free_count_o         (free_count[bank]),
        .offer_addr_o         (offer_addr[bank]),
        .take_i               (bank_take[bank]),
        .release_i            (bank_release[bank]),
        .release_addr_i       (release_addr_i),
        .read_free_i          (read_free[bank]),
        .read_free_addr_i     (rd_addr_i[bank]),
        .flush_reset_i        (flush_reset),
        .check_corrected_o    (check_corrected[NUM_BANKS+bank]),
        .check_uncorrectable_o(check_uncorrectable[NUM_BANKS+bank]),
        .check_addr_o         (free_check_addr[bank]),
        .check_syndrome_o     (free_check_syndrome[bank])
    );

    assign check_addr[NUM_BANKS+bank] = ECC_ADDR_W'(free_check_addr[bank]);
    assign check_syndrome[NUM_BANKS+bank] = ECC_SYNDROME_W'(free_check_syndrome[bank]);

    `EMB_ASSERT(a_bank_one_access, !(row_we[bank] && rd_valid_i[bank]))
  end

  // Class occupancy and pause
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      logic added;
      logic [1:0] removed;

      added = alloc_take && (alloc_cls_i == CLASS_W'(cls));
      removed = 2'(release_i && (release_cls_i == CLASS_W'(cls))) +
          2'(read_free[0] && (rd_cls_i[0] == CLASS_W'(cls))) +
          2'(read_free[1] && (rd_cls_i[1] == CLASS_W'(cls)));
      occ_d[cls] = occ_q[cls] + OCC_W'(added) - OCC_W'(removed);
      occ_fault[cls] = (32'(occ_q[cls]) + 32'(added) < 32'(removed));

      if (occ_q[cls] >= cfg_i.xoff_level) begin
        xoff_d[cls] = 1'b1;
      end else if (occ_q[cls] < cfg_i.xon_level) begin
        xoff_d[cls] = 1'b0;
      end else begin
        xoff_d[cls] = xoff_q[cls];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q  <= '0;
      xoff_q <= '0;
    end else begin
      occ_q  <= flush_reset ? '0 : occ_d;
      xoff_q <= xoff_d;
    end
  end

  assign ingress_xoff_o = xoff_q;

  // Queue memory report and flush sequence
  emb_voq_flush #(
      .ECC_EN(ECC_EN)
  ) u_flush (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .check_corrected_i    (check_corrected),
      .check_uncorrectable_i(check_uncorrectable),
      .check_addr_i         (check_addr),
      .check_syndrome_i     (check_syndrome),
      .queue_report_o       (queue_report_o),
      .flush_o              (flush_o),
      .flush_start_o        (flush_start_o),
      .flush_reset_o        (flush_reset),
      .flush_next_o         (flush_next)
  );

  // Cells held at the reset are counted as flush drops
  assign flush_count_o = '{valid: flush_reset, count: occ_q};

  // Scheduling fields of the configuration and the upper slot bits are not used here
  logic unused_cfg;
  assign unused_cfg = ^{
          cfg_i.thresh_count,
          cfg_i.thresh,
          cfg_i.band_cap,
          cfg_i.total_cap,
          cfg_i.credit_reserve,
          cfg_i.age_limit,
          cfg_i.strict,
          cfg_i.quantum,
          cfg_i.plane_fence,
          cfg_i.weight,
          cfg_i.wait_thresh,
          slot_i[SLOT_W-1:AGE_W]
      };

  // Timing contract
  `EMB_ASSERT(a_row_even_cycle, row_valid_i |-> !phase_i[0])
  `EMB_ASSERT(a_read_odd_cycle, (rd_valid_i != '0) |-> phase_i[0])
  `EMB_ASSERT(a_pop_phase, pop_valid_i |-> phase_i == PHASE_W'(1'b1))
  `EMB_ASSERT(a_pop_count, pop_valid_i |-> (pop_count_i == 2'd1) || (pop_count_i == 2'd2))
  `EMB_ASSERT(a_alloc_output, alloc_req_i |-> 32'(alloc_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_release_output, release_i |-> 32'(release_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_row_output, (row_valid_i && row_last_i) |-> 32'(row_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_pop_output, pop_valid_i |-> 32'(pop_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_alloc_release_apart, !(alloc_req_i && release_i && (alloc_queue == release_queue)))

  // Queue invariants
  `EMB_ASSERT(a_pop_head_bank, pop_valid |-> pop_head_bank_i == head_bank_q[pop_queue])
  `EMB_ASSERT(a_pop_not_empty, linked_fault == '0)
  `EMB_ASSERT(a_pending_in_range, pending_fault == '0)
  `EMB_ASSERT(a_occ_no_underflow, occ_fault == '0)
  `EMB_ASSERT(a_link_after_alloc, link_apply |-> pending_q[link_queue] != '0)
  `EMB_ASSERT(a_link_ahead_head,
              link_apply |-> link_to_head == !sublist_busy(
                  linked_q[link_queue], head_bank_q[link_queue], link_bank_q
              ))
  `EMB_ASSERT(a_link_ahead_tail, link_apply |-> link_tail == tail_q[link_queue][link_bank_q])
  `EMB_ASSERT(a_stamp_one_per_slot, stamp_due_q |-> !pop_valid_i)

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
      link_apply && (linked_q[link_queue] != '0) |-> link_bank_q == (head_bank_q[link_queue] ^ linked_q[link_queue][0]))
  `EMB_ASSERT(a_next_bank_alternates, next_bank_fault == '0)

  // Flush handshakes. A release in D belongs to a cell that ended before D,
  // and rows of such a cell are written by D+1.
  `EMB_ASSERT(a_flush_no_alloc, alloc_req_i |-> !flush_o)
  `EMB_ASSERT(a_flush_no_enq, enq_o.valid |-> !flush_o)
  `EMB_ASSERT(a_flush_no_stamp, head_stamp_o.valid |-> !flush_o)
  `EMB_ASSERT(a_flush_release_first, release_i |-> !flush_o || flush_start_o)
  `EMB_ASSERT(a_flush_rows_early, row_valid_i |-> !flush_o || flush_start_o || $past(flush_start_o))
  `EMB_ASSERT(a_flush_no_late_read, (rd_valid_i != '0) |-> !flush_reset)
  `EMB_ASSERT(a_flush_count_once, flush_count_o.valid |=> !flush_o)

`ifndef SYNTHESIS
  // Check the code registers against the link entry and the row that the RAMs
  // take. The row is kept here as the ingress port's row register held it.
  logic [ROW_W-1:0] row_data_q;
  logic [LINK_CODE_W-1:0] link_wcode;
  logic [ROW_CODE_W-1:0] row_code;

  always_ff @(posedge clk_i) begin
    if (row_load_i) begin
      row_data_q <= row_data_next_i;
    end
  end

  emb_secded_enc #(
      .DATA_W(LINK_W),
      .ECC_EN(ECC_EN)
  ) u_check_link_enc (
      .data_i({link_addr_q, link_stamp}),
      .code_o(link_wcode)
  );

  emb_secded_enc #(
      .DATA_W(ROW_W),
      .ECC_EN(ECC_EN)
  ) u_check_row_enc (
      .data_i(row_data_q),
      .code_o(row_code)
  );

  `EMB_ASSERT(
      a_link_we_ahead,
      link_we_q == ({NUM_BANKS{link_apply && !link_to_head}} & NUM_BANKS'(1 << link_bank_q)))
  `EMB_ASSERT(a_link_code_ahead, (link_we_q != '0) |-> link_wcode_q == link_wcode)
  `EMB_ASSERT(a_row_code_ahead, (row_we != '0) |-> row_code_q == row_code)

  // Cell ownership and per-bank conservation, simulation only
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0] owned_q;
  logic [NUM_BANKS-1:0][31:0] linked_cells_q;
  logic [NUM_BANKS-1:0][31:0] pending_cells_q;
  logic [NUM_BANKS-1:0][31:0] moving_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      linked_cells_q <= '0;
      pending_cells_q <= '0;
      moving_cells_q <= '0;
    end else if (flush_reset) begin
      owned_q <= '0;
      linked_cells_q <= '0;
      pending_cells_q <= '0;
      moving_cells_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        logic link_here;

        link_here = link_apply && (link_bank_q == 1'(bank));
        pending_cells_q[bank] <= pending_cells_q[bank] + 32'(bank_take[bank]) -
            32'(bank_release[bank]) - 32'(link_here);
        linked_cells_q[bank] <= linked_cells_q[bank] + 32'(link_here) - 32'(pop_bank[bank]);
        moving_cells_q[bank] <= moving_cells_q[bank] + 32'(pop_bank[bank]) - 32'(read_free[bank]);
        if (bank_release[bank]) begin
          owned_q[bank][release_addr_i] <= 1'b0;
        end
        if (read_free[bank]) begin
          owned_q[bank][rd_addr_i[bank]] <= 1'b0;
        end
        if (bank_take[bank]) begin
          owned_q[bank][alloc_addr_o] <= 1'b1;
        end
      end
    end
  end

  // Cell reads in progress, from row 0 to row 3
  logic [NUM_BANKS-1:0] reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (rd_valid_i[bank]) begin
          reading_q[bank] <= (rd_index_i[bank] != ROW_IDX_W'(ROWS_PER_CELL - 1));
        end
      end
    end
  end

  // The flush counts the cells held only once every started read has ended
  `EMB_ASSERT(a_flush_count_after_reads, flush_count_o.valid |-> (reading_q == '0))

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

  // Number each queue's cells at allocation. A pop must take the oldest
  // numbers in order, the head bank's cell first.
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0][15:0] order_q;
  logic [TOTAL_QUEUES-1:0][15:0] alloc_order_q;
  logic [TOTAL_QUEUES-1:0][15:0] pop_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_order_q <= '0;
      pop_order_q   <= '0;
    end else if (flush_reset) begin
      alloc_order_q <= '0;
      pop_order_q   <= '0;
    end else begin
      if (alloc_take) begin
        order_q[alloc_bank][alloc_addr_o] <= alloc_order_q[alloc_queue];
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
                32'(free_count[bank]) + queued_cells[bank] + pending_cells_q[bank] +
                moving_cells_q[bank] == BANK_CELLS)
    `EMB_ASSERT(a_conservation,
                32'(free_count[bank]) + linked_cells_q[bank] + pending_cells_q[bank] +
                moving_cells_q[bank] == BANK_CELLS)
    `EMB_ASSERT(a_no_double_alloc, bank_take[bank] |-> !owned_q[bank][alloc_addr_o])
    `EMB_ASSERT(a_release_owned, bank_release[bank] |-> owned_q[bank][release_addr_i])
    `EMB_ASSERT(a_read_owned, rd_valid_i[bank] |-> owned_q[bank][rd_addr_i[bank]])
    `EMB_ASSERT(a_row_owned, row_we[bank] |-> owned_q[bank][row_addr_i])
    `EMB_ASSERT(a_one_free_per_cell,
                !(bank_release[bank] && read_free[bank] && (release_addr_i == rd_addr_i[bank])))
  end
`endif

endmodule
