// Egress scheduler and transmit

`include "emb_assert.svh"

module emb_egress_sched
  import emb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [    PHASE_W-1:0] phase_i,
    input  cfg_t                          cfg_i,
    input  logic        [NUM_CLASSES-1:0] pause_i,
    input  logic        [NUM_CLASSES-1:0] queue_valid_i,
    output logic                          start_o,
    output logic        [    CLASS_W-1:0] start_cls_o,
    input  logic                          tx_row_valid_i,
    input  logic        [      ROW_W-1:0] tx_row_data_i,
    input  logic                          tx_row_last_i,
    input  logic                          tx_row_bank_i,
    input  logic        [    CLASS_W-1:0] tx_row_cls_i,
    input  logic                          tx_row_error_i,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic        [     BEAT_W-1:0] m_axis_tdata_o,
    output logic                          m_axis_tlast_o,
    output logic                          m_axis_tuser_o,
    input  logic                          flush_start_i,
    output credit_ret_t                   credit_o,
    output credit_ret_t                   transmit_o,
    output logic                          transmit_idle_o
);

  localparam int unsigned TX_BEATS = 16;
  localparam int unsigned TX_ROWS = TX_BEATS / 2;
  localparam int unsigned TX_ROW_PTR_W = $clog2(TX_ROWS);
  localparam int unsigned TX_BEAT_PTR_W = $clog2(TX_BEATS);
  localparam int unsigned TX_COUNT_W = $clog2(TX_BEATS + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(2 * BEATS_PER_CELL + 1);
  localparam int unsigned HOLDOFF_W = $clog2(SLOT_CYCLES);
  localparam int unsigned OPEN_CELLS_W = 3;

  logic unused_phase;

  assign unused_phase = ^phase_i[PHASE_W-1:1];

  // Start decision
  logic        [  NUM_CLASSES-1:0]                pause_prev_q;
  logic        [  NUM_CLASSES-1:0]                paused;
  logic        [  NUM_CLASSES-1:0]                eligible;
  logic                                           start_ready;
  logic                                           start;
  logic        [      CLASS_W-1:0]                start_cls;
  logic        [    HOLDOFF_W-1:0]                holdoff_q;
  logic        [OUTSTANDING_W-1:0]                outstanding_q;

  // Class choice
  logic        [  NUM_CLASSES-1:0]                strict_eligible;
  logic        [  NUM_CLASSES-1:0]                group_eligible;
  logic        [      CLASS_W-1:0]                strict_cls;
  logic        [      CLASS_W-1:0]                drr_cls;
  logic        [      CLASS_W-1:0]                drr_candidate;
  logic                                           drr_keep;
  logic                                           drr_start;
  logic        [  NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum;

  // Deficit round robin state
  logic        [      CLASS_W-1:0]                cur_q;
  logic        [  NUM_CLASSES-1:0][QUANTUM_W-1:0] deficit_q;

  // Transmit buffer
  logic        [      TX_ROWS-1:0][    ROW_W-1:0] tx_row_q;
  logic        [      TX_ROWS-1:0]                tx_last_q;
  logic        [      TX_ROWS-1:0]                tx_bank_q;
  logic        [      TX_ROWS-1:0][  CLASS_W-1:0] tx_cls_q;
  logic        [      TX_ROWS-1:0]                tx_user_q;
  logic                                           cell_error_q;
  logic                                           cell_error;
  logic        [ TX_ROW_PTR_W-1:0]                write_ptr_q;
  logic        [TX_BEAT_PTR_W-1:0]                read_ptr_q;
  logic        [   TX_COUNT_W-1:0]                tx_count_q;
  logic        [ TX_ROW_PTR_W-1:0]                read_row;
  logic                                           accept;
  logic                                           head_last;

  credit_ret_t                                    credit_q;

  // Cells started and not yet returned, and those whose credits an output
  // flush has already taken back
  logic        [ OPEN_CELLS_W-1:0]                open_cells_q;
  logic        [ OPEN_CELLS_W-1:0]                owed;
  logic        [ OPEN_CELLS_W-1:0]                owed_q;
  logic                                           withhold;

  logic                                           unused_cfg;

  assign unused_cfg = ^{cfg_i.thresh_count, cfg_i.thresh, cfg_i.band_cap, cfg_i.total_cap,
                        cfg_i.admit_shift, cfg_i.credit_reserve, cfg_i.xoff_level,
                        cfg_i.xon_level, cfg_i.age_limit, cfg_i.plane_fence, cfg_i.weight,
                        cfg_i.wait_thresh};

  // Keep the pause of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_prev_q <= '0;
    end else begin
      pause_prev_q <= pause_i;
    end
  end

  // Pause a class only when both of its last two samples are high. Cells start in even cycles
  // only, so a pause that is low in every odd cycle must not hold the class back.
  assign paused = pause_i & pause_prev_q;

  // A class with a queued cell that is not paused is a candidate
  assign eligible = queue_valid_i & ~paused;
  assign strict_eligible = eligible & cfg_i.strict;
  assign group_eligible = eligible & ~cfg_i.strict;

  // Pick the highest strict candidate
  always_comb begin
    strict_cls = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (strict_eligible[c]) begin
        strict_cls = CLASS_W'(c);
      end
    end
  end

  // A quantum of 0 acts as 1
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      quantum[c] = (cfg_i.quantum[c] == '0) ? QUANTUM_W'(1) : cfg_i.quantum[c];
    end
  end

  // Stay on the current class while it has deficit, otherwise move to the
  // next candidate after it, the current class itself coming last
  assign drr_keep = group_eligible[cur_q] && (deficit_q[cur_q] != '0);

  // Wrap the candidate class unsigned, because a signed sum would index below zero and
  // read x in a standard simulator and in synthesis
  always_comb begin
    drr_cls = cur_q;
    drr_candidate = cur_q;
    for (int unsigned offset = NUM_CLASSES; offset >= 1; offset--) begin
      drr_candidate = cur_q + CLASS_W'(offset);
      if (group_eligible[drr_candidate]) begin
        drr_cls = drr_candidate;
      end
    end
    if (drr_keep) begin
      drr_cls = cur_q;
    end
  end

  assign start_cls = (strict_eligible != '0) ? strict_cls : drr_cls;

  // Start in an even cycle once the last start is a slot old and the buffer has room
  assign start_ready = !phase_i[0]
      && (holdoff_q == '0)
      && (outstanding_q <= OUTSTANDING_W'(BEATS_PER_CELL));
  assign start = start_ready && (eligible != '0);

  assign start_o = start;
  assign start_cls_o = start_cls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
    end else if (start) begin
      holdoff_q <= HOLDOFF_W'(SLOT_CYCLES - 1);
    end else if (holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

  // Charge the started group class one cell, reloading its quantum when the turn moves to it
  assign drr_start = start && (strict_eligible == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      deficit_q <= '0;
    end else if (drr_start) begin
      cur_q <= drr_cls;
      if (drr_keep) begin
        deficit_q[drr_cls] <= deficit_q[drr_cls] - 1'b1;
      end else begin
        deficit_q[drr_cls] <= quantum[drr_cls] - 1'b1;
      end
    end
  end

  // Count beats started and not yet accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q
          + (start ? OUTSTANDING_W'(BEATS_PER_CELL) : '0)
          - OUTSTANDING_W'(accept);
    end
  end

  // Gather row errors over the cell and flag its last row
  assign cell_error = cell_error_q || tx_row_error_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_error_q <= 1'b0;
    end else if (tx_row_valid_i) begin
      cell_error_q <= cell_error && !tx_row_last_i;
    end
  end

  // Store each row as two beats
  always_ff @(posedge clk_i) begin
    if (tx_row_valid_i) begin
      tx_row_q[write_ptr_q]  <= tx_row_data_i;
      tx_last_q[write_ptr_q] <= tx_row_last_i;
      tx_bank_q[write_ptr_q] <= tx_row_bank_i;
      tx_cls_q[write_ptr_q]  <= tx_row_cls_i;
      tx_user_q[write_ptr_q] <= tx_row_last_i && cell_error;
    end
  end

  assign read_row = read_ptr_q[TX_BEAT_PTR_W-1:1];
  assign head_last = read_ptr_q[0] && tx_last_q[read_row];
  assign accept = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      tx_count_q  <= '0;
    end else begin
      if (tx_row_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (accept) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      tx_count_q <= tx_count_q + (tx_row_valid_i ? TX_COUNT_W'(2) : '0) - TX_COUNT_W'(accept);
    end
  end

  // Present the oldest beat
  assign m_axis_tvalid_o = (tx_count_q != '0);
  assign m_axis_tdata_o = read_ptr_q[0] ? tx_row_q[read_row][ROW_W-1:BEAT_W]
                                        : tx_row_q[read_row][BEAT_W-1:0];
  assign m_axis_tlast_o = m_axis_tvalid_o && head_last;
  assign m_axis_tuser_o = m_axis_tvalid_o && head_last && tx_user_q[read_row];

  // Return the credit in the cycle after the last beat leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q.valid <= accept && head_last;
      if (accept && head_last) begin
        credit_q.bank <= tx_bank_q[read_row];
        credit_q.cls  <= tx_cls_q[read_row];
      end
    end
  end

  // Withhold the credits of cells started before an output flush, because
  // the flush resets the output's credits at its end. Cells leave in order,
  // so the next returns belong to them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cells_q <= '0;
      owed_q <= '0;
    end else begin
      open_cells_q <= open_cells_q + OPEN_CELLS_W'(start) - OPEN_CELLS_W'(credit_q.valid);
      owed_q <= owed - OPEN_CELLS_W'(withhold);
    end
  end

  assign owed = flush_start_i ? open_cells_q : owed_q;
  assign withhold = credit_q.valid && (owed != '0);

  assign credit_o = '{
          valid: credit_q.valid && !withhold,
          bank: credit_q.bank,
          cls: credit_q.cls
      };
  assign transmit_o = credit_q;

  // Report a cycle late, from a flop, that every started beat was accepted
  logic transmit_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transmit_idle_q <= 1'b1;
    end else begin
      transmit_idle_q <= (outstanding_q == '0);
    end
  end

  assign transmit_idle_o = transmit_idle_q;

  // Bookkeeping for the checks below
  logic [  ROW_IDX_W-1:0] rows_seen_q;
  logic [SLOT_CYCLES-2:0] start_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_seen_q <= '0;
      start_history_q <= '0;
    end else begin
      start_history_q <= {start_history_q[SLOT_CYCLES-3:0], start};
      if (tx_row_valid_i) begin
        rows_seen_q <= rows_seen_q + 1'b1;
      end
    end
  end

  // Starts follow the decision rule
  `EMB_ASSERT(a_start_even, start_o |-> !phase_i[0])
  `EMB_ASSERT(a_start_eligible, start_o |-> eligible[start_cls_o])
  `EMB_ASSERT(a_start_spacing, start_o |-> start_history_q == '0)

  // A class is held back only by a pause seen in both of the last two cycles
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pause_check
    `EMB_ASSERT(a_start_not_paused,
                start && (start_cls == CLASS_W'(c)) |-> !(pause_i[c] && $past(pause_i[c])))
    `EMB_ASSERT(a_start_when_open,
                start_ready && queue_valid_i[c] && !(pause_i[c] && $past(pause_i[c])) |-> start)
  end

  // Strict classes go first, highest number first
  `EMB_ASSERT(
      a_strict_first,
      start_o && (strict_eligible != '0) |-> cfg_i.strict[start_cls_o] && ((strict_eligible >> start_cls_o) == 1))
  `EMB_ASSERT(a_group_only_alone, drr_start |-> !cfg_i.strict[start_cls_o])

  // Deficits stay within the quantum each was loaded with. A commit that
  // lowers a quantum leaves a larger deficit in place until it is spent.
  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] loaded_quantum_q;
  logic [NUM_CLASSES-1:0]                deficit_in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_quantum_q <= '0;
    end else if (drr_start && !drr_keep) begin
      loaded_quantum_q[drr_cls] <= quantum[drr_cls];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit_in_bound[c] = (deficit_q[c] < loaded_quantum_q[c])
          || ((deficit_q[c] == '0) && (loaded_quantum_q[c] == '0));
    end
  end

  `EMB_ASSERT(a_deficit_bound, deficit_in_bound == '1)

  // AXI4-Stream stability
  `EMB_ASSERT(a_axis_hold, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `EMB_ASSERT(a_axis_stable, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tdata_o)
                             && $stable(m_axis_tlast_o) && $stable(m_axis_tuser_o))

  // Transmit buffer bounds
  `EMB_ASSERT(a_tx_no_overflow, tx_row_valid_i |-> tx_count_q <= TX_COUNT_W'(TX_BEATS - 2))
  `EMB_ASSERT(a_tx_within_outstanding, TX_COUNT_W'(tx_count_q) <= TX_COUNT_W'(outstanding_q))
  `EMB_ASSERT(a_outstanding_bound, outstanding_q <= OUTSTANDING_W'(TX_BEATS))
  `EMB_ASSERT(a_row_last_fourth,
              tx_row_valid_i |-> tx_row_last_i == (rows_seen_q == ROW_IDX_W'(ROWS_PER_CELL - 1)))

  // Row errors come with a row, and tuser only with the last beat
  `EMB_ASSERT(a_row_error_with_row, tx_row_error_i |-> tx_row_valid_i)
  `EMB_ASSERT(a_tuser_on_last, m_axis_tuser_o |-> m_axis_tlast_o)

  // One credit per started cell
  `EMB_ASSERT(a_credit_for_cell, credit_q.valid |-> open_cells_q != '0)
  `EMB_ASSERT(a_open_cells_bound, open_cells_q <= OPEN_CELLS_W'(3))

  // Withheld credits belong to cells started before the flush
  `EMB_ASSERT(a_owed_within_open, owed <= open_cells_q)
  `EMB_ASSERT(a_flush_starts_nothing, flush_start_i |-> !start_o)

endmodule
