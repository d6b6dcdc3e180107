// Input buffer proof harness

module emb_voq_formal
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned VOQ_CELLS = 8,
    parameter bit MCAST_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    parameter bit ORDER = 1'b0,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned COUNT_W = 10,
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SLOT_W-1:0] slot_i,
    input cfg_t cfg_i,

    // Choices of the ingress port
    input logic                 alloc_i,
    input logic                 alloc_mcast_i,
    input logic [MAX_PORTS-1:0] alloc_dest_i,
    input logic [   PORT_W-1:0] alloc_output_i,
    input logic [  CLASS_W-1:0] alloc_cls_i,
    input logic                 complete_i,
    input logic                 abort_i,
    input logic [    ROW_W-1:0] row_data_i,

    // Choices of the issue step
    input logic [ PORT_W-1:0] match_output_i,
    input logic               pop_i,
    input logic               pop_mcast_i,
    input logic               pop_last_i,
    input logic [ PORT_W-1:0] pop_output_i,
    input logic [CLASS_W-1:0] pop_cls_i,
    input logic [        1:0] pop_count_i,

    // Solver's choice of the two tracked cells
    input logic tag_first_i,
    input logic tag_second_i
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned TOTAL_QUEUES = NUM_QUEUES + (MCAST_EN ? NUM_CLASSES : 0);
  localparam int unsigned QUEUE_W = $clog2(TOTAL_QUEUES);
  localparam int unsigned OUTPUT_W = $clog2(NUM_PORTS);
  localparam int unsigned LINKED_W = $clog2(VOQ_CELLS + 1);
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned FLUSH_STEP_W = $clog2(FLUSH_CYCLES);

  // Queue of a held cell
  function automatic logic [QUEUE_W-1:0] queue_of(input logic mcast,
                                                  input logic [PORT_W-1:0] output_port,
                                                  input logic [CLASS_W-1:0] cls);
    if (MCAST_EN && mcast) begin
      return QUEUE_W'(NUM_QUEUES + 32'(cls));
    end
    return QUEUE_W'({output_port[OUTPUT_W-1:0], cls});
  endfunction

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

  // Slot timer: cycle 0 is phase 0
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Unit under proof and its ports
  logic alloc_req;
  logic alloc_ok;
  logic alloc_bank;
  logic [CELL_W-1:0] alloc_addr;
  logic release_valid;
  logic row_valid;
  logic pop_valid;
  logic [NUM_BANKS-1:0][CELL_W-1:0] pop_addr;
  logic [NUM_BANKS-1:0] rd_valid;
  logic [NUM_BANKS-1:0][CELL_W-1:0] rd_addr;
  logic [NUM_BANKS-1:0][ROW_IDX_W-1:0] rd_index;
  logic [NUM_BANKS-1:0] rd_last;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] rd_cls;
  logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data;
  enq_notice_t enq;
  head_stamp_t head_stamp;
  mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window;
  logic [NUM_CLASSES-1:0] ingress_xoff;
  ecc_report_t queue_report;
  logic flush;
  logic flush_start;
  flush_count_t flush_count;

  // Cell in reception and cell whose last row waits for an even cycle
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [CELL_W-1:0]  addr;
    logic               mcast;
    logic [PORT_W-1:0]  output_port;
    logic [CLASS_W-1:0] cls;
  } held_t;

  held_t receive_q;
  held_t last_row_q;
  logic alloc_recent_q;
  logic release_recent_q;

  // Admission is asked for one header at a time, never in a flush or with a
  // cell still in reception (Ingress, header checks and admission)
  assign alloc_req = alloc_i && !receive_q.valid && !alloc_recent_q && !flush && !abort_i &&
      !release_recent_q;

  // A multicast bitmap names built ports and at least one (header checks)
  always_comb begin
    if (alloc_req && alloc_mcast_i) begin
      assume (alloc_dest_i != '0);
      assume ((alloc_dest_i >> NUM_PORTS) == '0);
    end
    if (alloc_req && !alloc_mcast_i) begin
      assume (32'(alloc_output_i) < NUM_PORTS);
    end
    if (!MCAST_EN) begin
      assume (!alloc_mcast_i);
    end
  end

  // A framing error releases the cell in reception, one cycle after its
  // terminating beat and before the next allocation (framing)
  assign release_valid = abort_i && receive_q.valid && !alloc_recent_q && (!flush || flush_start);

  // The last row is written in the first even cycle after beat 7, at least
  // seven cycles after the header (enqueue)
  logic [2:0] receive_age_q;
  logic complete;

  assign complete = complete_i && receive_q.valid && !release_valid && !last_row_q.valid &&
      (receive_age_q == 3'd6) && !flush;
  assign row_valid = last_row_q.valid && !phase_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receive_q <= '0;
      last_row_q <= '0;
      receive_age_q <= '0;
      alloc_recent_q <= 1'b0;
      release_recent_q <= 1'b0;
    end else begin
      alloc_recent_q <= alloc_req;
      release_recent_q <= release_valid;
      if (receive_q.valid && (receive_age_q != 3'd6)) begin
        receive_age_q <= receive_age_q + 3'd1;
      end
      if (alloc_req && alloc_ok) begin
        receive_q <= '{
            valid: 1'b1,
            bank: alloc_bank,
            addr: alloc_addr,
            mcast: MCAST_EN && alloc_mcast_i,
            output_port: alloc_output_i,
            cls: alloc_cls_i
        };
        receive_age_q <= '0;
      end else if (release_valid || complete) begin
        receive_q.valid <= 1'b0;
      end
      if (complete) begin
        last_row_q <= receive_q;
      end else if (row_valid) begin
        last_row_q.valid <= 1'b0;
      end

      // A flush cancels the cell in reception and a last row not written in D
      if (flush && !(flush_start && release_valid)) begin
        receive_q.valid <= 1'b0;
      end
      if (flush && !row_valid) begin
        last_row_q.valid <= 1'b0;
      end
    end
  end

  // Pops come in phase 1 of a slot and never take more cells than the
  // committed count of their queue (issue step, transfer)
  logic [QUEUE_W-1:0] pop_queue;
  logic pop_unicast;
  logic pop_head_bank;
  logic [TOTAL_QUEUES-1:0][LINKED_W-1:0] committed_q;
  logic [TOTAL_QUEUES-1:0] committed_head_q;

  // The engine names a unicast pop's output in the cycle before it
  logic [PORT_W-1:0] match_output_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_output_q <= '0;
    end else begin
      match_output_q <= match_output_i;
    end
  end

  assign pop_valid = pop_i && (phase_q == PHASE_W'(1));
  assign pop_queue = (MCAST_EN && pop_mcast_i) ? QUEUE_W'(NUM_QUEUES + 32'(pop_cls_i)) :
      QUEUE_W'({pop_output_i[OUTPUT_W-1:0], pop_cls_i});
  assign pop_unicast = !(MCAST_EN && pop_mcast_i);

  always_comb begin
    if (pop_valid) begin
      assume ((pop_count_i == 2'd1) || (pop_count_i == 2'd2));
      assume (LINKED_W'(pop_count_i) <= committed_q[pop_queue]);
      if (pop_unicast) begin
        assume (32'(pop_output_i) < NUM_PORTS);
        assume (pop_output_i == match_output_q);
      end else begin
        assume (pop_count_i == 2'd1);
      end
    end
    if (!MCAST_EN) begin
      assume (!pop_mcast_i);
    end
  end

  // Each transfer carries the committed head bank
  assign pop_head_bank = committed_head_q[pop_queue];

  // Reads of each popped bank in y+3 to y+9, unless a flush in y+1 or y+2
  // cancels the transfer (transfer, input flush)
  logic [NUM_BANKS-1:0] popped;
  logic [NUM_BANKS-1:0] removed;
  logic [NUM_BANKS-1:0] read_q;
  logic [NUM_BANKS-1:0] read_wait_q;
  logic [NUM_BANKS-1:0] read_last_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] read_addr_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] read_cls_q;
  logic [NUM_BANKS-1:0][ROW_IDX_W-1:0] read_row_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read
    assign popped[bank] = pop_valid && !flush &&
        ((pop_unicast && (pop_count_i == 2'd2)) || (pop_head_bank == 1'(bank)));
    assign removed[bank] = popped[bank] && (pop_unicast || pop_last_i);
    assign rd_valid[bank] = read_q[bank] && !read_wait_q[bank] && phase_q[0];
    assign rd_addr[bank] = read_addr_q[bank];
    assign rd_index[bank] = read_row_q[bank];
    assign rd_last[bank] = rd_valid[bank] && read_last_q[bank] &&
        (read_row_q[bank] == ROW_IDX_W'(ROWS_PER_CELL - 1));
    assign rd_cls[bank] = read_cls_q[bank];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q[bank] <= 1'b0;
        read_wait_q[bank] <= 1'b0;
        read_last_q[bank] <= 1'b0;
        read_addr_q[bank] <= '0;
        read_cls_q[bank] <= '0;
        read_row_q[bank] <= '0;
      end else begin
        if (rd_valid[bank]) begin
          read_row_q[bank] <= read_row_q[bank] + 1'b1;
          if (read_row_q[bank] == ROW_IDX_W'(ROWS_PER_CELL - 1)) begin
            read_q[bank] <= 1'b0;
          end
        end
        if (read_wait_q[bank]) begin
          read_wait_q[bank] <= 1'b0;
          if (flush) begin
            read_q[bank] <= 1'b0;
          end
        end
        if (popped[bank]) begin
          read_q[bank] <= 1'b1;
          read_wait_q[bank] <= 1'b1;
          read_last_q[bank] <= pop_unicast || pop_last_i;
          read_addr_q[bank] <= pop_addr[bank];
          read_cls_q[bank] <= pop_cls_i;
          read_row_q[bank] <= '0;
        end
      end
    end
  end

  // Rows and reads of the next cycle, as the ingress port and the dequeue
  // sequencer send them. A harness row never waits for an allocation.
  logic row_valid_next;
  logic [NUM_BANKS-1:0] rd_valid_next;

  assign row_valid_next = phase_q[0] && (complete || (last_row_q.valid && !flush));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_next
    assign rd_valid_next[bank] = !phase_q[0] && read_q[bank] && !(read_wait_q[bank] && flush);
  end

  emb_voq_buffer #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS),
      .MCAST_EN (MCAST_EN),
      .ECC_EN   (ECC_EN)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_q),
      .slot_i          (slot_i),
      .cfg_i           (cfg_i),
      .alloc_req_i     (alloc_req),
      .alloc_mcast_i   (MCAST_EN && alloc_mcast_i),
      .alloc_dest_i    (alloc_dest_i),
      .alloc_output_i  (alloc_mcast_i ? '0 : alloc_output_i),
      .alloc_cls_i     (alloc_cls_i),
      .alloc_ok_o      (alloc_ok),
      .alloc_bank_o    (alloc_bank),
      .alloc_addr_o    (alloc_addr),
      .release_i       (release_valid),
      .release_mcast_i (receive_q.mcast),
      .release_bank_i  (receive_q.bank),
      .release_addr_i  (receive_q.addr),
      .release_output_i(receive_q.output_port),
      .release_cls_i   (receive_q.cls),
      .row_valid_i     (row_valid),
      .row_bank_i      (last_row_q.bank),
      .row_addr_i      (last_row_q.addr),
      .row_index_i     (ROW_IDX_W'(ROWS_PER_CELL - 1)),
      .row_last_i      (1'b1),
      .row_mcast_i     (last_row_q.mcast),
      .row_output_i    (last_row_q.output_port),
      .row_cls_i       (last_row_q.cls),
      .row_valid_next_i(row_valid_next),
      .row_alloc_next_i(1'b0),
      .row_index_next_i(ROW_IDX_W'(ROWS_PER_CELL - 1)),
      .row_load_i      (complete),
      .row_data_next_i (row_data_i),
      .enq_o           (enq),
      .head_stamp_o    (head_stamp),
      .mcast_window_o  (mcast_window),
      .match_output_i  (match_output_i),
      .pop_valid_i     (pop_valid),
      .pop_mcast_i     (MCAST_EN && pop_mcast_i),
      .pop_last_i      (pop_last_i),
      .pop_output_i    (pop_unicast ? pop_output_i : '0),
      .pop_cls_i       (pop_cls_i),
      .pop_count_i     (pop_count_i),
      .pop_head_bank_i (pop_head_bank),
      .pop_addr_o      (pop_addr),
      .rd_valid_i      (rd_valid),
      .rd_valid_next_i (rd_valid_next),
      .rd_addr_i       (rd_addr),
      .rd_index_i      (rd_index),
      .rd_last_i       (rd_last),
      .rd_cls_i        (rd_cls),
      .rd_data_o       (rd_data),
      .ingress_xoff_o  (ingress_xoff),
      .queue_report_o  (queue_report),
      .flush_o         (flush),
      .flush_start_o   (flush_start),
      .flush_count_o   (flush_count),
      .holds_unicast_o ()
  );

  // Committed count and head bank of each queue, kept from the enqueue
  // notices and the pops as the request builder keeps them. The head bank
  // loads the notice's bank when the count is 0 after a same-cycle pop, and
  // every flush cycle empties the queues (committed state, input flush).
  logic [TOTAL_QUEUES-1:0][LINKED_W-1:0] committed_d;
  logic [TOTAL_QUEUES-1:0] committed_head_d;
  logic [QUEUE_W-1:0] enq_queue;
  logic [1:0] pop_taken;

  assign enq_queue = queue_of(enq.mcast, enq.output_port, enq.cls);
  assign pop_taken = pop_unicast ? pop_count_i : {1'b0, pop_last_i};

  always_comb begin
    committed_d = committed_q;
    committed_head_d = committed_head_q;
    for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
      logic pop_hit;
      logic [LINKED_W-1:0] remaining;

      pop_hit = pop_valid && !flush && (pop_queue == QUEUE_W'(queue));
      remaining = committed_q[queue] - (pop_hit ? LINKED_W'(pop_taken) : '0);
      committed_d[queue] = remaining + LINKED_W'(enq.valid && (enq_queue == QUEUE_W'(queue)));
      if (pop_hit && pop_taken[0]) begin
        committed_head_d[queue] = !committed_head_q[queue];
      end
      if (enq.valid && (enq_queue == QUEUE_W'(queue)) && (remaining == '0)) begin
        committed_head_d[queue] = enq.bank;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      committed_head_q <= '0;
    end else if (flush) begin
      committed_q <= '0;
    end else begin
      committed_q <= committed_d;
      committed_head_q <= committed_head_d;
    end
  end

  // The queues hold what the committed state says, outside a flush
  logic committed_head_ok;

  always_comb begin
    committed_head_ok = 1'b1;
    for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
      if ((u_dut.u_queues.linked_q[queue] != '0) &&
          (committed_head_q[queue] != u_dut.u_queues.head_bank_q[queue])) begin
        committed_head_ok = 1'b0;
      end
    end
  end

  a_committed_count: assert property (@(posedge clk_i) !rst_ni || flush ||
      (committed_q == u_dut.u_queues.linked_q));
  a_committed_head: assert property (@(posedge clk_i) !rst_ni || flush || committed_head_ok);

  // Cells per bank outside the queues and the free list: held by the
  // ingress side, in the link stage, popped and not yet freed, and cancelled
  // by a flush until its reset
  logic [NUM_BANKS-1:0][COUNT_W-1:0] held;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] link_stage;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] moving_q;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] cancelled_q;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] queued;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] free_parts;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] free_count;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_count
    logic link_here;
    logic link_lost;
    logic receive_lost;
    logic last_row_lost;

    assign held[bank] = COUNT_W'(receive_q.valid && (receive_q.bank == 1'(bank))) +
        COUNT_W'(last_row_q.valid && (last_row_q.bank == 1'(bank)));
    assign link_here = u_dut.u_link_step.link_valid_q &&
        (u_dut.u_link_step.link_bank_q == 1'(bank));
    assign link_stage[bank] = COUNT_W'(link_here);
    assign link_lost = link_here && flush;
    assign receive_lost = flush && receive_q.valid && (receive_q.bank == 1'(bank)) &&
        !(flush_start && release_valid);
    assign last_row_lost = flush && last_row_q.valid && (last_row_q.bank == 1'(bank)) && !row_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        moving_q[bank] <= '0;
        cancelled_q[bank] <= '0;
      end else if (u_dut.flush_reset) begin
        moving_q[bank] <= '0;
        cancelled_q[bank] <= '0;
      end else begin
        moving_q[bank] <= moving_q[bank] + COUNT_W'(removed[bank]) - COUNT_W'(rd_last[bank]);
        cancelled_q[bank] <= cancelled_q[bank] + COUNT_W'(link_lost) + COUNT_W'(receive_lost) +
            COUNT_W'(last_row_lost);
      end
    end

    // Queued cells of the bank from the queue descriptors: the head bank's
    // sublist holds the odd places of a queue, the other bank the even ones
    always_comb begin
      queued[bank] = '0;
      for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
        logic [LINKED_W-1:0] linked;
        linked = u_dut.u_queues.linked_q[queue];
        if (u_dut.u_queues.head_bank_q[queue] == 1'(bank)) begin
          queued[bank] = queued[bank] + COUNT_W'((32'(linked) + 1) / 2);
        end else begin
          queued[bank] = queued[bank] + COUNT_W'(32'(linked) / 2);
        end
      end
    end

    assign free_count[bank] = COUNT_W'(u_dut.free_count[bank]);
    assign free_parts[bank] = COUNT_W'(BANK_CELLS) -
        COUNT_W'(u_dut.u_banks.g_bank[bank].u_free.fill_q) +
        COUNT_W'(u_dut.u_banks.g_bank[bank].u_free.stored_q) +
        COUNT_W'(u_dut.u_banks.g_bank[bank].u_free.skid_valid_q);
  end

  if (!ORDER) begin : g_conservation
    // Conservation: free plus queued cells is the bank's capacity, counting
    // as queued every cell between allocation and free
    a_conservation_0: assert property (@(posedge clk_i) !rst_ni ||
        (free_count[0] + queued[0] + held[0] + link_stage[0] + moving_q[0] + cancelled_q[0] ==
         COUNT_W'(BANK_CELLS)));
    a_conservation_1: assert property (@(posedge clk_i) !rst_ni ||
        (free_count[1] + queued[1] + held[1] + link_stage[1] + moving_q[1] + cancelled_q[1] ==
         COUNT_W'(BANK_CELLS)));

    // The free list holds exactly the free count
    a_free_parts_0: assert property (@(posedge clk_i) !rst_ni || (free_parts[0] == free_count[0]));
    a_free_parts_1: assert property (@(posedge clk_i) !rst_ni || (free_parts[1] == free_count[1]));

    // Lemmas for the induction. Outside a flush, the cells allocated and not
    // yet linked (the link stage, the last row and the cell in reception,
    // oldest first) make each queue's pending count, continue the bank
    // alternation of its linked cells, and the next bank follows the youngest.
    logic pending_ok;

    always_comb begin
      pending_ok = 1'b1;
      for (int unsigned queue = 0; queue < TOTAL_QUEUES; queue++) begin
        logic [LINKED_W-1:0] linked;
        logic [PENDING_W-1:0] count;
        logic known;
        logic due;

        linked = u_dut.u_queues.linked_q[queue];
        known = (linked != '0);
        due = u_dut.u_queues.head_bank_q[queue] ^ linked[0];
        count = '0;
        if (u_dut.u_link_step.link_valid_q && (u_dut.u_queues.link_queue == QUEUE_W'(queue))) begin
          pending_ok = pending_ok && (!known || (u_dut.u_link_step.link_bank_q == due));
          known = 1'b1;
          due = !u_dut.u_link_step.link_bank_q;
          count = count + 1'b1;
        end
        if (last_row_q.valid &&
            (queue_of(last_row_q.mcast, last_row_q.output_port, last_row_q.cls) ==
             QUEUE_W'(queue))) begin
          pending_ok = pending_ok && (!known || (last_row_q.bank == due));
          known = 1'b1;
          due = !last_row_q.bank;
          count = count + 1'b1;
        end
        if (receive_q.valid &&
            (queue_of(receive_q.mcast, receive_q.output_port, receive_q.cls) ==
             QUEUE_W'(queue))) begin
          pending_ok = pending_ok && (!known || (receive_q.bank == due));
          known = 1'b1;
          due = !receive_q.bank;
          count = count + 1'b1;
        end
        pending_ok = pending_ok && (u_dut.u_queues.pending_q[queue] == count) &&
            (!known || (u_dut.u_queues.next_bank_q[queue] == due));
      end
    end

    a_pending: assert property (@(posedge clk_i) !rst_ni || flush || pending_ok);

    // A flush holds no cell in reception or in the last row after its first
    // cycle, and none in the link stage after its second
    logic [FLUSH_STEP_W-1:0] flush_step;

    assign flush_step = u_dut.u_flush.flush_step_q;

    a_flush_edge: assert property (@(posedge clk_i) !rst_ni || !flush_start ||
        ((flush_step == '0) && !u_dut.u_flush.flush_tail_q));
    a_flush_tail: assert property (@(posedge clk_i) !rst_ni || !u_dut.u_flush.flush_tail_q ||
        (flush_step == '0));
    a_flush_cells: assert property (@(posedge clk_i) !rst_ni || !flush || flush_start ||
        (!receive_q.valid && !last_row_q.valid));
    a_flush_link: assert property (@(posedge clk_i) !rst_ni || (flush_step < FLUSH_STEP_W'(2)) ||
        !u_dut.u_link_step.link_valid_q);
    a_flush_cancelled: assert property (@(posedge clk_i) !rst_ni ||
        ((flush && !flush_start) ?
             ((cancelled_q[0] <= COUNT_W'(2)) && (cancelled_q[1] <= COUNT_W'(2)) &&
              (cancelled_q[0] + cancelled_q[1] + COUNT_W'(u_dut.u_link_step.link_valid_q) <=
               COUNT_W'(2))) :
             ((cancelled_q[0] == '0) && (cancelled_q[1] == '0))));
    a_release_spaced: assert property (@(posedge clk_i) !rst_ni || !release_recent_q ||
        !receive_q.valid);
    a_link_odd: assert property (@(posedge clk_i) !rst_ni || !u_dut.u_link_step.link_valid_q ||
        (phase_q[0] && !last_row_q.valid));

    // Reads run in step with the slot and end before a flush resets the
    // input. A popped cell stays counted as moving until its last row is
    // read, or until the reset if a flush cancelled its read.
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lemma
      logic [FLUSH_STEP_W-1:0] flush_age;
      logic reading;

      assign flush_age = flush_start ? '0 : flush_step;
      assign reading = read_q[bank] && !read_wait_q[bank];

      a_read_wait: assert property (@(posedge clk_i) !rst_ni || !read_wait_q[bank] ||
          (read_q[bank] && (phase_q == PHASE_W'(2)) && (read_row_q[bank] == '0)));
      a_read_phase: assert property (@(posedge clk_i) !rst_ni || !reading ||
          (phase_q[2:1] == read_row_q[bank] + 2'd1));
      a_read_before_reset: assert property (@(posedge clk_i) !rst_ni || !reading || !flush ||
          (32'(flush_age) + 1 <= 32'(PHASE_W'(phase_q - PHASE_W'(2)))));
      a_moving: assert property (@(posedge clk_i) !rst_ni ||
          (flush ? ((moving_q[bank] <= COUNT_W'(1)) &&
                    (moving_q[bank] >= COUNT_W'(read_q[bank] && read_last_q[bank]))) :
                   (moving_q[bank] == COUNT_W'(read_q[bank] && read_last_q[bank]))));
      a_free_bounded: assert property (@(posedge clk_i) !rst_ni ||
          ((32'(u_dut.u_banks.g_bank[bank].u_free.fill_q) <= BANK_CELLS) &&
           (32'(u_dut.u_banks.g_bank[bank].u_free.stored_q) <= BANK_CELLS) &&
           (32'(u_dut.u_banks.g_bank[bank].u_free.free_q) <= BANK_CELLS)));
      a_skid_drains: assert property (@(posedge clk_i) !rst_ni ||
          !u_dut.u_banks.g_bank[bank].u_free.skid_valid_q || release_recent_q || !phase_q[0]);
    end

    // Reach a full bank, a freed cell and a flush under way
    c_bank_full: cover property (@(posedge clk_i) rst_ni && (free_count[0] == '0));
    c_cell_freed: cover property (@(posedge clk_i) rst_ni && (rd_last != '0));
    c_flush: cover property (@(posedge clk_i) rst_ni && flush && (queued[0] != '0));
  end

  // Two cells of one queue chosen by the solver, the first allocated ahead
  // of the second. Each is followed to its link, its turn at the head of the
  // queue and its free. A release or a flush retires both (counted drops).
  if (ORDER) begin : g_order
    typedef struct packed {
      logic                valid;
      logic                linked;
      logic                left;
      logic                freed;
      logic                bank;
      logic [CELL_W-1:0]   addr;
      logic [QUEUE_W-1:0]  queue;
      logic [LINKED_W-1:0] ahead;
    } track_t;

    track_t first_q;
    track_t second_q;
    track_t first_d;
    track_t second_d;
    logic tagged_q;
    logic take;
    logic [QUEUE_W-1:0] alloc_queue;
    logic [LINKED_W-1:0] leaving;
    logic [1:0] pop_due;
    logic first_turn;
    logic second_turn;
    logic first_head;
    logic second_head;

    assign take = alloc_req && alloc_ok;
    assign alloc_queue = queue_of(MCAST_EN && alloc_mcast_i, alloc_mcast_i ? '0 : alloc_output_i,
                                  alloc_cls_i);
    assign pop_due = pop_unicast ? pop_count_i : {1'b0, pop_last_i};
    assign leaving = (pop_valid && !flush) ? LINKED_W'(pop_due) : '0;

    // A tracked cell's turn comes when the pop takes more cells than are ahead of it
    assign first_turn = first_q.linked && !first_q.left && (pop_queue == first_q.queue) &&
        (first_q.ahead < leaving);
    assign second_turn = second_q.linked && !second_q.left && (pop_queue == second_q.queue) &&
        (second_q.ahead < leaving);
    assign first_head = (first_q.ahead == '0) ? pop_head_bank : !pop_head_bank;
    assign second_head = (second_q.ahead == '0) ? pop_head_bank : !pop_head_bank;

    function automatic track_t follow(input track_t track, input logic turn);
      track_t next;
      next = track;
      if (track.valid && !track.linked && u_dut.link_apply &&
          (u_dut.u_link_step.link_bank_q == track.bank) &&
          (u_dut.u_link_step.link_addr_q == track.addr)) begin
        next.linked = 1'b1;
        next.ahead = u_dut.u_queues.linked_q[track.queue] -
            ((pop_queue == track.queue) ? leaving : '0);
      end
      if (track.linked && !track.left && (pop_queue == track.queue)) begin
        if (turn) begin
          next.left = 1'b1;
        end else begin
          next.ahead = track.ahead - leaving;
        end
      end
      if (release_valid && !track.linked && (receive_q.bank == track.bank) &&
          (receive_q.addr == track.addr)) begin
        next.valid = 1'b0;
      end
      if (track.left && rd_last[track.bank] && (rd_addr[track.bank] == track.addr)) begin
        next.freed = 1'b1;
      end
      if (flush || !next.valid) begin
        next = '0;
      end
      return next;
    endfunction

    always_comb begin
      first_d = follow(first_q, first_turn);
      second_d = follow(second_q, second_turn);
      if (take && tag_first_i && !tagged_q) begin
        first_d = '{
            valid: 1'b1,
            linked: 1'b0,
            left: 1'b0,
            freed: 1'b0,
            bank: alloc_bank,
            addr: alloc_addr,
            queue: alloc_queue,
            ahead: '0
        };
      end else if (take && tag_second_i && first_q.valid && !second_q.valid &&
                   (alloc_queue == first_q.queue) && !flush) begin
        second_d = '{
            valid: 1'b1,
            linked: 1'b0,
            left: 1'b0,
            freed: 1'b0,
            bank: alloc_bank,
            addr: alloc_addr,
            queue: alloc_queue,
            ahead: '0
        };
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q <= '0;
        second_q <= '0;
        tagged_q <= 1'b0;
      end else begin
        first_q <= first_d;
        second_q <= second_d;
        tagged_q <= tagged_q || (take && tag_first_i);
      end
    end

    // Each tracked cell leaves in its turn, from the bank of its place, at
    // the address it was given, and only once
    a_first_in_turn: assert property (@(posedge clk_i) !rst_ni || !first_turn ||
        ((first_q.bank == first_head) && (pop_addr[first_q.bank] == first_q.addr)));
    a_second_in_turn: assert property (@(posedge clk_i) !rst_ni || !second_turn ||
        ((second_q.bank == second_head) && (pop_addr[second_q.bank] == second_q.addr)));
    a_first_once: assert property (@(posedge clk_i) !rst_ni || !first_q.left || first_q.freed ||
        !(popped[first_q.bank] && (pop_addr[first_q.bank] == first_q.addr)));
    a_second_once: assert property (@(posedge clk_i) !rst_ni || !second_q.left || second_q.freed ||
        !(popped[second_q.bank] && (pop_addr[second_q.bank] == second_q.addr)));

    // The second never leaves ahead of the first
    a_order: assert property (@(posedge clk_i) !rst_ni || !second_turn || first_q.left ||
        (first_turn && (first_q.ahead < second_q.ahead)) || !first_q.valid);

    // A linked cell that has not left is still counted in its queue
    a_first_kept: assert property (@(posedge clk_i) !rst_ni || !first_q.linked || first_q.left ||
        (u_dut.u_queues.linked_q[first_q.queue] > first_q.ahead));
    a_second_kept: assert property (@(posedge clk_i) !rst_ni || !second_q.linked ||
        second_q.left || (u_dut.u_queues.linked_q[second_q.queue] > second_q.ahead));

    // Reach both cells leaving in one pair, and in two pops
    c_pair_in_order: cover property (@(posedge clk_i) rst_ni && first_turn && second_turn);
    c_later_pop: cover property (@(posedge clk_i) rst_ni && second_turn && first_q.left);
  end

  // Reach a two-cell pop
  c_pair_pop: cover property (@(posedge clk_i)
      rst_ni && pop_valid && !flush && pop_unicast && (pop_count_i == 2'd2));

endmodule
