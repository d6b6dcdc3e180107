// Ingress port

`include "emb_assert.svh"

module emb_ingress_port
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    localparam int unsigned CELL_W = $clog2(VOQ_CELLS / 2)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               ready_i,
    // Only the parity of the phase is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PHASE_W-1:0] phase_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4-Stream slave
    input  logic              s_axis_tvalid_i,
    output logic              s_axis_tready_o,
    input  logic [BEAT_W-1:0] s_axis_tdata_i,
    input  logic              s_axis_tlast_i,

    // Port disable: this input's bit and every output's, this input's discard, and the ingress
    // pause
    input  logic                   input_disable_i,
    input  logic                   input_discard_i,
    input  logic [  MAX_PORTS-1:0] output_disable_i,
    input  logic [NUM_CLASSES-1:0] xoff_i,
    output logic [NUM_CLASSES-1:0] ingress_xoff_o,

    // Allocation
    output logic                 alloc_req_o,
    output logic                 alloc_mcast_o,
    output logic [MAX_PORTS-1:0] alloc_dest_o,
    output logic [   PORT_W-1:0] alloc_output_o,
    output logic [  CLASS_W-1:0] alloc_cls_o,
    input  logic                 alloc_ok_i,
    input  logic                 alloc_bank_i,
    input  logic [   CELL_W-1:0] alloc_addr_i,

    // Release of a cell dropped after allocation
    output logic               release_o,
    output logic               release_mcast_o,
    output logic               release_bank_o,
    output logic [ CELL_W-1:0] release_addr_o,
    output logic [ PORT_W-1:0] release_output_o,
    output logic [CLASS_W-1:0] release_cls_o,

    // Row writes
    output logic                 row_valid_o,
    output logic                 row_bank_o,
    output logic [   CELL_W-1:0] row_addr_o,
    output logic [ROW_IDX_W-1:0] row_index_o,
    output logic                 row_last_o,
    output logic                 row_mcast_o,
    output logic [   PORT_W-1:0] row_output_o,
    output logic [  CLASS_W-1:0] row_cls_o,

    // Row writes of the next cycle and the next state of the row, which the
    // input buffer registers in front of its banks
    output logic                 row_valid_next_o,
    output logic                 row_alloc_next_o,
    output logic [ROW_IDX_W-1:0] row_index_next_o,
    output logic                 row_load_o,
    output logic [    ROW_W-1:0] row_data_next_o,

    // Input flush
    input logic         flush_i,
    input flush_count_t flush_count_i,

    // Drops
    output drop_count_t drop_count_o,
    output drop_event_t drop_event_o,
    output copy_drop_t  copy_drop_o,

    // Stopped in the cycle before
    output logic idle_o
);

  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS_PER_CELL - 1);
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS_PER_CELL - 1);
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((64'd1 << NUM_PORTS) - 64'd1);
  localparam int unsigned FLUSH_SUM_W = OCC_W + CLASS_W;

  // A discard ends a cell no sooner than 7 cycles after its beat 0, so that the drop it counts
  // comes 6 cycles or more after the enqueue notice of the cell before, as the statistics
  // unit's one held input event needs
  localparam int unsigned CELL_END_AGE = 6;
  localparam int unsigned CELL_AGE_W = $clog2(CELL_END_AGE + 1);

  // Only the type, class, destination and CRC fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  cell_hdr_t                     header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           31:0] header_crc;
  logic                          beat_fire;
  logic                          cell_beat;
  logic                          terminating;
  logic                          framing_error;
  logic                          allocated_now;
  logic                          alloc_fire;
  logic                          alloc_kept;
  logic                          alloc_crc_bad;
  logic                          row_form;
  logic                          row_write;
  logic                          row_write_held;
  logic                          row_write_alloc;
  logic                          row_pending_kept;
  logic                          even_cycle;

  // Flush: the cycle after each flush cycle, and the cell it cancels
  logic                          flush_after_q;
  logic                          flush_window;
  logic                          flush_cancel;
  logic                          cancel;
  logic                          cancelled;
  logic                          cell_cancel_q;
  logic                          cell_flush_q;
  logic                          drop_flush_q;
  logic        [FLUSH_SUM_W-1:0] flush_sum;

  // Framing state
  logic        [ BEAT_IDX_W-1:0] beat_q;
  logic                          discard_q;
  logic                          between_cells;
  logic                          stopped_q;

  // Discard of a disabled input: the cell it ends, and the rest of that cell
  logic                          discarding_q;
  logic        [ CELL_AGE_W-1:0] cell_age_q;
  logic                          cell_old_q;
  logic                          discard_end;
  logic                          discard_rest;
  logic                          discard_cancel;
  logic                          purge_q;
  logic                          cell_finish;
  logic                          cell_counted;

  // Header stage, the cycle after beat 0
  logic                          header_stage_q;
  logic                          header_crc_bad;
  logic                          header_dest_bad_q;
  logic                          header_mcast_q;
  logic                          header_mcast;
  logic                          header_dest_bad;
  logic                          header_disabled;
  logic        [     PORT_W-1:0] header_output_q;
  logic        [    CLASS_W-1:0] header_cls_q;

  // Cell state from the header stage on
  logic                          cell_alloc_q;
  logic                          cell_crc_bad_q;
  logic                          cell_dest_bad_q;
  logic                          cell_admit_bad_q;
  logic                          cell_mcast_q;
  logic                          cell_bank_q;
  logic        [     CELL_W-1:0] cell_addr_q;
  logic        [     PORT_W-1:0] cell_output_q;
  logic        [    CLASS_W-1:0] cell_cls_q;

  // Row assembly
  logic        [     BEAT_W-1:0] low_beat_q;
  logic                          row_pending_q;
  logic        [  ROW_IDX_W-1:0] row_index_q;

  // Release and drop events
  logic                          release_q;
  logic                          drop_framing_q;
  logic                          drop_crc_q;
  logic                          drop_dest_q;
  logic        [NUM_CLASSES-1:0] drop_admit_q;
  logic        [    CLASS_W-1:0] drop_cls_q;
  drop_count_t                   drop_count_q;
  logic        [     PORT_W-1:0] cell_copies;
  copy_drop_t                    copy_drop_q;

  // Ready is a copy of the last reset synchronizer stage, held low from D+1 to D+8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_after_q <= 1'b0;
    end else begin
      flush_after_q <= flush_i;
    end
  end

  assign s_axis_tready_o = ready_i && !flush_after_q && !stopped_q;
  assign flush_window = flush_i || flush_after_q;

  // Register the discard of this input, to keep the control block off the row path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discarding_q <= 1'b0;
    end else begin
      discarding_q <= input_disable_i && input_discard_i;
    end
  end

  // Count the cycles since beat 0, up to the age at which a discard may end the cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_age_q <= '0;
    end else if (beat_fire && !discard_q && (beat_q == '0)) begin
      cell_age_q <= '0;
    end else if (cell_age_q != CELL_AGE_W'(CELL_END_AGE)) begin
      cell_age_q <= cell_age_q + 1'b1;
    end
  end

  // Flag a cell in progress that has reached that age, from flops, because the flag gates every
  // beat of the cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_old_q <= 1'b0;
    end else begin
      cell_old_q <= (beat_q != '0) && (cell_age_q >= CELL_AGE_W'(CELL_END_AGE - 1)) &&
          !terminating && !discard_end;
    end
  end

  // End the cell in progress, and turn a discard after a missing tlast into the rest of an
  // ended cell
  assign discard_end = discarding_q && cell_old_q;
  assign discard_rest = discarding_q && discard_q;

  assign beat_fire = s_axis_tvalid_i && s_axis_tready_o;
  assign cell_beat = beat_fire && !discard_q && !discard_end;
  assign terminating = cell_beat && (s_axis_tlast_i || (beat_q == LAST_BEAT));
  assign framing_error = cell_beat && (s_axis_tlast_i != (beat_q == LAST_BEAT));
  assign even_cycle = !phase_i[0];

  // Track beats and discard after a missing tlast or an ended cell, up to the next tlast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      discard_q <= 1'b0;
      purge_q <= 1'b0;
    end else if (discard_end || discard_rest) begin
      beat_q <= '0;
      discard_q <= !(beat_fire && s_axis_tlast_i);
      purge_q <= !(beat_fire && s_axis_tlast_i);
    end else if (beat_fire) begin
      if (discard_q) begin
        discard_q <= !s_axis_tlast_i;
        purge_q   <= purge_q && !s_axis_tlast_i;
      end else if (terminating) begin
        beat_q <= '0;
        discard_q <= !s_axis_tlast_i;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Check the header on beat 0
  assign header = cell_hdr_t'(s_axis_tdata_i[HDR_W-1:0]);
  assign header_mcast = (header.cell_type == CELL_MULTICAST);

  // A multicast bitmap must name at least one port and only built ones
  always_comb begin
    if (header_mcast) begin
      header_dest_bad = !MCAST_EN || (header.dest_map == '0) ||
          ((header.dest_map & ~PORT_MASK) != '0);
    end else begin
      header_dest_bad = (32'(header.dest_port) >= NUM_PORTS);
    end
  end

  // Drop a cell whose every output is disabled in the cycle of its beat 0
  assign header_disabled = header_mcast ? ((header.dest_map & ~output_disable_i) == '0)
      : output_disable_i[header.dest_port[PORT_W-1:0]];

  // Check the CRC in the cycle after beat 0, from the registered beat, to keep it off the input path
  emb_crc32 u_crc32 (
      .data_i(low_beat_q[95:0]),
      .crc_o (header_crc)
  );

  assign header_crc_bad = (header_crc != low_beat_q[HDR_W-1-:32]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_stage_q <= 1'b0;
      header_dest_bad_q <= 1'b0;
      header_mcast_q <= 1'b0;
      header_output_q <= '0;
      header_cls_q <= '0;
    end else begin
      header_stage_q <= cell_beat && (beat_q == '0) && !s_axis_tlast_i;
      if (cell_beat && (beat_q == '0)) begin
        header_dest_bad_q <= header_dest_bad || header_disabled;
        header_mcast_q <= MCAST_EN && header_mcast;
        header_output_q <= header_mcast ? '0 : header.dest_port[PORT_W-1:0];
        header_cls_q <= header.cls;
      end
    end
  end

  // Request allocation without waiting for the CRC compare, except from D to
  // D+8. A cell that fails its CRC is released in the next cycle, so that the
  // compare drives only flops and stays off the free list paths.
  assign alloc_req_o = header_stage_q && !header_dest_bad_q && !flush_window;
  assign alloc_mcast_o = header_mcast_q;
  assign alloc_output_o = header_output_q;
  assign alloc_cls_o = header_cls_q;
  assign alloc_fire = alloc_req_o && alloc_ok_i;
  assign alloc_kept = alloc_fire && !header_crc_bad;
  assign alloc_crc_bad = alloc_fire && header_crc_bad;

  // A flush cancels the cell in reception: it is never linked or released. A discard cancels
  // it too, and releases it in the next cycle, unless a flush starts in the same cycle.
  assign flush_cancel = flush_i && cell_alloc_q;
  assign discard_cancel = discard_end && cell_alloc_q && !flush_i;
  assign cancel = flush_cancel || discard_cancel;
  assign cancelled = cancel || cell_cancel_q;
  assign allocated_now = (cell_alloc_q && !cancel) || alloc_kept;

  // Hold the cell state until the cell ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_alloc_q <= 1'b0;
      cell_crc_bad_q <= 1'b0;
      cell_dest_bad_q <= 1'b0;
      cell_admit_bad_q <= 1'b0;
      cell_flush_q <= 1'b0;
      cell_cancel_q <= 1'b0;
      cell_mcast_q <= 1'b0;
      cell_bank_q <= 1'b0;
      cell_addr_q <= '0;
      cell_output_q <= '0;
      cell_cls_q <= '0;
    end else begin
      if (header_stage_q) begin
        cell_crc_bad_q <= header_crc_bad;
        cell_dest_bad_q <= header_dest_bad_q;
        cell_admit_bad_q <= alloc_req_o && !alloc_ok_i;
        cell_flush_q <= flush_window && !header_crc_bad && !header_dest_bad_q;
        cell_mcast_q <= header_mcast_q;
        cell_output_q <= header_output_q;
        cell_cls_q <= header_cls_q;
      end
      if (alloc_fire) begin
        cell_alloc_q <= !header_crc_bad;
        cell_bank_q  <= alloc_bank_i;
        cell_addr_q  <= alloc_addr_i;
      end
      if (cancel) begin
        cell_alloc_q  <= 1'b0;
        cell_cancel_q <= 1'b1;
      end
      if (terminating || discard_end) begin
        cell_alloc_q  <= 1'b0;
        cell_cancel_q <= 1'b0;
      end
    end
  end

  // Assemble rows from beat pairs. The row register sits in the input buffer,
  // which encodes the row on its way in. A row formed in the cycle of the
  // allocation is written only if the allocation is granted.
  assign row_form = cell_beat && beat_q[0];
  assign row_write_held = row_form && !framing_error && cell_alloc_q && !cancel;
  assign row_write_alloc = row_form && !framing_error && alloc_req_o && !header_crc_bad;
  assign row_write = row_write_held || (row_write_alloc && alloc_ok_i);

  always_ff @(posedge clk_i) begin
    if (cell_beat && !beat_q[0]) begin
      low_beat_q <= s_axis_tdata_i;
    end
  end

  // A pending row that is not a last row belongs to a cell with a framing
  // error, so it is cancelled when that error ends a cell to avoid writing a
  // cell in the cycle it is released.
  assign row_pending_kept = row_pending_q && !row_valid_o && !cancel &&
      !(terminating && framing_error && (row_index_q != LAST_ROW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pending_q <= 1'b0;
      row_index_q   <= '0;
    end else begin
      row_pending_q <= row_write || row_pending_kept;
      if (row_write) begin
        row_index_q <= beat_q[BEAT_IDX_W-1:1];
      end
    end
  end

  // Write rows in even cycles. A row still pending when its cell is cancelled
  // in an even cycle D is written all the same, so that no formed row is ever
  // dropped. The flush resets the buffer before that cell could be linked.
  assign row_valid_o = row_pending_q && even_cycle;
  assign row_bank_o = cell_bank_q;
  assign row_addr_o = cell_addr_q;
  assign row_index_o = row_index_q;
  assign row_last_o = (row_index_q == LAST_ROW);
  assign row_mcast_o = cell_mcast_q;
  assign row_output_o = cell_output_q;
  assign row_cls_o = cell_cls_q;

  // Send the rows of the next cycle. The bank and cell of a row that waits for
  // this cycle's allocation are the input buffer's own. A formed row always
  // takes its index, which differs from the register's next state only when
  // no row is written next.
  assign row_valid_next_o = phase_i[0] && (row_write_held || row_pending_kept);
  assign row_alloc_next_o = phase_i[0] && row_write_alloc;
  assign row_index_next_o = row_form ? beat_q[BEAT_IDX_W-1:1] : row_index_q;
  assign row_load_o = row_form;
  assign row_data_next_o = {s_axis_tdata_i, low_beat_q};

  // A cell is counted when it ends well framed or when a discard ends it
  assign cell_finish = terminating && !framing_error;
  assign cell_counted = cell_finish || discard_end;

  // Register release and drop at the terminating beat, the release of a
  // cell allocated with a bad CRC, and those of a cell a discard ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      drop_framing_q <= 1'b0;
      drop_crc_q <= 1'b0;
      drop_dest_q <= 1'b0;
      drop_admit_q <= '0;
      drop_flush_q <= 1'b0;
      drop_cls_q <= '0;
    end else begin
      release_q <= (framing_error && allocated_now) || alloc_crc_bad || discard_cancel;
      drop_framing_q <= framing_error && !cancelled;
      drop_crc_q <= cell_counted && cell_crc_bad_q;
      drop_dest_q <= cell_counted && !cell_crc_bad_q && cell_dest_bad_q;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        drop_admit_q[cls] <= cell_counted && !cell_crc_bad_q && !cell_dest_bad_q &&
            cell_admit_bad_q && (cell_cls_q == CLASS_W'(cls));
      end
      drop_flush_q <= (cell_counted && !cell_crc_bad_q && !cell_dest_bad_q && cell_flush_q) ||
          discard_cancel;
      if (terminating || discard_end) begin
        drop_cls_q <= cell_cls_q;
      end
    end
  end

  assign release_o = release_q;
  assign release_mcast_o = cell_mcast_q;
  assign release_bank_o = cell_bank_q;
  assign release_addr_o = cell_addr_q;
  assign release_output_o = cell_output_q;
  assign release_cls_o = cell_cls_q;

  // Add the cells a flush held to the flush drops
  always_comb begin
    flush_sum = '0;
    if (flush_count_i.valid) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        flush_sum = flush_sum + FLUSH_SUM_W'(flush_count_i.count[cls]);
      end
    end
  end

  // Count drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else begin
      if (drop_framing_q) begin
        drop_count_q.framing <= drop_count_q.framing + 1'b1;
      end
      if (drop_crc_q) begin
        drop_count_q.crc <= drop_count_q.crc + 1'b1;
      end
      if (drop_dest_q) begin
        drop_count_q.dest <= drop_count_q.dest + 1'b1;
      end
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (drop_admit_q[cls]) begin
          drop_count_q.admit[cls] <= drop_count_q.admit[cls] + 1'b1;
        end
      end
      if (drop_flush_q || flush_count_i.valid) begin
        drop_count_q.flush <= drop_count_q.flush + COUNT_W'(flush_sum) + COUNT_W'(drop_flush_q);
      end
      if (copy_drop_q.valid) begin
        drop_count_q.disabled <= drop_count_q.disabled + COUNT_W'(copy_drop_q.count);
      end
    end
  end

  assign drop_count_o = drop_count_q;

  // Report each drop once, with the class of the header where it was read
  always_comb begin
    drop_event_o = '0;
    if (drop_framing_q) begin
      drop_event_o = '{valid: 1'b1, kind: DROP_FRAMING, cls: '0};
    end else if (drop_crc_q) begin
      drop_event_o = '{valid: 1'b1, kind: DROP_CRC, cls: '0};
    end else if (drop_dest_q) begin
      drop_event_o = '{valid: 1'b1, kind: DROP_DEST, cls: drop_cls_q};
    end else if (drop_admit_q != '0) begin
      drop_event_o = '{valid: 1'b1, kind: DROP_ADMIT, cls: drop_cls_q};
    end else if (drop_flush_q) begin
      drop_event_o = '{valid: 1'b1, kind: DROP_FLUSH, cls: drop_cls_q};
    end
  end

  // Keep the bitmap for the allocation request and the outputs disabled at beat 0
  if (MCAST_EN) begin : g_mcast
    localparam int unsigned COPIES_W = $clog2(MAX_PORTS + 1);

    logic [MAX_PORTS-1:0] header_dest_q;
    logic [MAX_PORTS-1:0] header_removed_q;
    logic [ COPIES_W-1:0] removed_count;
    logic [   PORT_W-1:0] cell_copies_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        header_dest_q <= '0;
        header_removed_q <= '0;
      end else if (cell_beat && (beat_q == '0)) begin
        header_dest_q <= header.dest_map;
        header_removed_q <= header.dest_map & output_disable_i;
      end
    end

    // The disabled outputs leave the fanout through a registered mask, so that no path from the
    // control block reaches the allocation
    assign alloc_dest_o = header_mcast_q ? (header_dest_q & ~header_removed_q) : '0;

    // Count the removed copies in the header stage
    always_comb begin
      removed_count = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        removed_count = removed_count + COPIES_W'(header_removed_q[port]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cell_copies_q <= '0;
      end else if (header_stage_q) begin
        cell_copies_q <= header_mcast_q ? PORT_W'(removed_count) : '0;
      end
    end

    assign cell_copies = cell_copies_q;

    // A cell that keeps one output has fewer removed copies than ports
    `EMB_ASSERT(
        a_removed_fits,
        header_stage_q && header_mcast_q && !header_dest_bad_q |-> 32'(removed_count) < NUM_PORTS)
  end else begin : g_no_mcast
    assign alloc_dest_o = '0;
    assign cell_copies  = '0;
  end

  // Report the removed copies of a multicast cell that enters the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_drop_q <= '0;
    end else begin
      copy_drop_q.valid <= terminating && !framing_error && allocated_now && (cell_copies != '0);
      if (terminating) begin
        copy_drop_q.cls   <= cell_cls_q;
        copy_drop_q.count <= cell_copies;
      end
    end
  end

  assign copy_drop_o = copy_drop_q;

  // Stop at the first cell boundary while this input is disabled. The rest of an ended cell
  // waits at the upstream device while the input is stopped, and is discarded after it is
  // enabled again.
  assign between_cells = discard_end || discard_rest || (beat_fire ?
      ((s_axis_tlast_i && (discard_q || terminating)) || purge_q) :
      ((beat_q == '0) && (!discard_q || purge_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= input_disable_i && between_cells;
    end
  end

  assign ingress_xoff_o = xoff_i | {NUM_CLASSES{stopped_q}};

  // Report the stop flag a cycle late
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= stopped_q;
    end
  end

  assign idle_o = idle_q;

`ifndef SYNTHESIS
  // Track the allocated cell for the pairing checks
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (alloc_fire) begin
      held_q <= 1'b1;
    end else if (release_o || (row_valid_o && row_last_o) || flush_cancel) begin
      held_q <= 1'b0;
    end
  end

  // Row writes, and the row strobe sent a cycle ahead
  logic row_write_sent;

  assign row_write_sent = row_valid_next_o || (row_alloc_next_o && alloc_ok_i);

  `EMB_ASSERT(a_row_even_cycle, row_valid_o |-> even_cycle)
  `EMB_ASSERT(a_row_valid_next, row_valid_o == $past(row_write_sent))
  `EMB_ASSERT(a_row_index_next, row_valid_o |-> row_index_q == $past(row_index_next_o))
  `EMB_ASSERT(a_row_no_overrun, row_form && row_pending_q |-> row_valid_o)
  `EMB_ASSERT(a_row_of_held_cell, row_valid_o |-> held_q)

  // Allocation and release pairing
  `EMB_ASSERT(a_alloc_once_per_cell, alloc_req_o |=> !alloc_req_o)
  `EMB_ASSERT(a_alloc_after_cell_done, alloc_fire |-> !held_q || (row_valid_o && row_last_o))
  `EMB_ASSERT(a_release_held, release_o |-> held_q)
  `EMB_ASSERT(a_release_crc_next, alloc_crc_bad |=> release_o)
  `EMB_ASSERT(a_crc_bad_not_held, alloc_crc_bad |=> !cell_alloc_q)
  `EMB_ASSERT(a_release_before_alloc, alloc_req_o |-> !release_o)
  `EMB_ASSERT(a_release_not_written, release_o |-> !row_valid_o)
  `EMB_ASSERT(a_beat0_unallocated, cell_beat && (beat_q == '0) |-> !allocated_now)

  // One drop reason per cell
  `EMB_ASSERT(a_drop_onehot,
              $onehot0({drop_framing_q, drop_crc_q, drop_dest_q, drop_admit_q, drop_flush_q}))
  `EMB_ASSERT(a_drop_admit_class, (drop_admit_q != '0) |-> drop_admit_q[drop_cls_q])

  // Flush: no allocation from D to D+8, no release or row of a cancelled cell
  `EMB_ASSERT(a_flush_no_alloc, flush_window |-> !alloc_req_o)
  `EMB_ASSERT(a_flush_no_release, cell_cancel_q |-> !release_o && !row_valid_o)
  `EMB_ASSERT(a_flush_ready_low, flush_after_q |-> !s_axis_tready_o)
  `EMB_ASSERT(a_flush_cancel_once, cell_cancel_q |-> !cell_alloc_q)

  // Port disable: no beat while stopped, which happens only between cells of a disabled input
  `EMB_ASSERT(a_stopped_not_ready, stopped_q |-> !s_axis_tready_o)
  `EMB_ASSERT(a_stopped_between_cells, stopped_q |-> (beat_q == '0) && (!discard_q || purge_q))
  `EMB_ASSERT(a_stopped_pause, stopped_q |-> (ingress_xoff_o == '1))
  `EMB_ASSERT(a_stopped_disabled, stopped_q |-> $past(input_disable_i))
  `EMB_ASSERT(a_enabled_runs, $past(!input_disable_i) |-> !stopped_q)

  // Discard: only while disabled, one release and one drop for an ended allocated cell, and
  // no cell beat until the rest of the ended cell has passed
  `EMB_ASSERT(a_discard_disabled, discarding_q |-> $past(input_disable_i && input_discard_i))
  `EMB_ASSERT(a_discard_after_header, discard_end |-> !header_stage_q && !alloc_req_o)
  `EMB_ASSERT(a_cell_old, cell_old_q == ((beat_q != '0) && (cell_age_q == CELL_AGE_W'(CELL_END_AGE))))
  `EMB_ASSERT(a_discard_release_next, discard_cancel |=> release_o && !row_valid_o)
  `EMB_ASSERT(
      a_discard_counted,
      discard_cancel |=> drop_event_o.valid && (drop_event_o.kind == DROP_FLUSH) && !copy_drop_o.valid)
  `EMB_ASSERT(a_discard_ends_cell,
              discard_end |=> (beat_q == '0) && !cell_alloc_q && !cell_cancel_q)
  `EMB_ASSERT(a_purge_discards, purge_q |-> discard_q && !cell_beat)
  `EMB_ASSERT(a_purge_between,
              discard_end || discard_rest |=> (beat_q == '0) && (!discard_q || purge_q))

  // No allocation to an output disabled at beat 0
  logic [MAX_PORTS-1:0] past_disable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_disable_q <= '0;
    end else begin
      past_disable_q <= output_disable_i;
    end
  end

  `EMB_ASSERT(a_unicast_enabled, alloc_req_o && !alloc_mcast_o |-> !past_disable_q[alloc_output_o])
  `EMB_ASSERT(a_fanout_enabled, alloc_req_o |-> (alloc_dest_o & past_disable_q) == '0)

  // Copy drops only for a cell that enters the buffer
  `EMB_ASSERT(a_copy_drop_kept, copy_drop_o.valid |-> !drop_event_o.valid && !release_o)
  `EMB_ASSERT(
      a_copy_drop_count,
      copy_drop_o.valid |-> (copy_drop_o.count != '0) && (32'(copy_drop_o.count) < NUM_PORTS))

  // Multicast requests carry a bitmap of built ports
  `EMB_ASSERT(
      a_mcast_dest,
      alloc_req_o && alloc_mcast_o |-> (alloc_dest_o != '0) && ((alloc_dest_o & ~PORT_MASK) == '0) && (alloc_output_o == '0))
`endif

endmodule
