// Dequeue sequencer

`include "emb_assert.svh"

module emb_dequeue_seq
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned CELL_W = $clog2(VOQ_CELLS / 2),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [PHASE_W-1:0] phase_i,

    // Issued transfers
    input logic        xfer_valid_i,
    input xfer_t       xfer_i,
    input mcast_xfer_t mcast_xfer_i,

    // Input flush
    input  logic                           flush_i,
    output credit_cancel_t [NUM_BANKS-1:0] cancel_o,

    // Queue pop
    output logic                             pop_valid_o,
    output logic                             pop_mcast_o,
    output logic                             pop_last_o,
    output logic [   PORT_W-1:0]             pop_output_o,
    output logic [  CLASS_W-1:0]             pop_cls_o,
    output logic [          1:0]             pop_count_o,
    output logic                             pop_head_bank_o,
    input  logic [NUM_BANKS-1:0][CELL_W-1:0] pop_addr_i,

    // Row reads
    output logic [NUM_BANKS-1:0]                 rd_valid_o,
    output logic [NUM_BANKS-1:0]                 rd_valid_next_o,
    output logic [NUM_BANKS-1:0][    CELL_W-1:0] rd_addr_o,
    output logic [NUM_BANKS-1:0][ ROW_IDX_W-1:0] rd_index_o,
    output logic [NUM_BANKS-1:0]                 rd_last_o,
    output logic [NUM_BANKS-1:0][   CLASS_W-1:0] rd_cls_o,
    input  logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data_i,

    // Row checks
    output ecc_report_t data_report_o,

    // Crossbar planes
    output plane_beat_t [NUM_PLANES-1:0] plane_o
);

  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS_PER_CELL - 1);
  localparam logic [PHASE_W-1:0] XFER_PHASE = PHASE_W'(1);
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((64'd1 << NUM_PORTS) - 64'd1);
  localparam int unsigned SYNDROME_W = secded_check_bits(ROW_W);

  logic                                       unicast_pop;
  logic                                       mcast_pop;
  logic                                       moving;
  logic                                       pair;
  logic [MAX_PORTS-1:0]                       unicast_dest;
  logic [MAX_PORTS-1:0]                       pop_dest;
  logic                                       pop_frees;

  // Row checks per bank, in the cycle the row sits in the row register
  logic [NUM_BANKS-1:0]                       row_corrected;
  logic [NUM_BANKS-1:0]                       row_uncorrectable;
  logic [NUM_BANKS-1:0][      SYNDROME_W-1:0] row_syndrome;
  logic [NUM_BANKS-1:0][CELL_W+ROW_IDX_W-1:0] row_word;

  // Checked rows per bank, each going to the plane its transfer named
  logic [NUM_BANKS-1:0]                       check_valid;
  logic [NUM_BANKS-1:0]                       check_plane;
  logic [NUM_BANKS-1:0][       ROW_IDX_W-1:0] check_index;
  logic [NUM_BANKS-1:0][         CLASS_W-1:0] check_cls;
  logic [NUM_BANKS-1:0]                       check_first;
  logic [NUM_BANKS-1:0]                       check_poison;
  logic [NUM_BANKS-1:0][       MAX_PORTS-1:0] check_dest;
  logic [NUM_BANKS-1:0][           ROW_W-1:0] check_data;

  // Pop the queue when a transfer moves a cell. A multicast copy reads the
  // head cell alone, and only its last copy frees the cell.
  assign unicast_pop = xfer_valid_i && xfer_i.matched && (xfer_i.count != 2'd0);
  assign mcast_pop = xfer_valid_i && mcast_xfer_i.valid && (mcast_xfer_i.dest != '0);
  assign moving = unicast_pop || mcast_pop;

  // A flush that starts in the pop cycle cancels the transfer before it pops
  assign pop_valid_o = moving && !flush_i;
  assign pop_mcast_o = mcast_pop;
  assign pop_last_o = mcast_pop && mcast_xfer_i.last;
  assign pop_output_o = mcast_pop ? '0 : xfer_i.output_port;
  assign pop_cls_o = mcast_pop ? mcast_xfer_i.cls : xfer_i.cls;
  assign pop_count_o = mcast_pop ? 2'd1 : xfer_i.count;
  assign pop_head_bank_o = mcast_pop ? mcast_xfer_i.head_bank : xfer_i.head_bank;
  assign pair = !mcast_pop && (xfer_i.count == 2'd2);
  assign pop_frees = !mcast_pop || mcast_xfer_i.last;

  // Destination bitmap of the copies on the plane
  always_comb begin
    for (int unsigned port = 0; port < MAX_PORTS; port++) begin
      unicast_dest[port] = (port < NUM_PORTS) && (xfer_i.output_port == PORT_W'(port));
    end
  end

  assign pop_dest = mcast_pop ? mcast_xfer_i.dest : unicast_dest;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                  start;
    logic                  head;
    logic                  cancel;
    logic                  named_plane;

    // Read stage
    logic                  read_busy_d;
    logic                  read_busy_q;
    logic                  read_fresh_q;
    logic [ ROW_IDX_W-1:0] read_row_q;
    logic [    CELL_W-1:0] read_addr_q;
    logic [   CLASS_W-1:0] read_cls_q;
    logic                  read_first_q;
    logic                  read_free_q;
    logic                  read_plane_q;
    logic [ MAX_PORTS-1:0] read_dest_q;

    // Row return stage
    logic                  return_valid_q;
    logic [ ROW_IDX_W-1:0] return_row_q;
    logic [   CLASS_W-1:0] return_cls_q;
    logic                  return_first_q;
    logic                  return_plane_q;
    logic [ MAX_PORTS-1:0] return_dest_q;

    // Row register
    logic                  row_valid_q;
    logic [ ROW_IDX_W-1:0] row_index_q;
    logic [   CLASS_W-1:0] row_cls_q;
    logic                  row_first_q;
    logic                  row_plane_q;
    logic [ MAX_PORTS-1:0] row_dest_q;
    logic [ROW_CODE_W-1:0] row_data_q;

    // Check stage
    logic [     ROW_W-1:0] row_checked;
    logic                  row_poison;
    logic                  check_valid_q;
    logic [ ROW_IDX_W-1:0] check_index_q;
    logic [   CLASS_W-1:0] check_cls_q;
    logic                  check_first_q;
    logic                  check_poison_q;
    logic                  check_plane_q;
    logic [ MAX_PORTS-1:0] check_dest_q;
    logic [     ROW_W-1:0] check_data_q;

    // The head cell sits in the head bank, a second cell in the other one
    assign head  = (pop_head_bank_o == 1'(unsigned'(bank)));
    assign start = moving && (head || pair);

    // Take the plane that the transfer names for this bank's cell
    always_comb begin
      if (mcast_pop) begin
        named_plane = mcast_xfer_i.plane;
      end else if (head) begin
        named_plane = xfer_i.plane[0];
      end else begin
        named_plane = xfer_i.plane[1];
      end
    end

    // Cancel a transfer whose flush starts in its pop cycle or the cycle after,
    // before its first row read
    assign cancel = read_fresh_q && flush_i;

    // Step through the four rows in odd cycles
    assign read_busy_d = start || (read_busy_q && !cancel &&
        !(rd_valid_o[bank] && (read_row_q == LAST_ROW)));

    // Send the read strobe of the next cycle to the input buffer, which registers
    // its bank enable from it. The address and row load only after odd cycles, so
    // the buffer registers its bank address from them in the even cycle before
    // every read.
    assign rd_valid_next_o[bank] = read_busy_d && !phase_i[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_busy_q  <= 1'b0;
        read_row_q   <= '0;
        read_addr_q  <= '0;
        read_cls_q   <= '0;
        read_first_q <= 1'b0;
        read_free_q  <= 1'b0;
        read_plane_q <= 1'b0;
        read_dest_q  <= '0;
      end else begin
        read_busy_q <= read_busy_d;
        if (start) begin
          read_row_q   <= '0;
          read_addr_q  <= pop_addr_i[bank];
          read_cls_q   <= pop_cls_o;
          read_first_q <= head && pair;
          read_free_q  <= pop_frees;
          read_plane_q <= named_plane;
          read_dest_q  <= pop_dest;
        end else if (rd_valid_o[bank]) begin
          read_row_q <= read_row_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_fresh_q <= 1'b0;
      end else begin
        read_fresh_q <= start;
      end
    end

    assign rd_valid_o[bank] = read_busy_q && phase_i[0];
    assign rd_addr_o[bank]  = read_addr_q;
    assign rd_index_o[bank] = read_row_q;
    assign rd_last_o[bank]  = (read_row_q == LAST_ROW) && read_free_q;
    assign rd_cls_o[bank]   = read_cls_q;

    // Return the credits this bank's cell took
    assign cancel_o[bank]   = '{valid: cancel, cls: read_cls_q, dest: cancel ? read_dest_q : '0};

    // Follow each read to its returning row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        return_valid_q <= 1'b0;
        return_row_q <= '0;
        return_cls_q <= '0;
        return_first_q <= 1'b0;
        return_plane_q <= 1'b0;
        return_dest_q <= '0;
        row_valid_q <= 1'b0;
        row_index_q <= '0;
        row_cls_q <= '0;
        row_first_q <= 1'b0;
        row_plane_q <= 1'b0;
        row_dest_q <= '0;
        check_valid_q <= 1'b0;
        check_index_q <= '0;
        check_cls_q <= '0;
        check_first_q <= 1'b0;
        check_poison_q <= 1'b0;
        check_plane_q <= 1'b0;
        check_dest_q <= '0;
      end else begin
        return_valid_q <= rd_valid_o[bank];
        if (rd_valid_o[bank]) begin
          return_row_q   <= read_row_q;
          return_cls_q   <= read_cls_q;
          return_first_q <= read_first_q;
          return_plane_q <= read_plane_q;
          return_dest_q  <= read_dest_q;
        end

        row_valid_q <= return_valid_q;
        if (return_valid_q) begin
          row_index_q <= return_row_q;
          row_cls_q   <= return_cls_q;
          row_first_q <= return_first_q;
          row_plane_q <= return_plane_q;
          row_dest_q  <= return_dest_q;
        end

        check_valid_q <= row_valid_q;
        if (row_valid_q) begin
          check_index_q  <= row_index_q;
          check_cls_q    <= row_cls_q;
          check_first_q  <= row_first_q;
          check_poison_q <= row_poison;
          check_plane_q  <= row_plane_q;
          check_dest_q   <= row_dest_q;
        end
      end
    end

    // Register the row, then check it on its way to the check register
    always_ff @(posedge clk_i) begin
      if (return_valid_q) begin
        row_data_q <= rd_data_i[bank];
      end
      if (row_valid_q) begin
        check_data_q <= row_checked;
      end
    end

    if (ECC_EN) begin : g_check
      logic [CELL_W-1:0] return_addr_q;
      logic [CELL_W-1:0] row_addr_q;
      logic              corrected;
      logic              uncorrectable;

      // Carry the cell address for the error log
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          return_addr_q <= '0;
          row_addr_q <= '0;
        end else begin
          if (rd_valid_o[bank]) begin
            return_addr_q <= read_addr_q;
          end
          if (return_valid_q) begin
            row_addr_q <= return_addr_q;
          end
        end
      end

      emb_secded_dec #(
          .DATA_W(ROW_W)
      ) u_row_dec (
          .code_i         (row_data_q),
          .data_o         (row_checked),
          .syndrome_o     (row_syndrome[bank]),
          .corrected_o    (corrected),
          .uncorrectable_o(uncorrectable)
      );

      assign row_corrected[bank] = row_valid_q && corrected;
      assign row_uncorrectable[bank] = row_valid_q && uncorrectable;
      assign row_poison = uncorrectable;
      assign row_word[bank] = {row_addr_q, row_index_q};
    end else begin : g_no_check
      assign row_checked = row_data_q;
      assign row_poison = 1'b0;
      assign row_corrected[bank] = 1'b0;
      assign row_uncorrectable[bank] = 1'b0;
      assign row_syndrome[bank] = '0;
      assign row_word[bank] = '0;
    end

    // Hand the checked row to the plane stage
    assign check_valid[bank]  = check_valid_q;
    assign check_plane[bank]  = check_plane_q;
    assign check_index[bank]  = check_index_q;
    assign check_cls[bank]    = check_cls_q;
    assign check_first[bank]  = check_first_q;
    assign check_poison[bank] = check_poison_q;
    assign check_dest[bank]   = check_dest_q;
    assign check_data[bank]   = check_data_q;

`ifndef SYNTHESIS
    // Reads follow the schedule
    `EMB_ASSERT(a_read_odd_cycle, rd_valid_o[bank] |-> phase_i[0])
    `EMB_ASSERT(a_read_phase, rd_valid_o[bank] |-> (phase_i == {read_row_q + 1'b1, 1'b1}))
    `EMB_ASSERT(a_pop_not_early,
                start |-> !read_busy_q || (rd_valid_o[bank] && (read_row_q == LAST_ROW)))
    `EMB_ASSERT(a_read_valid_next, rd_valid_o[bank] == $past(rd_valid_next_o[bank]))

    // The buffer registers its bank address from the read address and row in the
    // cycle before each read. Keep their history in a register, because Verilator
    // fails $stable in this consequent at the first read after reset even with
    // both registers unchanged.
    logic [CELL_W+ROW_IDX_W-1:0] read_word_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_word_q <= '0;
      end else begin
        read_word_q <= {read_addr_q, read_row_q};
      end
    end

    `EMB_ASSERT(a_read_held, rd_valid_o[bank] |-> (read_word_q == {read_addr_q, read_row_q}))

    // A cancelled transfer reads no row and sends nothing
    logic cancelled_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cancelled_q <= 1'b0;
      end else if (start) begin
        cancelled_q <= 1'b0;
      end else if (cancel) begin
        cancelled_q <= 1'b1;
      end
    end

    `EMB_ASSERT(a_cancel_before_read, cancel |-> !rd_valid_o[bank] && (read_row_q == '0))
    `EMB_ASSERT(a_cancel_reads_nothing, cancelled_q |-> !read_busy_q && !rd_valid_o[bank])
    `EMB_ASSERT(a_cancel_has_dest, cancel |-> (read_dest_q != '0))
`endif
  end

`ifndef SYNTHESIS
  // Planes named by the transfer of this slot, then by the one whose beats
  // are on the planes. Beats of the transfer of phase 1 leave in phases 7 to 6.
  localparam logic [PHASE_W-1:0] LAST_BEAT_PHASE = PHASE_W'(6);

  logic [NUM_PLANES-1:0] named_planes;
  logic [NUM_PLANES-1:0] slot_planes_q;
  logic [NUM_PLANES-1:0] beat_planes_q;

  always_comb begin
    named_planes = '0;
    if (unicast_pop) begin
      named_planes[xfer_i.plane[0]] = 1'b1;
    end
    if (pair) begin
      named_planes[xfer_i.plane[1]] = 1'b1;
    end
    if (mcast_pop) begin
      named_planes[mcast_xfer_i.plane] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_planes_q <= '0;
      beat_planes_q <= '0;
    end else begin
      if (phase_i == XFER_PHASE) begin
        slot_planes_q <= named_planes;
      end
      if (phase_i == LAST_BEAT_PHASE) begin
        beat_planes_q <= slot_planes_q;
      end
    end
  end
`endif

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    logic [NUM_BANKS-1:0] row_here;
    logic                 low;
    logic                 low_bank;

    // Plane beat register
    logic                 beat_high_next_q;
    logic                 beat_bank_q;
    logic                 beat_valid_q;
    logic                 beat_sop_q;
    logic                 beat_first_q;
    logic                 beat_poison_q;
    logic [  CLASS_W-1:0] beat_cls_q;
    logic [MAX_PORTS-1:0] beat_dest_q;
    logic [   BEAT_W-1:0] beat_data_q;

    // Pick the bank whose checked row goes to this plane
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_source
      assign row_here[bank] = check_valid[bank] && (check_plane[bank] == 1'(plane));
    end

    assign low = |row_here;
    assign low_bank = row_here[1];

    // Send the low half of each row, then the high half
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_high_next_q <= 1'b0;
        beat_bank_q <= 1'b0;
        beat_valid_q <= 1'b0;
        beat_sop_q <= 1'b0;
        beat_first_q <= 1'b0;
        beat_poison_q <= 1'b0;
        beat_cls_q <= '0;
        beat_dest_q <= '0;
      end else begin
        beat_high_next_q <= low;
        beat_valid_q <= low || beat_high_next_q;
        beat_sop_q <= low && (check_index[low_bank] == '0);
        if (low) begin
          beat_bank_q   <= low_bank;
          beat_first_q  <= check_first[low_bank];
          beat_poison_q <= check_poison[low_bank];
          beat_cls_q    <= check_cls[low_bank];
          beat_dest_q   <= check_dest[low_bank];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (low) begin
        beat_data_q <= check_data[low_bank][BEAT_W-1:0];
      end else if (beat_high_next_q) begin
        beat_data_q <= check_data[beat_bank_q][ROW_W-1:BEAT_W];
      end
    end

    // Drive the plane, which copies the beat to every destination. The
    // egress writes the cell into the bank it was read from.
    assign plane_o[plane] = '{
            valid: beat_valid_q,
            sop: beat_sop_q,
            first: beat_valid_q && beat_first_q,
            poison: beat_valid_q && beat_poison_q,
            bank: beat_valid_q && beat_bank_q,
            cls: beat_cls_q,
            dest: beat_valid_q ? beat_dest_q : '0,
            data: beat_data_q
        };

`ifndef SYNTHESIS
    // Count beats of the cell on the plane
    logic [BEAT_IDX_W-1:0] plane_beat_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plane_beat_q <= '0;
      end else if (beat_valid_q) begin
        plane_beat_q <= plane_beat_q + 1'b1;
      end
    end

    // One bank at a time, and no row before the last one has left
    `EMB_ASSERT(a_one_bank_per_plane, row_here != '1)
    `EMB_ASSERT(a_plane_free, low |-> !beat_high_next_q)

    // Only a plane that the transfer named carries its beats
    `EMB_ASSERT(a_plane_named, beat_valid_q |-> beat_planes_q[plane])

    // Plane beats are contiguous, 8 per cell, from one bank
    `EMB_ASSERT(a_plane_contiguous, (plane_beat_q != '0) |-> beat_valid_q)
    `EMB_ASSERT(a_plane_sop, beat_valid_q |-> (beat_sop_q == (plane_beat_q == '0)))
    `EMB_ASSERT(a_plane_dest,
                beat_valid_q |-> (beat_dest_q != '0) && ((beat_dest_q & ~PORT_MASK) == '0))
    `EMB_ASSERT(a_plane_one_bank,
                low && (check_index[low_bank] != '0) |-> (low_bank == beat_bank_q))

    // Both beats of a row carry its poison
    logic low_poison_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_poison_q <= 1'b0;
      end else if (beat_valid_q && beat_high_next_q) begin
        low_poison_q <= beat_poison_q;
      end
    end

    `EMB_ASSERT(a_poison_row, beat_valid_q && !beat_high_next_q |-> (beat_poison_q == low_poison_q))
`endif
  end

  // Report the row checks of both banks, the lower bank logged first
  logic       report_bank;
  logic [1:0] report_count;

  assign report_bank = !(row_corrected[0] || row_uncorrectable[0]);
  assign report_count = 2'(row_corrected[0] || row_uncorrectable[0])
      + 2'(row_corrected[1] || row_uncorrectable[1]);

  assign data_report_o = '{
          corrected: ECC_COUNT_W'(row_corrected[0]) + ECC_COUNT_W'(row_corrected[1]),
          uncorrectable: ECC_COUNT_W'(row_uncorrectable[0]) + ECC_COUNT_W'(row_uncorrectable[1]),
          log_valid: report_count != 2'd0,
          log_more: report_count == 2'd2,
          log_mem: MEM_CELL,
          log_uncorrectable: row_uncorrectable[report_bank],
          log_bank: report_bank,
          log_addr: ECC_ADDR_W'(row_word[report_bank]),
          log_syndrome: ECC_SYNDROME_W'(row_syndrome[report_bank])
      };

  // Transfers arrive in phase 1 and move at most two cells
  `EMB_ASSERT(a_xfer_phase, xfer_valid_i |-> (phase_i == XFER_PHASE))
  `EMB_ASSERT(a_xfer_count, xfer_valid_i && xfer_i.matched |-> (xfer_i.count != 2'd3))

  // The two cells of a pair never share a plane
  `EMB_ASSERT(a_pair_planes, pop_valid_o && pair |-> (xfer_i.plane[0] != xfer_i.plane[1]))

  // No queue is popped while its input flushes
  `EMB_ASSERT(a_no_pop_in_flush, flush_i |-> !pop_valid_o)

  // A multicast grant takes its input from the unicast matching
  `EMB_ASSERT(a_mcast_alone, xfer_valid_i && mcast_xfer_i.valid |-> !xfer_i.matched)
  `EMB_ASSERT(
      a_mcast_dest_granted,
      xfer_valid_i && mcast_xfer_i.valid |-> (mcast_xfer_i.dest & ~mcast_xfer_i.grant) == '0)
  `EMB_ASSERT(a_mcast_last_sends, xfer_valid_i && mcast_xfer_i.last |-> mcast_xfer_i.dest != '0)
  `EMB_ASSERT(
      a_mcast_valid_fields,
      xfer_valid_i && !mcast_xfer_i.valid |-> (mcast_xfer_i.dest == '0) && !mcast_xfer_i.last)

endmodule
