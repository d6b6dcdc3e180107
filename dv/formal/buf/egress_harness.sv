// Egress buffer proof harness

module emb_egress_formal
  import emb_pkg::*;
#(
    parameter int unsigned EGRESS_CELLS = 4,
    parameter bit ECC_EN = 1'b1,
    parameter bit ORDER = 1'b0,
    parameter bit ISOLATION = 1'b0,
    localparam int unsigned BANK_CELLS = EGRESS_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned INDEX_W = CELL_W + 1,
    localparam int unsigned COUNT_W = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Choices of the issue step and the crossbar
    input logic [NUM_BANKS-1:0]              send_i,
    input logic [  CLASS_W-1:0]              send_cls_i,
    input logic                              send_first_i,
    input logic [NUM_BANKS-1:0]              poison_i,
    input logic [NUM_BANKS-1:0][ BEAT_W-1:0] data_i,

    // Choices of the egress scheduler
    input logic               start_i,
    input logic [CLASS_W-1:0] start_cls_i,

    // Issues, the fence at each commit, and whatever a plane out of use carries
    input logic                                issue_i,
    input logic         [               1:0] fence_i,
    input egress_beat_t [    NUM_PLANES-1:0] stray_i,

    // Solver's choice of the two tracked cells
    input logic                 tag_first_i,
    input logic                 tag_second_i,
    input logic [NUM_BANKS-1:0] tag_plane_i
);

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

  // The fence changes only at a commit, at the end of phase 7, so any issue
  // can see a new one. An issue may or may not happen in each phase 0, which
  // covers the slots before the first issue.
  plane_fence_e fence_q;
  logic issue;
  logic [NUM_PLANES-1:0] issue_planes;

  assign issue = issue_i && (phase_q == '0);
  assign issue_planes = issue ? planes_in_use(fence_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= FENCE_NONE;
    end else if ((phase_q == PHASE_W'(SLOT_CYCLES - 1)) && (fence_i != 2'd3)) begin
      fence_q <= plane_fence_e'(fence_i);
    end
  end

  // Planes in use, delayed by the 9 cycles from an issue to its first beat
  // and held for its 8 beats (egress isolation)
  logic [8:0][NUM_PLANES-1:0] issue_line_q;
  logic [NUM_PLANES-1:0] window_hold_q;
  logic [NUM_PLANES-1:0] window;

  assign window = (phase_q == PHASE_W'(1)) ? issue_line_q[8] : window_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_line_q <= '0;
      window_hold_q <= '0;
    end else begin
      issue_line_q <= {issue_line_q[7:0], issue_planes};
      window_hold_q <= window;
    end
  end

  // Cells arrive in y+9 to y+16, beat 0 in phase 1, on a plane that the
  // issue of y used: their own plane with both planes in use, else the one
  // in use, which then carries one cell per slot. A pair
  // fills both planes with one class and one first-of-pair cell, and a bank
  // takes a cell only with a credit, which comes back once the cell is free
  // (transfer, credit return).
  logic [NUM_BANKS-1:0] arrive_q;
  logic [NUM_BANKS-1:0][BEAT_IDX_W-1:0] beat_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] cls_q;
  logic [NUM_BANKS-1:0] first_q;
  logic [NUM_BANKS-1:0] sop;
  logic [NUM_BANKS-1:0] carrier_q;
  logic [NUM_BANKS-1:0] carrier;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] credit_used_q;
  logic [NUM_BANKS-1:0] freed;
  logic [NUM_BANKS-1:0] freed_q;
  egress_beat_t [NUM_BANKS-1:0] beat;

  // Cells leave a bank when the read of their last row for transmission
  // ends, in d+7 of a start in d, or four cycles after the last beat of a
  // poisoned cell, which is dropped at its link (poisoned cells)
  logic [NUM_BANKS-1:0] poisoned_q;
  logic [NUM_BANKS-1:0][3:0] drop_due_q;
  logic start_bank_q;

  // Cycles to the next allowed start
  logic [3:0] start_gap_q;

  // Output flush of the unit
  logic flush;
  logic flush_next;
  logic flush_start;
  logic flush_reset;
  flush_count_t flush_count;

  assign flush_reset = u_dut.flush_reset;

  // An issue step in E to E+19 of an output flush sends nothing to the
  // output, so no cell arrives from E+9 to E+28 (output flush, fence)
  logic [4:0] flush_age_q;
  logic fenced;

  assign fenced = (flush_age_q >= 5'd9) && (flush_age_q <= 5'd28);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_age_q <= 5'd31;
    end else if (flush_start) begin
      flush_age_q <= 5'd1;
    end else if (flush_age_q != 5'd31) begin
      flush_age_q <= flush_age_q + 5'd1;
    end
  end

  for (genvar p = 0; p < NUM_BANKS; p++) begin : g_bank
    assign sop[p] = send_i[p] && (phase_q == PHASE_W'(1)) && !fenced &&
        (32'(credit_used_q[p]) < BANK_CELLS) && (window != '0) &&
        ((window == '1) || (p == 0) || !sop[0]);
    assign carrier[p] = !sop[p] ? carrier_q[p] : (window == '1) ? 1'(p) : window[1];
    assign freed[p] = ((start_gap_q == 4'd1) && (start_bank_q == 1'(p))) || drop_due_q[p][3];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        poisoned_q[p] <= 1'b0;
        drop_due_q[p] <= '0;
      end else begin
        if (beat[p].valid) begin
          poisoned_q[p] <= beat[p].poison || (!beat[p].sop && poisoned_q[p]);
        end
        drop_due_q[p] <= {drop_due_q[p][2] && !flush, drop_due_q[p][1:0], arrive_q[p] &&
                          (beat_q[p] == BEAT_IDX_W'(BEATS_PER_CELL - 1)) &&
                          (beat[p].poison || poisoned_q[p])};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrive_q[p] <= 1'b0;
        beat_q[p] <= '0;
        cls_q[p] <= '0;
        first_q[p] <= 1'b0;
        carrier_q[p] <= 1'b0;
        credit_used_q[p] <= '0;
        freed_q[p] <= 1'b0;
      end else begin
        carrier_q[p] <= carrier[p];
        freed_q[p] <= freed[p] && !flush_reset;
        if (flush_reset) begin
          credit_used_q[p] <= '0;
        end else begin
          credit_used_q[p] <= credit_used_q[p] + COUNT_W'(sop[p]) - COUNT_W'(freed_q[p]);
        end
        if (sop[p]) begin
          arrive_q[p] <= 1'b1;
          beat_q[p] <= BEAT_IDX_W'(1);
          cls_q[p] <= send_cls_i;
          first_q[p] <= (sop == 2'b11) && (send_first_i == 1'(p));
        end else if (arrive_q[p]) begin
          beat_q[p] <= beat_q[p] + 1'b1;
          if (beat_q[p] == BEAT_IDX_W'(BEATS_PER_CELL - 1)) begin
            arrive_q[p] <= 1'b0;
          end
        end
      end
    end

    // Poisoned beats come only from a build with SECDED (poisoned cells).
    // Bit 0 of a cell's beat is clear, so any set bit 0 in a written row
    // came from a beat on a plane out of use.
    assign beat[p] = '{
            valid: sop[p] || arrive_q[p],
            sop: sop[p],
            first: sop[p] ? ((sop == 2'b11) && (send_first_i == 1'(p))) : first_q[p],
            poison: ECC_EN && poison_i[p],
            bank: 1'(p),
            cls: sop[p] ? send_cls_i : cls_q[p],
            data: {data_i[p][BEAT_W-1:1], 1'b0}
        };
  end

  // Each plane carries the cell that uses it, nothing else while in use,
  // and anything at all while out of use
  egress_beat_t [NUM_PLANES-1:0] plane_beat;

  always_comb begin
    for (int q = 0; q < NUM_PLANES; q++) begin
      plane_beat[q] = stray_i[q];
      if (window[q]) begin
        plane_beat[q].valid = 1'b0;
      end
      for (int p = 0; p < NUM_BANKS; p++) begin
        if (beat[p].valid && (carrier[p] == 1'(q))) begin
          plane_beat[q] = beat[p];
        end
      end
    end
  end

  // A cell starts in an even cycle, one every 8 cycles, from a class that
  // holds a cell (class queues and transmission)
  logic [NUM_CLASSES-1:0] queue_valid;
  logic start;

  assign start = start_i && !phase_q[0] && (start_gap_q == 4'd0) && queue_valid[start_cls_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_gap_q <= '0;
      start_bank_q <= 1'b0;
    end else if (start) begin
      start_gap_q <= 4'd7;
      start_bank_q <= u_dut.pop_index[INDEX_W-1];
    end else if (start_gap_q != 4'd0) begin
      start_gap_q <= start_gap_q - 4'd1;
    end
  end

  logic tx_row_valid;
  logic [ROW_W-1:0] tx_row_data;
  logic tx_row_last;
  logic tx_row_bank;
  logic [CLASS_W-1:0] tx_row_cls;
  logic tx_row_error;
  credit_ret_t [NUM_BANKS-1:0] drop_credit;
  ecc_report_t data_report;
  ecc_report_t queue_report;

  logic [NUM_PLANES-1:0] fenced_beat;

  emb_egress_buffer #(
      .EGRESS_CELLS(EGRESS_CELLS),
      .ECC_EN      (ECC_EN)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_q),
      .issue_i       (issue),
      .plane_fence_i (fence_q),
      .discard_i     (1'b0),
      .beat_i        (plane_beat),
      .fenced_beat_o (fenced_beat),
      .queue_valid_o (queue_valid),
      .start_i       (start),
      .start_cls_i   (start_cls_i),
      .tx_row_valid_o(tx_row_valid),
      .tx_row_data_o (tx_row_data),
      .tx_row_last_o (tx_row_last),
      .tx_row_bank_o (tx_row_bank),
      .tx_row_cls_o  (tx_row_cls),
      .tx_row_error_o(tx_row_error),
      .drop_credit_o (drop_credit),
      .data_report_o (data_report),
      .queue_report_o(queue_report),
      .flush_o       (flush),
      .flush_next_o  (flush_next),
      .flush_start_o (flush_start),
      .flush_count_o (flush_count),
      .queue_empty_o ()
  );

  // Cells per bank that arrived and are not yet free, counted at the plane
  // and at the free list's inputs
  logic [NUM_BANKS-1:0][COUNT_W-1:0] held_q;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] queued_banks;

  for (genvar p = 0; p < NUM_BANKS; p++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[p] <= '0;
      end else if (flush_reset) begin
        held_q[p] <= '0;
      end else begin
        held_q[p] <= held_q[p] + COUNT_W'(sop[p] && !flush) - COUNT_W'(freed[p]);
      end
    end

    assign free_count[p] = COUNT_W'(BANK_CELLS) - COUNT_W'(u_dut.fill_q[p]) +
        COUNT_W'(u_dut.free_count[p]);
  end

  always_comb begin
    queued = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queued = queued + COUNT_W'(u_dut.count_q[c]);
    end
  end

  assign queued_banks = COUNT_W'(u_dut.queued_q[0]) + COUNT_W'(u_dut.queued_q[1]);

  if (!ORDER && !ISOLATION) begin : g_conservation
    // Conservation: free cells plus cells held from arrival to free is the
    // bank's capacity
    a_conservation_0: assert property (@(posedge clk_i) !rst_ni ||
        (free_count[0] + held_q[0] == COUNT_W'(BANK_CELLS)));
    a_conservation_1: assert property (@(posedge clk_i) !rst_ni ||
        (free_count[1] + held_q[1] == COUNT_W'(BANK_CELLS)));

    // Lemmas for the induction, proved together with the property
    localparam int unsigned PLACE_W = $clog2(EGRESS_CELLS);
    localparam int unsigned FREE_CODE_W = ecc_code_width(CELL_W, ECC_EN);
    localparam int unsigned LINK_CODE_W = ecc_code_width(INDEX_W, ECC_EN);
    localparam int unsigned FREE_PTR_W = $clog2(BANK_CELLS);
    localparam int unsigned FILL_W = $clog2(BANK_CELLS + 1);
    localparam int unsigned FLUSH_STEP_W = $clog2(OUTPUT_FLUSH_CYCLES);

    logic [FLUSH_STEP_W-1:0] flush_step;
    logic pending;

    assign flush_step = u_dut.u_flush.flush_step_q;
    assign pending = (u_dut.u_flush.report_q.uncorrectable != '0) && !flush;

    // Code words of every cell index
    logic [BANK_CELLS-1:0][FREE_CODE_W-1:0] free_code;
    logic [EGRESS_CELLS-1:0][LINK_CODE_W-1:0] link_code;

    for (genvar number = 0; number < BANK_CELLS; number++) begin : g_free_code
      emb_secded_enc #(
          .DATA_W(CELL_W),
          .ECC_EN(ECC_EN)
      ) u_enc (
          .data_i(CELL_W'(number)),
          .code_o(free_code[number])
      );
    end

    for (genvar number = 0; number < EGRESS_CELLS; number++) begin : g_link_code
      emb_secded_enc #(
          .DATA_W(INDEX_W),
          .ECC_EN(ECC_EN)
      ) u_enc (
          .data_i(INDEX_W'(number)),
          .code_o(link_code[number])
      );
    end

    // Class lists as the cells joined them: each listed cell's class and
    // place from the head, following the buffer's links and starts
    logic [EGRESS_CELLS-1:0] listed_q;
    logic [EGRESS_CELLS-1:0] listed_d;
    logic [EGRESS_CELLS-1:0][CLASS_W-1:0] listed_cls_q;
    logic [EGRESS_CELLS-1:0][CLASS_W-1:0] listed_cls_d;
    logic [EGRESS_CELLS-1:0][PLACE_W-1:0] place_q;
    logic [EGRESS_CELLS-1:0][PLACE_W-1:0] place_d;
    logic [NUM_CLASSES-1:0][PLACE_W-1:0] remain;

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        remain[c] = PLACE_W'(u_dut.count_q[c]) - PLACE_W'(start && (start_cls_i == CLASS_W'(c)));
      end
      listed_d = listed_q;
      listed_cls_d = listed_cls_q;
      place_d = place_q;
      for (int number = 0; number < EGRESS_CELLS; number++) begin
        if (listed_q[number] && start && (listed_cls_q[number] == start_cls_i)) begin
          if (place_q[number] == '0) begin
            listed_d[number] = 1'b0;
          end else begin
            place_d[number] = place_q[number] - 1'b1;
          end
        end
        if (u_dut.a_valid && (u_dut.a_index == INDEX_W'(number))) begin
          listed_d[number] = 1'b1;
          listed_cls_d[number] = u_dut.a_cls;
          place_d[number] = remain[u_dut.a_cls];
        end
        if (u_dut.b_valid && (u_dut.b_index == INDEX_W'(number))) begin
          listed_d[number] = 1'b1;
          listed_cls_d[number] = u_dut.b_cls;
          place_d[number] = remain[u_dut.b_cls] +
              PLACE_W'(u_dut.a_valid && (u_dut.a_cls == u_dut.b_cls));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        listed_q <= '0;
        listed_cls_q <= '0;
        place_q <= '0;
      end else if (flush_reset) begin
        listed_q <= '0;
        listed_cls_q <= '0;
        place_q <= '0;
      end else begin
        listed_q <= listed_d;
        listed_cls_q <= listed_cls_d;
        place_q <= place_d;
      end
    end

    // Flush sequence and its fence
    always_comb begin
      if (rst_ni) begin
        a_flush_edge: assert (!flush_start || (flush_step == '0));
        a_flush_step: assert (32'(flush_step) < OUTPUT_FLUSH_CYCLES);
        a_flush_age: assert ((flush_step == '0) || (5'(flush_step) == flush_age_q));
        a_flush_report: assert ((flush_step == '0) ||
                                (u_dut.u_flush.report_q.uncorrectable == '0));
        a_flush_plain: assert (ECC_EN || !flush);
        a_flush_read: assert ((start_gap_q == '0) || (flush_step == '0) ||
                              (32'(start_gap_q) + 32'(flush_step) <= 7));
      end
    end

    // Reads run in step with the start that began them
    always_comb begin
      if (rst_ni) begin
        a_read_active: assert (u_dut.read_active == (start_gap_q != '0));
        a_read_gap: assert (start_gap_q <= 4'd7);
        a_read_step: assert ((start_gap_q == '0) ||
                             ((u_dut.read_bank == start_bank_q) &&
                              (phase_q[0] == start_gap_q[0]) &&
                              (u_dut.read_row == ROW_IDX_W'((4'd8 - start_gap_q) >> 1))));
      end
    end

    for (genvar p = 0; p < NUM_BANKS; p++) begin : g_bank_lemma
      logic last_row;
      logic reading;
      logic [FREE_PTR_W-1:0] read_ptr;
      logic [FREE_PTR_W-1:0] write_ptr;
      logic [FILL_W-1:0] stored;
      logic [COUNT_W-1:0] listed_here;
      logic [BANK_CELLS-1:0] entry_ok;
      logic [BANK_CELLS-1:0] placed_once;

      assign last_row = u_dut.row_pending_q[p] && u_dut.row_last_q[p];
      assign reading = u_dut.read_active && (u_dut.read_bank == 1'(p));
      assign read_ptr = u_dut.g_plane[p].u_free_list.read_ptr_q;
      assign write_ptr = u_dut.g_plane[p].u_free_list.write_ptr_q;
      assign stored = u_dut.g_plane[p].u_free_list.count_q;

      always_comb begin
        listed_here = '0;
        for (int number = 0; number < BANK_CELLS; number++) begin
          listed_here = listed_here + COUNT_W'(listed_q[p*BANK_CELLS+number]);
        end
      end

      // Each free list word is the code of a cell, and each cell of the bank
      // is in exactly one place
      always_comb begin
        for (int number = 0; number < BANK_CELLS; number++) begin
          logic [COUNT_W-1:0] found;
          logic [CELL_W-1:0] cell_index;

          cell_index = CELL_W'(number);
          found = COUNT_W'(32'(u_dut.fill_q[p]) <= number);
          for (int slot = 0; slot < BANK_CELLS; slot++) begin
            found = found + COUNT_W'((slot < 32'(stored)) &&
                (u_dut.g_plane[p].u_free_list.mem_q[FREE_PTR_W'(32'(read_ptr) + slot)] ==
                 free_code[number]));
          end
          found = found + COUNT_W'(u_dut.open_q[p] && (u_dut.cell_q[p] == cell_index)) +
              COUNT_W'(last_row && (u_dut.row_cell_q[p] == cell_index)) +
              COUNT_W'(u_dut.link_valid_q[p] && (u_dut.link_cell_q[p] == cell_index)) +
              COUNT_W'(u_dut.drop_free_q[p] && (u_dut.drop_cell_q[p] == cell_index)) +
              COUNT_W'(listed_q[p*BANK_CELLS+number]) +
              COUNT_W'(reading && (u_dut.read_cell == cell_index));
          placed_once[number] = (found == COUNT_W'(1));
        end
        for (int slot = 0; slot < BANK_CELLS; slot++) begin
          logic [FREE_CODE_W-1:0] word;

          word = u_dut.g_plane[p].u_free_list.mem_q[FREE_PTR_W'(32'(read_ptr) + slot)];
          entry_ok[slot] = (slot >= 32'(stored));
          for (int number = 0; number < BANK_CELLS; number++) begin
            entry_ok[slot] = entry_ok[slot] || (word == free_code[number]);
          end
        end
      end

      always_comb begin
        if (rst_ni) begin
          // Cell reception, rows and link stage in step with the slot
          a_arrive_open: assert (arrive_q[p] == u_dut.open_q[p]);
          a_arrive_beat: assert (beat_q[p] == u_dut.beat_count_q[p]);
          a_arrive_phase: assert (!arrive_q[p] ||
                                  ((beat_q[p] != '0) && (phase_q == PHASE_W'(beat_q[p]) + 1'b1)));
          a_arrive_poison: assert (poisoned_q[p] == u_dut.cell_poison_q[p]);
          a_row_early: assert (!arrive_q[p] || (beat_q[p] < 3'd2) ||
                               (u_dut.row_pending_q[p] && !u_dut.row_last_q[p]));
          a_row_middle: assert (!u_dut.row_pending_q[p] || u_dut.row_last_q[p] ||
                                (arrive_q[p] && (phase_q != 3'd1) && (phase_q != 3'd2)));
          a_row_last: assert (!last_row || (phase_q == 3'd1) || (phase_q == 3'd2));
          a_link_phase: assert (!u_dut.link_valid_q[p] || (phase_q == 3'd3));
          a_drop_due: assert (drop_due_q[p] == {
              u_dut.drop_free_q[p],
              u_dut.link_valid_q[p] && u_dut.link_poison_q[p],
              last_row && u_dut.row_poison_q[p] && (phase_q == 3'd2),
              last_row && u_dut.row_poison_q[p] && (phase_q == 3'd1)});
          a_freed_push: assert (freed[p] == u_dut.free_push[p]);

          // Credits and the free list's own counts
          a_credit: assert ((credit_used_q[p] >= held_q[p] + COUNT_W'(freed_q[p])) &&
                            (held_q[p] <= COUNT_W'(BANK_CELLS)));
          a_fill_bound: assert (32'(u_dut.fill_q[p]) <= BANK_CELLS);
          a_stored_bound: assert (32'(stored) <= BANK_CELLS);
          a_free_pointers: assert (write_ptr == FREE_PTR_W'(read_ptr + stored));

          // A flush ends its arrivals in time to reset an idle output
          a_flush_arrive: assert ((flush_step == '0) || !arrive_q[p] ||
                                  (32'(flush_step) <= 8 + 32'(beat_q[p])));
          a_flush_last_row: assert ((flush_step == '0) || !last_row ||
                                    (32'(flush_step) <= 15 + 32'(phase_q)));
          a_flush_link: assert ((flush_step == '0) || !u_dut.link_valid_q[p] ||
                                (32'(flush_step) <= 18));
          a_flush_drop: assert ((flush_step == '0) || !u_dut.drop_free_q[p]);
          a_flush_held: assert (!flush ||
              (held_q[p] >= COUNT_W'(reading) + COUNT_W'(u_dut.drop_free_q[p])));

          // Outside a flush every held cell is somewhere in the buffer
          a_held: assert (flush || (held_q[p] == COUNT_W'(u_dut.open_q[p]) + COUNT_W'(last_row) +
              COUNT_W'(u_dut.link_valid_q[p]) + COUNT_W'(u_dut.drop_free_q[p]) +
              COUNT_W'(u_dut.queued_q[p]) + COUNT_W'(reading)));
          a_listed_bank: assert (flush || (listed_here == COUNT_W'(u_dut.queued_q[p])));

          // Each cell is in one place outside a flush. A bad free list word
          // can give out a cell in use, so the cycle after it is left out.
          a_free_words: assert (flush || (entry_ok == '1));
          a_placed_once: assert (flush || pending || (placed_once == '1));
        end
      end
    end

    // Class lists: count, head, tail and each link word follow the places
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_lemma
      logic [COUNT_W-1:0] members;
      logic [INDEX_W-1:0] head;
      logic [INDEX_W-1:0] tail;
      logic [COUNT_W-1:0] count;

      assign head = u_dut.head_q[c];
      assign tail = u_dut.tail_q[c];
      assign count = COUNT_W'(u_dut.count_q[c]);

      always_comb begin
        members = '0;
        for (int number = 0; number < EGRESS_CELLS; number++) begin
          members = members + COUNT_W'(listed_q[number] && (listed_cls_q[number] == CLASS_W'(c)));
        end
      end

      always_comb begin
        if (rst_ni && !flush) begin
          a_list_count: assert (members == count);
          a_list_valid: assert (u_dut.queue_valid_q[c] == (count != '0));
          a_list_ends: assert ((count == '0) ||
              (listed_q[head] && (listed_cls_q[head] == CLASS_W'(c)) && (place_q[head] == '0) &&
               listed_q[tail] && (listed_cls_q[tail] == CLASS_W'(c)) &&
               (COUNT_W'(place_q[tail]) + 1'b1 == count)));
        end
      end
    end

    for (genvar number = 0; number < EGRESS_CELLS; number++) begin : g_cell_lemma
      for (genvar other = 0; other < EGRESS_CELLS; other++) begin : g_other
        logic same_list;

        assign same_list = listed_q[number] && listed_q[other] &&
            (listed_cls_q[number] == listed_cls_q[other]);

        always_comb begin
          if (rst_ni && !flush) begin
            a_list_apart: assert ((number == other) || !same_list ||
                                  (place_q[number] != place_q[other]));
            a_list_link: assert (!same_list ||
                (COUNT_W'(place_q[other]) != COUNT_W'(place_q[number]) + 1'b1) ||
                (u_dut.next_q[number] == link_code[other]));
          end
        end
      end

      always_comb begin
        if (rst_ni && !flush) begin
          a_list_place: assert (!listed_q[number] ||
              (COUNT_W'(place_q[number]) < COUNT_W'(u_dut.count_q[listed_cls_q[number]])));
        end
      end
    end

    // Reach a cell taken again from the free list after its free
    c_cell_reused: cover property (@(posedge clk_i) rst_ni && (u_dut.free_pop != '0) && !flush);
  end

  // Two cells of one class chosen by the solver, the first arriving ahead
  // of the second, followed to their link and their start. A poisoned cell
  // is dropped and counted, which retires it.
  if (ORDER) begin : g_order
    typedef struct packed {
      logic                     valid;
      logic                     linked;
      logic                     left;
      logic                     freed;
      logic [INDEX_W-1:0]       index;
      logic [CLASS_W-1:0]       cls;
      logic [COUNT_W-1:0]       ahead;
    } track_t;

    track_t first_q;
    track_t second_q;
    track_t first_d;
    track_t second_d;
    logic tagged_q;
    logic first_turn;
    logic second_turn;
    logic [NUM_BANKS-1:0][INDEX_W-1:0] arriving;
    logic [INDEX_W-1:0] popped;

    for (genvar p = 0; p < NUM_BANKS; p++) begin : g_arrive
      assign arriving[p] = {1'(p), u_dut.alloc_cell[p]};
    end

    assign popped = u_dut.pop_index;
    assign first_turn = first_q.linked && !first_q.left && start && (start_cls_i == first_q.cls) &&
        (first_q.ahead == '0);
    assign second_turn = second_q.linked && !second_q.left && start &&
        (start_cls_i == second_q.cls) && (second_q.ahead == '0);

    // Cells ahead at the link: the class queue after this cycle's start,
    // and the first-of-pair cell when both cells of a pair link together
    function automatic track_t follow(input track_t track);
      track_t next;
      logic plane;
      next = track;
      plane = track.index[INDEX_W-1];
      if (track.valid && !track.linked && u_dut.link_valid_q[plane] &&
          (u_dut.link_cell_q[plane] == track.index[CELL_W-1:0])) begin
        if (u_dut.link_poison_q[plane]) begin
          next.valid = 1'b0;
        end else begin
          next.linked = 1'b1;
          next.ahead = COUNT_W'(u_dut.count_q[track.cls]) -
              COUNT_W'(start && (start_cls_i == track.cls)) +
              COUNT_W'(u_dut.link_take[!plane] && (u_dut.link_cls_q[!plane] == track.cls) &&
                       u_dut.link_first_q[!plane] && !u_dut.link_first_q[plane]);
        end
      end
      if (track.linked && !track.left && start && (start_cls_i == track.cls)) begin
        if (track.ahead == '0) begin
          next.left = 1'b1;
        end else begin
          next.ahead = track.ahead - 1'b1;
        end
      end
      if (track.left && u_dut.read_free[plane] && (u_dut.read_cell == track.index[CELL_W-1:0])) begin
        next.freed = 1'b1;
      end
      if (flush || !next.valid) begin
        next = '0;
      end
      return next;
    endfunction

    always_comb begin
      first_d = follow(first_q);
      second_d = follow(second_q);
      for (int p = 0; p < NUM_BANKS; p++) begin
        if (sop[p] && tag_first_i && tag_plane_i[p] && !tagged_q && !first_q.valid) begin
          first_d = '{
              valid: 1'b1,
              linked: 1'b0,
              left: 1'b0,
            freed: 1'b0,
              index: arriving[p],
              cls: send_cls_i,
              ahead: '0
          };
        end
      end
      for (int p = 0; p < NUM_BANKS; p++) begin
        if (sop[p] && tag_second_i && tag_plane_i[p] && first_q.valid && !second_q.valid &&
            (send_cls_i == first_q.cls)) begin
          second_d = '{
              valid: 1'b1,
              linked: 1'b0,
              left: 1'b0,
            freed: 1'b0,
              index: arriving[p],
              cls: send_cls_i,
              ahead: '0
          };
        end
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
        tagged_q <= tagged_q || (first_d.valid && !first_q.valid);
      end
    end

    // Each tracked cell leaves its class queue in its turn and only once
    a_first_in_turn: assert property (@(posedge clk_i) !rst_ni || !first_turn ||
        (popped == first_q.index));
    a_second_in_turn: assert property (@(posedge clk_i) !rst_ni || !second_turn ||
        (popped == second_q.index));
    a_first_once: assert property (@(posedge clk_i) !rst_ni || !first_q.left || first_q.freed || !start ||
        (popped != first_q.index));
    a_second_once: assert property (@(posedge clk_i) !rst_ni || !second_q.left || second_q.freed || !start ||
        (popped != second_q.index));

    // The second never leaves ahead of the first, and a linked cell that has
    // not left is still counted in its class queue
    a_order: assert property (@(posedge clk_i) !rst_ni || !second_turn || first_q.left ||
        !first_q.valid);
    a_first_kept: assert property (@(posedge clk_i) !rst_ni || !first_q.linked || first_q.left ||
        (COUNT_W'(u_dut.count_q[first_q.cls]) > first_q.ahead));
    a_second_kept: assert property (@(posedge clk_i) !rst_ni || !second_q.linked ||
        second_q.left || (COUNT_W'(u_dut.count_q[second_q.cls]) > second_q.ahead));

    // Reach the second leaving after the first, from a pair
    c_in_order: cover property (@(posedge clk_i) rst_ni && second_turn && first_q.left);
    c_pair_in_order: cover property (@(posedge clk_i) rst_ni && second_turn && first_q.left &&
        (first_q.index[INDEX_W-1] != second_q.index[INDEX_W-1]));
  end

  // The buffer's windows follow the issues, and a cell stays on a plane in
  // use. These hold in every proof and serve each induction.
  always_comb begin
    if (rst_ni) begin
      a_window: assert (window == u_dut.window_planes_q);
      a_issue_planes: assert (u_dut.issue_planes_q == issue_line_q[3'(phase_q - 1'b1)]);
      a_one_carried: assert ((arrive_q != '1) || (window == '1));
      a_fence_legal: assert (fence_q != plane_fence_e'(2'd3));
    end
  end

  for (genvar k = 0; k < 9; k++) begin : g_line
    always_comb begin
      if (rst_ni) begin
        a_issue_line: assert ((k % 8 == 32'(3'(phase_q - 1'b1))) || (issue_line_q[k] == '0));
      end
    end
  end

  for (genvar p = 0; p < NUM_BANKS; p++) begin : g_carrier
    always_comb begin
      if (rst_ni) begin
        a_carrier_in_use: assert (!arrive_q[p] || window[carrier_q[p]]);
        a_carrier_own: assert (!arrive_q[p] || (window != '1) || (carrier_q[p] == 1'(p)));
      end
    end
  end

  // Beats on a plane out of use are reported and never written: every bank
  // write is a row of a cell that arrived on a plane in use, two cycles after
  // its second beat, with none of the stray beats' bits
  if (ISOLATION) begin : g_isolation
    logic [NUM_BANKS-1:0][1:0] row_due_q;

    for (genvar p = 0; p < NUM_BANKS; p++) begin : g_due
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_due_q[p] <= '0;
        end else begin
          row_due_q[p] <= {row_due_q[p][0], beat[p].valid && !sop[p] && beat_q[p][0]};
        end
      end
    end

    // The discard pulse comes from a flop, one cycle after the beat
    logic [NUM_PLANES-1:0] stray;
    logic [NUM_PLANES-1:0] stray_q;

    always_ff @(posedge clk_i) begin
      stray_q <= rst_ni ? stray : '0;
    end

    for (genvar q = 0; q < NUM_PLANES; q++) begin : g_plane_pulse
      assign stray[q] = plane_beat[q].valid && !window[q];
      a_fenced_pulse: assert property (@(posedge clk_i) !rst_ni || (fenced_beat[q] == stray_q[q]));
    end

    for (genvar p = 0; p < NUM_BANKS; p++) begin : g_bank_write
      a_stray_not_written: assert property (@(posedge clk_i) !rst_ni || !u_dut.bank_we[p] ||
          (row_due_q[p][1] && !u_dut.row_q[p][0] && !u_dut.row_q[p][BEAT_W]));

      // Lemmas for the induction: the windows, the cell on its plane, and the
      // row stages in step with the arrivals
      always_comb begin
        if (rst_ni) begin
          a_arrive_open: assert (arrive_q[p] == u_dut.open_q[p]);
          a_arrive_beat: assert (beat_q[p] == u_dut.beat_count_q[p]);
          a_arrive_phase: assert (!arrive_q[p] ||
                                  ((beat_q[p] != '0) && (phase_q == PHASE_W'(beat_q[p]) + 1'b1)));
          a_row_due: assert (u_dut.row_pending_q[p] == (row_due_q[p] != '0));
          a_row_due_odd: assert (!row_due_q[p][0] || phase_q[0]);
          a_row_due_even: assert (!row_due_q[p][1] || !phase_q[0]);
          a_row_clean: assert (!u_dut.row_pending_q[p] ||
                               (!u_dut.row_q[p][0] && !u_dut.row_q[p][BEAT_W]));
          a_low_clean: assert (!arrive_q[p] || !beat_q[p][0] || !u_dut.low_q[p][0]);
        end
      end
    end


    // Reach a stray beat beside a cell in one cycle, and a fence moved between planes
    c_stray_beside_cell: cover property (@(posedge clk_i) rst_ni && (stray != '0) &&
        (u_dut.bank_we != '0));
    c_fence_moved: cover property (@(posedge clk_i) rst_ni && (u_dut.window_planes_q == 2'b01) &&
        (u_dut.issue_planes_q == 2'b10) && (stray != '0));
  end

  // Reach a pair, a cell with one plane in use, a full bank and a poisoned drop
  c_pair: cover property (@(posedge clk_i) rst_ni && (sop == 2'b11));
  c_single_plane: cover property (@(posedge clk_i) rst_ni && (sop != '0) && (window != '1));
  c_bank_full: cover property (@(posedge clk_i) rst_ni && (free_count[1] == '0) && start);
  c_flush: cover property (@(posedge clk_i) rst_ni && flush && !flush_start && (held_q != '0));
  c_poison_drop: cover property (@(posedge clk_i) rst_ni && drop_credit[0].valid && (queued != '0));

endmodule
