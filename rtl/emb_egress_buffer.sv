// Egress buffer

`include "emb_assert.svh"

module emb_egress_buffer
  import emb_pkg::*;
#(
    parameter int unsigned EGRESS_CELLS = 128,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = EGRESS_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned INDEX_W = CELL_W + 1,
    localparam int unsigned BANK_WORDS = BANK_CELLS * ROWS_PER_CELL,
    localparam int unsigned WORD_W = CELL_W + ROW_IDX_W,
    localparam int unsigned FILL_W = $clog2(BANK_CELLS + 1),
    localparam int unsigned QUEUE_COUNT_W = $clog2(EGRESS_CELLS + 1),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN),
    localparam int unsigned LINK_CODE_W = ecc_code_width(INDEX_W, ECC_EN),
    localparam int unsigned FREE_CODE_W = ecc_code_width(CELL_W, ECC_EN)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [    PHASE_W-1:0] phase_i,
    input  logic                           issue_i,
    input  plane_fence_e                   plane_fence_i,
    input  logic                           discard_i,
    input  egress_beat_t [ NUM_PLANES-1:0] beat_i,
    output logic         [ NUM_PLANES-1:0] fenced_beat_o,
    output logic         [NUM_CLASSES-1:0] queue_valid_o,
    input  logic                           start_i,
    input  logic         [    CLASS_W-1:0] start_cls_i,
    output logic                           tx_row_valid_o,
    output logic         [      ROW_W-1:0] tx_row_data_o,
    output logic                           tx_row_last_o,
    output logic                           tx_row_bank_o,
    output logic         [    CLASS_W-1:0] tx_row_cls_o,
    output logic                           tx_row_error_o,
    output credit_ret_t  [  NUM_BANKS-1:0] drop_credit_o,
    output ecc_report_t                    data_report_o,
    output ecc_report_t                    queue_report_o,
    output logic                           flush_o,
    output logic                           flush_next_o,
    output logic                           flush_start_o,
    output flush_count_t                   flush_count_o,
    output logic                           queue_empty_o
);

  localparam int unsigned FREE_SYNDROME_W = secded_check_bits(CELL_W);

  // Arriving cells reach the class queues in this phase (issue plus 19 cycles)
  localparam logic [PHASE_W-1:0] LINK_PHASE = PHASE_W'(3);

  logic odd_cycle;

  assign odd_cycle = phase_i[0];

  // Discard of this disabled output, registered off the control block
  logic sink_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sink_q <= 1'b0;
    end else begin
      sink_q <= discard_i;
    end
  end

  // Planes used by the last issue, then by the issue that owns the arrival
  // window. The window of the issue of phase 0 opens 9 cycles later.
  logic [NUM_PLANES-1:0] issue_planes_q;
  logic [NUM_PLANES-1:0] window_planes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_planes_q  <= '0;
      window_planes_q <= '0;
    end else if (phase_i == '0) begin
      issue_planes_q  <= issue_i ? planes_in_use(plane_fence_i) : '0;
      window_planes_q <= issue_planes_q;
    end
  end

  // Discard every beat on a plane out of use, and steer the others to the
  // bank they name
  logic         [NUM_PLANES-1:0]                 kept;
  logic         [NUM_PLANES-1:0]                 stray;
  logic         [NUM_PLANES-1:0]                 stray_q;
  logic         [ NUM_BANKS-1:0][NUM_PLANES-1:0] bank_select;
  egress_beat_t [ NUM_BANKS-1:0]                 bank_beat;

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      kept[p]  = beat_i[p].valid && window_planes_q[p];
      stray[p] = beat_i[p].valid && !window_planes_q[p];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_beat[b] = '0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        bank_select[b][p] = kept[p] && (beat_i[p].bank == 1'(b));
        bank_beat[b] = bank_beat[b] | ({$bits(egress_beat_t) {bank_select[b][p]}} & beat_i[p]);
      end
    end
  end

  // Report discarded beats from a flop, because the control block's error pick is a long path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= '0;
    end else begin
      stray_q <= stray;
    end
  end

  assign fenced_beat_o = stray_q;

  // Row assembly and cell state per bank
  logic [NUM_BANKS-1:0][BEAT_IDX_W-1:0] beat_count_q;
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] cell_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] cell_cls_q;
  logic [NUM_BANKS-1:0] cell_first_q;
  logic [NUM_BANKS-1:0] cell_poison_q;
  logic [NUM_BANKS-1:0][BEAT_W-1:0] low_q;
  logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] row_code;
  logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] row_q;
  logic [NUM_BANKS-1:0] row_pending_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] row_cell_q;
  logic [NUM_BANKS-1:0][ROW_IDX_W-1:0] row_index_q;
  logic [NUM_BANKS-1:0] row_last_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] row_cls_q;
  logic [NUM_BANKS-1:0] row_first_q;
  logic [NUM_BANKS-1:0] row_poison_q;
  logic [NUM_BANKS-1:0] link_valid_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] link_cell_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] link_cls_q;
  logic [NUM_BANKS-1:0] link_first_q;
  logic [NUM_BANKS-1:0] link_poison_q;
  logic [NUM_BANKS-1:0] link_take;
  logic [NUM_BANKS-1:0] link_drop;
  logic [NUM_BANKS-1:0] link_flush;

  logic [NUM_BANKS-1:0][BEAT_IDX_W-1:0] beat_index;
  logic [NUM_BANKS-1:0] beat_poison;
  logic [NUM_BANKS-1:0] alloc;
  logic [NUM_BANKS-1:0] alloc_take;
  logic [NUM_BANKS-1:0][CELL_W-1:0] alloc_cell;
  logic [NUM_BANKS-1:0] row_capture;
  logic [NUM_BANKS-1:0] row_write;
  logic [NUM_BANKS-1:0] row_store;

  // Output flush
  logic flush;
  logic flush_reset;

  // Dropped cells waiting to go back to the free list
  logic [NUM_BANKS-1:0] drop_free_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] drop_cell_q;

  // Queued cells dropped by a discard, one per cycle in odd cycles without a link
  logic purge;
  logic [CLASS_W-1:0] purge_cls;
  logic [INDEX_W-1:0] purge_index;
  logic [NUM_BANKS-1:0] purge_bank;

  // Free lists
  logic [NUM_BANKS-1:0][FILL_W-1:0] fill_q;
  logic [NUM_BANKS-1:0] fill_done;
  logic [NUM_BANKS-1:0] read_free;
  logic [NUM_BANKS-1:0] free_push;
  logic [NUM_BANKS-1:0][CELL_W-1:0] free_push_cell;
  logic [NUM_BANKS-1:0][FREE_CODE_W-1:0] free_push_code;
  logic [NUM_BANKS-1:0] free_pop;
  logic [NUM_BANKS-1:0][FREE_CODE_W-1:0] free_head_code;
  logic [NUM_BANKS-1:0][CELL_W-1:0] free_head;
  logic [NUM_BANKS-1:0] free_empty;
  logic [NUM_BANKS-1:0] free_full;
  logic [NUM_BANKS-1:0][FILL_W-1:0] free_count;
  logic [NUM_BANKS-1:0][CELL_W-1:0] free_pos_q;
  logic [NUM_BANKS-1:0] free_corrected;
  logic [NUM_BANKS-1:0] free_uncorrectable;
  logic [NUM_BANKS-1:0][FREE_SYNDROME_W-1:0] free_syndrome;

  // Class queues, the link memory holding one code word per egress cell
  logic [LINK_CODE_W-1:0] next_q[EGRESS_CELLS]  /* verilator public_flat_rw */;
  logic [NUM_CLASSES-1:0][LINK_CODE_W-1:0] head_code;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] next_head;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] head_q;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] tail_q;
  logic [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] count_q;
  logic [NUM_CLASSES-1:0] queue_valid_q;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] head_d;
  logic [NUM_CLASSES-1:0][INDEX_W-1:0] tail_d;
  logic [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] count_d;
  logic [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] remain;

  // Link order of the cells completing this cycle
  logic swap;
  logic a_valid;
  logic [INDEX_W-1:0] a_index;
  logic [CLASS_W-1:0] a_cls;
  logic b_valid;
  logic [INDEX_W-1:0] b_index;
  logic [CLASS_W-1:0] b_cls;
  logic a_write;
  logic [INDEX_W-1:0] a_write_addr;
  logic [LINK_CODE_W-1:0] a_code;
  logic b_write;
  logic [INDEX_W-1:0] b_write_addr;
  logic [LINK_CODE_W-1:0] b_code;

  // Pop and transmit reads
  logic pop;
  logic [CLASS_W-1:0] pop_cls;
  logic [INDEX_W-1:0] pop_index;
  logic pop_link_used;
  logic read_active;
  logic [ROW_IDX_W-1:0] read_row;
  logic read_bank;
  logic [CELL_W-1:0] read_cell;
  logic read_en;
  logic read_last;

  // Bank ports
  logic [NUM_BANKS-1:0] bank_en;
  logic [NUM_BANKS-1:0] bank_we;
  logic [NUM_BANKS-1:0][WORD_W-1:0] bank_addr;
  logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] bank_rdata;

  for (genvar p = 0; p < NUM_BANKS; p++) begin : g_plane

    // Decode the arriving beat
    assign beat_index[p] = bank_beat[p].sop ? '0 : beat_count_q[p];
    assign beat_poison[p] = bank_beat[p].poison || (!bank_beat[p].sop && cell_poison_q[p]);
    assign alloc[p] = bank_beat[p].valid && bank_beat[p].sop;
    assign row_capture[p] = bank_beat[p].valid && beat_index[p][0];
    assign row_write[p] = row_pending_q[p] && !odd_cycle;

    // A flushing output allocates nothing and writes no row, so a cell placed
    // by a bad free list word never overwrites a cell still being read
    assign alloc_take[p] = alloc[p] && !flush;
    assign row_store[p] = row_write[p] && !flush;

    // Take a cell from the fill counter first, then from the returned cells
    assign fill_done[p] = (fill_q[p] == FILL_W'(BANK_CELLS));
    assign alloc_cell[p] = fill_done[p] ? free_head[p] : fill_q[p][CELL_W-1:0];
    assign free_pop[p] = alloc_take[p] && fill_done[p];

    // Return transmitted cells in odd cycles and dropped cells in even cycles
    assign read_free[p] = read_en && read_last && (read_bank == 1'(p));
    assign free_push[p] = read_free[p] || drop_free_q[p];
    assign free_push_cell[p] = drop_free_q[p] ? drop_cell_q[p] : read_cell;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[p] <= '0;
      end else if (flush_reset) begin
        fill_q[p] <= '0;
      end else if (alloc_take[p] && !fill_done[p]) begin
        fill_q[p] <= fill_q[p] + 1'b1;
      end
    end

    // Follow the list's read position for the error log
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_pos_q[p] <= '0;
      end else if (flush_reset) begin
        free_pos_q[p] <= '0;
      end else if (free_pop[p]) begin
        free_pos_q[p] <= (32'(free_pos_q[p]) == BANK_CELLS - 1) ? '0 : free_pos_q[p] + 1'b1;
      end
    end

    emb_fifo #(
        .DEPTH(BANK_CELLS),
        .WIDTH(FREE_CODE_W)
    ) u_free_list (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (flush_reset),
        .push_i     (free_push[p]),
        .push_data_i(free_push_code[p]),
        .pop_i      (free_pop[p]),
        .pop_data_o (free_head_code[p]),
        .empty_o    (free_empty[p]),
        .full_o     (free_full[p]),
        .count_o    (free_count[p])
    );

    // Free list and row codecs
    logic free_error_corrected;
    logic free_error_uncorrectable;

    emb_secded_enc #(
        .DATA_W(CELL_W),
        .ECC_EN(ECC_EN)
    ) u_free_enc (
        .data_i(free_push_cell[p]),
        .code_o(free_push_code[p])
    );

    emb_secded_dec #(
        .DATA_W(CELL_W),
        .ECC_EN(ECC_EN)
    ) u_free_dec (
        .code_i         (free_head_code[p]),
        .data_o         (free_head[p]),
        .syndrome_o     (free_syndrome[p]),
        .corrected_o    (free_error_corrected),
        .uncorrectable_o(free_error_uncorrectable)
    );

    assign free_corrected[p] = free_pop[p] && free_error_corrected;
    assign free_uncorrectable[p] = free_pop[p] && free_error_uncorrectable;

    emb_secded_enc #(
        .DATA_W(ROW_W),
        .ECC_EN(ECC_EN)
    ) u_row_enc (
        .data_i({bank_beat[p].data, low_q[p]}),
        .code_o(row_code[p])
    );

    // Track the cell being received
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_count_q[p] <= '0;
        open_q[p] <= 1'b0;
        cell_q[p] <= '0;
        cell_cls_q[p] <= '0;
        cell_first_q[p] <= 1'b0;
        cell_poison_q[p] <= 1'b0;
      end else if (bank_beat[p].valid) begin
        beat_count_q[p] <= beat_index[p] + 1'b1;
        open_q[p] <= (beat_index[p] != BEAT_IDX_W'(BEATS_PER_CELL - 1));
        cell_poison_q[p] <= beat_poison[p];
        if (alloc[p]) begin
          cell_q[p] <= alloc_cell[p];
          cell_cls_q[p] <= bank_beat[p].cls;
          cell_first_q[p] <= bank_beat[p].first;
        end
      end
    end

    // Assemble rows, low beat first
    always_ff @(posedge clk_i) begin
      if (bank_beat[p].valid && !beat_index[p][0]) begin
        low_q[p] <= bank_beat[p].data;
      end
      if (row_capture[p]) begin
        row_q[p] <= row_code[p];
      end
    end

    // Hold each row until the next even cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_pending_q[p] <= 1'b0;
        row_cell_q[p] <= '0;
        row_index_q[p] <= '0;
        row_last_q[p] <= 1'b0;
        row_cls_q[p] <= '0;
        row_first_q[p] <= 1'b0;
        row_poison_q[p] <= 1'b0;
      end else if (row_capture[p]) begin
        row_pending_q[p] <= 1'b1;
        row_cell_q[p] <= cell_q[p];
        row_index_q[p] <= beat_index[p][BEAT_IDX_W-1:1];
        row_last_q[p] <= (beat_index[p] == BEAT_IDX_W'(BEATS_PER_CELL - 1));
        row_cls_q[p] <= cell_cls_q[p];
        row_first_q[p] <= cell_first_q[p];
        row_poison_q[p] <= beat_poison[p];
      end else if (row_write[p]) begin
        row_pending_q[p] <= 1'b0;
      end
    end

    // Link the cell in the cycle after its last row is written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_valid_q[p]  <= 1'b0;
        link_cell_q[p]   <= '0;
        link_cls_q[p]    <= '0;
        link_first_q[p]  <= 1'b0;
        link_poison_q[p] <= 1'b0;
      end else begin
        link_valid_q[p] <= row_write[p] && row_last_q[p];
        if (row_write[p] && row_last_q[p]) begin
          link_cell_q[p]   <= row_cell_q[p];
          link_cls_q[p]    <= row_cls_q[p];
          link_first_q[p]  <= row_first_q[p];
          link_poison_q[p] <= row_poison_q[p];
        end
      end
    end

    // Drop a poisoned cell, or any cell while the output discards, in place
    // of linking it and return its credit at once. Its cell goes back to the
    // free list one cycle later, in an even cycle, because the transmit read
    // may free a cell in this one. In a flush every arriving cell is dropped
    // with no credit, because the flush returns all credits of the output at
    // its end.
    assign link_take[p] = link_valid_q[p] && !link_poison_q[p] && !sink_q && !flush;
    assign link_drop[p] = link_valid_q[p] && (link_poison_q[p] || sink_q) && !flush;
    assign link_flush[p] = link_valid_q[p] && flush;
    assign purge_bank[p] = purge && (purge_index[INDEX_W-1] == 1'(p));
    assign drop_credit_o[p] = link_drop[p] ?
        '{valid: 1'b1, bank: 1'(p), cls: link_cls_q[p]}
        : '{valid: purge_bank[p], bank: 1'(p), cls: purge_cls};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_free_q[p] <= 1'b0;
        drop_cell_q[p] <= '0;
      end else begin
        drop_free_q[p] <= link_drop[p] || purge_bank[p];
        if (link_drop[p]) begin
          drop_cell_q[p] <= link_cell_q[p];
        end else if (purge_bank[p]) begin
          drop_cell_q[p] <= purge_index[CELL_W-1:0];
        end
      end
    end

    // Bank access, writes in even cycles and reads in odd cycles
    assign bank_en[p] = row_store[p] || (read_en && (read_bank == 1'(p)));
    assign bank_we[p] = row_store[p];
    assign bank_addr[p] = row_write[p] ? {row_cell_q[p], row_index_q[p]}
                                       : {read_cell, read_row};

    emb_sram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(ROW_CODE_W)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en[p]),
        .we_i   (bank_we[p]),
        .addr_i (bank_addr[p]),
        .wdata_i(row_q[p]),
        .rdata_o(bank_rdata[p])
    );

    // Beats of one cell agree on their sideband
    `EMB_ASSERT(a_sop_when_idle, bank_beat[p].valid && bank_beat[p].sop |-> !open_q[p])
    `EMB_ASSERT(a_beat_in_cell, bank_beat[p].valid && !bank_beat[p].sop |-> open_q[p])
    `EMB_ASSERT(a_beat_cls_stable,
                bank_beat[p].valid && !bank_beat[p].sop |-> bank_beat[p].cls == cell_cls_q[p])
    `EMB_ASSERT(a_beat_first_stable,
                bank_beat[p].valid && !bank_beat[p].sop |-> bank_beat[p].first == cell_first_q[p])

    // Poisoned cells come only from a build with SECDED
    `EMB_ASSERT(a_poison_needs_ecc, bank_beat[p].valid |-> ECC_EN || !bank_beat[p].poison)

    // Rows are written before the next one completes
    `EMB_ASSERT(a_row_not_lost, row_capture[p] |-> !row_pending_q[p] || row_write[p])

    // Bank schedule
    `EMB_ASSERT(a_write_even, bank_en[p] && bank_we[p] |-> !odd_cycle)
    `EMB_ASSERT(a_read_odd, bank_en[p] && !bank_we[p] |-> odd_cycle)
    `EMB_ASSERT(a_no_read_write_clash, row_write[p] |-> !(read_en && (read_bank == 1'(p))))

    // Credits guarantee a free cell at every allocation
    `EMB_ASSERT(a_alloc_not_empty, alloc_take[p] && fill_done[p] |-> !free_empty[p])
    `EMB_ASSERT(a_free_not_full, free_push[p] |-> !free_full[p])

    // A dropped cell is freed alone, in the even cycle after its drop
    `EMB_ASSERT(a_drop_free_even, drop_free_q[p] |-> !odd_cycle && !read_free[p])
    `EMB_ASSERT(a_drop_at_link, link_drop[p] |-> odd_cycle)
    `EMB_ASSERT(a_drop_own_bank, drop_credit_o[p].valid |-> (drop_credit_o[p].bank == 1'(p)))
    `EMB_ASSERT(a_drop_one_source, !(link_drop[p] && purge_bank[p]))

    // No poisoned cell enters a class queue
    `EMB_ASSERT(a_poison_not_linked,
                (a_valid && (a_index[INDEX_W-1] == 1'(p))) || (b_valid && (b_index[INDEX_W-1] == 1'(p)))
                |-> link_take[p])
  end

  // Link the first-of-pair cell ahead of the other
  assign swap = !link_take[0] || (link_take[1] && link_first_q[1] && !link_first_q[0]);
  assign a_valid = swap ? link_take[1] : link_take[0];
  assign a_index = swap ? {1'b1, link_cell_q[1]} : {1'b0, link_cell_q[0]};
  assign a_cls = swap ? link_cls_q[1] : link_cls_q[0];
  assign b_valid = swap ? link_take[0] : link_take[1];
  assign b_index = swap ? {1'b0, link_cell_q[0]} : {1'b1, link_cell_q[1]};
  assign b_cls = swap ? link_cls_q[0] : link_cls_q[1];

  // Drop the head of the highest class that holds a cell while the output
  // discards, in odd cycles, when no start, link or link drop can meet it
  always_comb begin
    purge_cls = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (queue_valid_q[c]) begin
        purge_cls = CLASS_W'(c);
      end
    end
  end

  assign purge = sink_q && !flush && odd_cycle && (phase_i != LINK_PHASE) &&
      (link_valid_q == '0) && (queue_valid_q != '0);

  // Take the dropped cell from its own head select, to keep the start's class off the credit
  // return
  assign purge_index = head_q[purge_cls];

  // Pop the head of the started or dropped class
  assign pop = start_i || purge;
  assign pop_cls = purge ? purge_cls : start_cls_i;
  assign pop_index = head_q[pop_cls];

  // Read the link entry of every class head
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_head_code
    assign head_code[c] = next_q[head_q[c]];
  end

  // Next queue state per class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic popped;
      logic take_a;
      logic take_b;

      popped = pop && (pop_cls == CLASS_W'(c));
      take_a = a_valid && (a_cls == CLASS_W'(c));
      take_b = b_valid && (b_cls == CLASS_W'(c));
      remain[c] = count_q[c] - QUEUE_COUNT_W'(popped);
      count_d[c] = remain[c] + QUEUE_COUNT_W'(take_a) + QUEUE_COUNT_W'(take_b);

      head_d[c] = popped ? next_head[c] : head_q[c];
      if ((remain[c] == '0) && take_a) begin
        head_d[c] = a_index;
      end else if ((remain[c] == '0) && take_b) begin
        head_d[c] = b_index;
      end

      tail_d[c] = tail_q[c];
      if (take_b) begin
        tail_d[c] = b_index;
      end else if (take_a) begin
        tail_d[c] = a_index;
      end
    end
  end

  // A pop that leaves the queue empty does not use its link entry
  assign pop_link_used = pop && (remain[pop_cls] != '0);

  // Link memory writes behind each tail
  assign a_write = a_valid && (remain[a_cls] != '0);
  assign a_write_addr = tail_q[a_cls];
  assign b_write = b_valid && ((a_valid && (a_cls == b_cls)) || (remain[b_cls] != '0));
  assign b_write_addr = (a_valid && (a_cls == b_cls)) ? a_index : tail_q[b_cls];

  emb_secded_enc #(
      .DATA_W(INDEX_W),
      .ECC_EN(ECC_EN)
  ) u_a_enc (
      .data_i(a_index),
      .code_o(a_code)
  );

  emb_secded_enc #(
      .DATA_W(INDEX_W),
      .ECC_EN(ECC_EN)
  ) u_b_enc (
      .data_i(b_index),
      .code_o(b_code)
  );

  always_ff @(posedge clk_i) begin
    if (a_write) begin
      next_q[a_write_addr] <= a_code;
    end
    if (b_write) begin
      next_q[b_write_addr] <= b_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      queue_valid_q <= '0;
    end else if (flush_reset) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      queue_valid_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_valid_q[c] <= (count_d[c] != '0);
      end
    end
  end

  // Start nothing while the output is flushed or discards
  assign queue_valid_o = (flush || sink_q) ? '0 : queue_valid_q;

  // Read the popped cell for transmission and check each row
  emb_egress_read #(
      .EGRESS_CELLS(EGRESS_CELLS),
      .ECC_EN      (ECC_EN)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .odd_cycle_i   (odd_cycle),
      .start_i       (start_i),
      .start_cls_i   (start_cls_i),
      .start_index_i (pop_index),
      .read_en_o     (read_en),
      .read_last_o   (read_last),
      .read_active_o (read_active),
      .read_bank_o   (read_bank),
      .read_cell_o   (read_cell),
      .read_row_o    (read_row),
      .bank_rdata_i  (bank_rdata),
      .tx_row_valid_o(tx_row_valid_o),
      .tx_row_data_o (tx_row_data_o),
      .tx_row_last_o (tx_row_last_o),
      .tx_row_bank_o (tx_row_bank_o),
      .tx_row_cls_o  (tx_row_cls_o),
      .tx_row_error_o(tx_row_error_o),
      .data_report_o (data_report_o)
  );

  // Decode the class heads' links and gather the link and free list checks
  ecc_report_t queue_report;

  emb_egress_link_check #(
      .EGRESS_CELLS(EGRESS_CELLS),
      .ECC_EN      (ECC_EN)
  ) u_link_check (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .head_code_i         (head_code),
      .next_head_o         (next_head),
      .pop_link_used_i     (pop_link_used),
      .pop_cls_i           (pop_cls),
      .pop_index_i         (pop_index),
      .free_corrected_i    (free_corrected),
      .free_uncorrectable_i(free_uncorrectable),
      .free_pos_i          (free_pos_q),
      .free_syndrome_i     (free_syndrome),
      .queue_report_o      (queue_report)
  );

  // Report the queue checks and flush the output on an uncorrectable word
  emb_egress_flush #(
      .ECC_EN(ECC_EN)
  ) u_flush (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_report_i(queue_report),
      .queue_report_o(queue_report_o),
      .flush_o       (flush),
      .flush_next_o  (flush_next_o),
      .flush_start_o (flush_start_o),
      .flush_reset_o (flush_reset)
  );

  assign flush_o = flush;

  // Count the cells dropped on arrival in a flush, per class
  logic [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] flush_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_dropped_q <= '0;
    end else if (flush_reset) begin
      flush_dropped_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        flush_dropped_q[c] <= flush_dropped_q[c]
            + QUEUE_COUNT_W'(link_flush[0] && (link_cls_q[0] == CLASS_W'(c)))
            + QUEUE_COUNT_W'(link_flush[1] && (link_cls_q[1] == CLASS_W'(c)));
      end
    end
  end

  // Count the queued and the dropped cells as the queues are reset
  always_comb begin
    flush_count_o = '0;
    flush_count_o.valid = flush_reset;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      flush_count_o.count[c] = OCC_W'(count_q[c]) + OCC_W'(flush_dropped_q[c]);
    end
  end

  // Cells per bank, counted by where they are
  logic [NUM_BANKS-1:0][FILL_W-1:0] queued_q;
  logic [NUM_BANKS-1:0][FILL_W-1:0] free_total;
  logic [NUM_BANKS-1:0][FILL_W-1:0] in_flight;
  logic [NUM_BANKS-1:0]             conserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else if (flush_reset) begin
      queued_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        queued_q[b] <= queued_q[b]
            + FILL_W'(a_valid && (a_index[INDEX_W-1] == 1'(b)))
            + FILL_W'(b_valid && (b_index[INDEX_W-1] == 1'(b)))
            - FILL_W'(pop && (pop_index[INDEX_W-1] == 1'(b)));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_total[b] = FILL_W'(BANK_CELLS) - fill_q[b] + free_count[b];
      in_flight[b] = FILL_W'(open_q[b])
          + FILL_W'(row_pending_q[b] && row_last_q[b])
          + FILL_W'(link_valid_q[b])
          + FILL_W'(drop_free_q[b])
          + FILL_W'(read_active && (read_bank == 1'(b)));
      conserved[b] = (free_total[b] + queued_q[b] + in_flight[b]) == FILL_W'(BANK_CELLS);
    end
  end

  // A flush takes arriving cells out of the count until its reset
  `EMB_ASSERT(a_cells_conserved, !flush |-> conserved == '1)

  // Nothing is in flight or reading when the flush resets the output
  logic [NUM_BANKS-1:0] busy;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy[b] = open_q[b] || row_pending_q[b] || link_valid_q[b] || drop_free_q[b]
          || bank_beat[b].valid;
    end
  end

  `EMB_ASSERT(a_flush_reset_idle, flush_reset |-> busy == '0 && !read_active)

  // Report empty class queues a cycle late, from flops only
  logic queue_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_empty_q <= 1'b1;
    end else begin
      queue_empty_q <= (queue_valid_q == '0);
    end
  end

  assign queue_empty_o = queue_empty_q;

  // A flush queues and starts nothing, and drops only what arrives
  `EMB_ASSERT(a_flush_no_start, flush |-> !start_i)
  `EMB_ASSERT(a_flush_no_link, flush |-> !a_valid && !b_valid)
  `EMB_ASSERT(a_flush_no_write, flush |-> bank_we == '0)
  `EMB_ASSERT(a_flush_no_alloc, flush |-> free_pop == '0)
  `EMB_ASSERT(
      a_flush_count_bound,
      flush_count_o.valid |-> (32'(flush_count_o.count[0]) + 32'(flush_count_o.count[1]) + 32'(flush_count_o.count[2]) + 32'(flush_count_o.count[3])) <= EGRESS_CELLS)

  // Pops need a queued cell
  `EMB_ASSERT(a_pop_not_empty, pop |-> queue_valid_q[pop_cls])

  // A discarding output starts nothing, and its drops meet no start, link or flush
  `EMB_ASSERT(a_sink_no_start, sink_q |-> !start_i)
  `EMB_ASSERT(a_purge_alone, purge |-> !start_i && !flush && (link_valid_q == '0))
  `EMB_ASSERT(a_purge_pops_head, purge |-> pop_index == purge_index)
  `EMB_ASSERT(a_sink_no_link, sink_q |-> !a_valid && !b_valid)

  // A pair carries exactly one first-of-pair cell
  `EMB_ASSERT(a_pair_one_first, link_valid_q == '1 |-> link_first_q[0] != link_first_q[1])

  // Queue valid flags follow the counts
  logic [NUM_CLASSES-1:0] queue_nonempty;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queue_nonempty[c] = (count_q[c] != '0);
    end
  end

  `EMB_ASSERT(a_queue_valid_count, queue_valid_q == queue_nonempty)

  // Queued cells split by bank add up to the class queues
  logic [QUEUE_COUNT_W:0] queued_classes;

  always_comb begin
    queued_classes = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queued_classes = queued_classes + (QUEUE_COUNT_W + 1)'(count_q[c]);
    end
  end

  `EMB_ASSERT(
      a_queued_banks,
      queued_classes == (QUEUE_COUNT_W + 1)'(queued_q[0]) + (QUEUE_COUNT_W + 1)'(queued_q[1]))

`ifndef SYNTHESIS
  // Number each class's cells as they link, the first-of-pair cell ahead.
  // A start must take the oldest number of its class.
  logic [EGRESS_CELLS-1:0][15:0] order_q;
  logic [ NUM_CLASSES-1:0][15:0] link_order_q;
  logic [ NUM_CLASSES-1:0][15:0] start_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_order_q  <= '0;
      start_order_q <= '0;
    end else if (flush_reset) begin
      link_order_q  <= '0;
      start_order_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        link_order_q[c] <= link_order_q[c] + 16'(a_valid && (a_cls == CLASS_W'(c))) +
            16'(b_valid && (b_cls == CLASS_W'(c)));
      end
      if (a_valid) begin
        order_q[a_index] <= link_order_q[a_cls];
      end
      if (b_valid) begin
        order_q[b_index] <= link_order_q[b_cls] + 16'(a_valid && (a_cls == b_cls));
      end
      if (pop) begin
        start_order_q[pop_cls] <= start_order_q[pop_cls] + 16'd1;
      end
    end
  end

  `EMB_ASSERT(a_start_in_order, pop |-> order_q[pop_index] == start_order_q[pop_cls])
  `EMB_ASSERT(a_pair_first_ahead,
              a_valid && b_valid && (a_cls == b_cls) |-> link_first_q[a_index[INDEX_W-1]])
`endif

`ifndef SYNTHESIS
  // Cells that began in each bank in the current arrival window
  logic [NUM_BANKS-1:0] window_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cell_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        window_cell_q[b] <= (phase_i != '0) && (window_cell_q[b] || alloc[b]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    // At most one cell per bank and window, from one plane in use
    `EMB_ASSERT(a_one_cell_per_window, alloc[b] |-> !window_cell_q[b])
    `EMB_ASSERT(a_bank_one_plane, bank_select[b] != '1)
    `EMB_ASSERT(a_out_of_use_not_steered, (bank_select[b] & ~window_planes_q) == '0)
  end

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane_check
    // With both planes in use a plane writes its own bank
    `EMB_ASSERT(a_two_plane_bank, kept[p] && (window_planes_q == '1) |-> (beat_i[p].bank == 1'(p)))
  end
`endif

endmodule
