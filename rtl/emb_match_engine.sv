// Banded matching engine

`include "emb_assert.svh"

module emb_match_engine
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned ENGINE_ID = 0,
    localparam int unsigned IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic  [  PHASE_W-1:0]                            phase_i,
    input  logic                                             slot_parity_i,
    input  logic  [   PORT_W-1:0]                            slot_diag_i,
    input  cfg_t                                             cfg_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input  logic                                             issued_valid_i,
    input  xfer_t [NUM_PORTS-1:0]                            issued_xfer_i,
    input  logic  [NUM_PORTS-1:0]                            issued_keep_i,
    input  logic  [NUM_PORTS-1:0]                            other_work_valid_i,
    input  logic  [NUM_PORTS-1:0][   PORT_W-1:0]             other_work_output_i,
    input  logic  [NUM_PORTS-1:0]                            other_match_valid_i,
    input  logic  [NUM_PORTS-1:0][   PORT_W-1:0]             other_match_output_i,
    output logic  [NUM_PORTS-1:0]                            work_valid_o,
    output logic  [NUM_PORTS-1:0][   PORT_W-1:0]             work_output_o,
    output logic  [NUM_PORTS-1:0]                            match_valid_o,
    output logic  [NUM_PORTS-1:0][   PORT_W-1:0]             match_output_o,
    output logic  [NUM_PORTS-1:0][   PORT_W-1:0]             match_output_next_o
);

  localparam int unsigned NUM_BANDS = int'(BAND_TOP);
  localparam int unsigned RUN_CYCLES = 2 * MAX_ITER;
  localparam int unsigned RUN_W = $clog2(RUN_CYCLES);
  localparam int unsigned OTHER_LEAD_CYCLES = RUN_CYCLES / 2;
  localparam logic [RUN_W-1:0] ISSUED_CYCLE = RUN_W'(1);
  localparam logic [2:0] THRESH_COUNT_MAX = 3'(MAX_THRESH);
  localparam logic [CAP_W-1:0] CAP_MAX = CAP_W'(MAX_ITER);
  localparam int unsigned TOP = NUM_BANDS - 1;

  // Port vectors are indexed by input, band vectors by band minus one
  typedef logic [NUM_PORTS-1:0] port_vec_t;
  typedef port_vec_t [NUM_PORTS-1:0] column_set_t;
  typedef logic [NUM_BANDS-1:0] band_vec_t;

  // Run timing
  logic [RUN_W-1:0] run_cycle;
  logic grant_cycle;
  logic snapshot;
  logic first_cycle;
  logic [RUN_W-1:0] run_cycle_next;
  logic other_finished_q;
  logic issued_cycle;

  // Snapshot, one request column per output and band
  column_set_t [NUM_BANDS-1:0] snap_ge_q;
  column_set_t [NUM_BANDS-1:0] snap_ge2_q;
  logic run_valid_q;
  logic [2:0] thresh_count_q;
  logic [CAP_W-1:0] band_cap_q;
  logic [CAP_W-1:0] total_cap_q;

  // Matching in progress and the last result
  port_vec_t input_matched_q;
  port_vec_t output_matched_q;
  port_vec_t input_busy_q;
  port_vec_t output_busy_q;
  logic [NUM_PORTS-1:0][IDX_W-1:0] work_output_q;
  port_vec_t result_valid_q;
  logic [NUM_PORTS-1:0][IDX_W-1:0] result_output_q;

  // Phase state
  logic [BAND_W-1:0] phase_band_q;
  logic [CAP_W-1:0] phase_iter_q;
  logic [CAP_W-1:0] total_iter_q;
  logic cut_short_q;

  // Iteration tags and the registered grant strobe
  band_vec_t iter_band_q;
  logic iter_first_q;
  logic accept_go_q;

  // Search starts of the arbiters, per band, and the diagonal of the next run
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] grant_from;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] accept_from;
  logic [IDX_W-1:0] run_diag;

  // Effective requests of this cycle
  column_set_t second_column;
  column_set_t [NUM_BANDS-1:0] effective_ge;
  band_vec_t exists;
  band_vec_t active_band;

  // Phase decision
  logic phase_room;
  logic total_room;
  logic phase_exists;
  logic continue_phase;
  logic [BAND_W-1:0] lower_band;
  logic lower_found;
  logic grant_go;
  logic [BAND_W-1:0] sel_band;
  band_vec_t sel_onehot;
  logic sel_first;
  logic cut_now;

  // Accepts and the matching that includes them
  port_vec_t accept_valid;
  logic [NUM_PORTS-1:0][IDX_W-1:0] accept_index;
  port_vec_t output_accepted;
  port_vec_t final_valid;
  logic [NUM_PORTS-1:0][IDX_W-1:0] final_output;

  logic unused_signals;

  // Limit a threshold count to 1..4
  function automatic logic [2:0] limit_thresh_count(input logic [2:0] count);
    if (count == '0) begin
      return 3'd1;
    end
    if (count > THRESH_COUNT_MAX) begin
      return THRESH_COUNT_MAX;
    end
    return count;
  endfunction

  // Limit a cap to 1..8
  function automatic logic [CAP_W-1:0] limit_cap(input logic [CAP_W-1:0] cap);
    if (cap == '0) begin
      return CAP_W'(1);
    end
    if (cap > CAP_MAX) begin
      return CAP_MAX;
    end
    return cap;
  endfunction

  always_comb begin
    unused_signals = ^{slot_diag_i, cfg_i.thresh, cfg_i.admit_shift, cfg_i.credit_reserve, cfg_i.xoff_level,
                      cfg_i.xon_level, cfg_i.age_limit, cfg_i.strict, cfg_i.quantum, cfg_i.plane_fence,
                      cfg_i.weight, cfg_i.wait_thresh};
    unused_signals = unused_signals ^ (^issued_xfer_i);
  end

  // Decode the run cycle from the slot timer
  assign run_cycle = {slot_parity_i != ENGINE_ID[0], phase_i};
  assign grant_cycle = !run_cycle[0];
  assign snapshot = (run_cycle == RUN_W'(RUN_CYCLES - 1));
  assign first_cycle = (run_cycle == '0);

  // The other engine's older run ends halfway through this one. The flag is
  // registered a cycle ahead because it steers every second-band select.
  assign run_cycle_next = run_cycle + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_finished_q <= ENGINE_ID[0];
    end else begin
      other_finished_q <= (run_cycle_next >= RUN_W'(OTHER_LEAD_CYCLES));
    end
  end

  // The issue of this engine's last result is reported in the cycle after it
  assign issued_cycle = issued_valid_i && (run_cycle == ISSUED_CYCLE);

  // Take the snapshot as one column of inputs per output and band
  always_ff @(posedge clk_i) begin
    if (snapshot) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            snap_ge_q[b][j][i]  <= (req_band_i[i][j] > BAND_W'(b));
            snap_ge2_q[b][j][i] <= (req_band2_i[i][j] > BAND_W'(b));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      thresh_count_q <= limit_thresh_count(CFG_RESET.thresh_count);
      band_cap_q <= limit_cap(CFG_RESET.band_cap);
      total_cap_q <= limit_cap(CFG_RESET.total_cap);
    end else if (snapshot) begin
      run_valid_q <= 1'b1;
      thresh_count_q <= limit_thresh_count(cfg_i.thresh_count);
      band_cap_q <= limit_cap(cfg_i.band_cap);
      total_cap_q <= limit_cap(cfg_i.total_cap);
    end
  end

  // Mark the pairs that take the second band. The own previous matching is
  // issued in the first cycle of this run and the other engine's older run
  // halfway through it, so neither is in the snapshot. The other engine's
  // pairs are taken as it holds them now: its work registers while its run
  // goes on, its result once it has ended.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        second_column[j][i] =
            (result_valid_q[i] && (result_output_q[i] == IDX_W'(j)))
            || (other_finished_q
                ? (other_match_valid_i[i] && (other_match_output_i[i] == PORT_W'(j)))
                : (other_work_valid_i[i] && (other_work_output_i[i] == PORT_W'(j))));
      end
    end
  end

  // Effective requests between free ports, per band. Ports taken by the
  // multicast step start the run busy.
  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      exists[b] = 1'b0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        effective_ge[b][j] = ((snap_ge_q[b][j] & ~second_column[j])
                              | (snap_ge2_q[b][j] & second_column[j]))
                             & ~input_busy_q & {NUM_PORTS{!output_busy_q[j]}};
        exists[b] = exists[b] | (|effective_ge[b][j]);
      end
    end
  end

  // Active bands: the promoted band and the threshold bands
  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      active_band[b] = (b == NUM_BANDS - 1) || (3'(b) < thresh_count_q);
    end
  end

  // Choose the phase of this iteration. A phase without requests takes no
  // iteration, so the next active band with requests is found in this cycle.
  always_comb begin
    phase_room   = (phase_iter_q < band_cap_q);
    total_room   = (total_iter_q < total_cap_q);
    phase_exists = 1'b0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (phase_band_q == BAND_W'(b + 1)) begin
        phase_exists = exists[b];
      end
    end
    continue_phase = phase_room && phase_exists;

    lower_band = BAND_NONE;
    lower_found = 1'b0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (!lower_found && (BAND_W'(NUM_BANDS - b) < phase_band_q)
          && active_band[NUM_BANDS-1-b] && exists[NUM_BANDS-1-b]) begin
        lower_band  = BAND_W'(NUM_BANDS - b);
        lower_found = 1'b1;
      end
    end

    grant_go  = run_valid_q && grant_cycle && total_room && (continue_phase || lower_found);
    sel_band  = continue_phase ? phase_band_q : lower_band;
    sel_first = !continue_phase || (phase_iter_q == '0);
    for (int b = 0; b < NUM_BANDS; b++) begin
      sel_onehot[b] = (sel_band == BAND_W'(b + 1));
    end

    // A run is cut short when a cap leaves a request unserved
    cut_now = run_valid_q && grant_cycle && (phase_band_q != BAND_NONE)
        && ((!phase_room && phase_exists) || (!total_room && exists[0]));
  end

  // Tag each grant with its band and whether it opens the phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_band_q  <= '0;
      iter_first_q <= 1'b0;
    end else if (grant_go) begin
      iter_band_q  <= sel_onehot;
      iter_first_q <= sel_first;
    end
  end

  // Grant and accept on the effective requests of this cycle
  emb_match_arbiters #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arbiters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .effective_ge_i   (effective_ge),
      .grant_from_i     (grant_from),
      .accept_from_i    (accept_from),
      .grant_go_i       (grant_go),
      .sel_onehot_i     (sel_onehot),
      .iter_band_i      (iter_band_q),
      .output_matched_i (output_matched_q),
      .input_busy_i     (input_busy_q),
      .accept_go_o      (accept_go_q),
      .accept_valid_o   (accept_valid),
      .accept_index_o   (accept_index),
      .output_accepted_o(output_accepted)
  );

  // Merge the accepts into the matching
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      final_valid[i]  = input_matched_q[i] || accept_valid[i];
      final_output[i] = accept_valid[i] ? accept_index[i] : work_output_q[i];
    end
  end

  // Keep the pointer sets and move them for the pairs that the issue keeps
  emb_match_pointers #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pointers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .snapshot_i     (snapshot),
      .first_cycle_i  (first_cycle),
      .slot_diag_i    (slot_diag_i[IDX_W-1:0]),
      .iter_band_i    (iter_band_q),
      .iter_first_i   (iter_first_q),
      .accept_valid_i (accept_valid),
      .result_valid_i (result_valid_q),
      .result_output_i(result_output_q),
      .issued_cycle_i (issued_cycle),
      .issued_valid_i (issued_valid_i),
      .issued_xfer_i  (issued_xfer_i),
      .issued_keep_i  (issued_keep_i),
      .run_diag_o     (run_diag),
      .grant_from_o   (grant_from),
      .accept_from_o  (accept_from)
  );

  // Track the matching and the phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_matched_q <= '0;
      output_matched_q <= '0;
      input_busy_q <= '0;
      output_busy_q <= '0;
      work_output_q <= '0;
      phase_band_q <= BAND_NONE;
      phase_iter_q <= '0;
      total_iter_q <= '0;
      cut_short_q <= 1'b0;
    end else if (snapshot) begin
      input_matched_q <= '0;
      output_matched_q <= '0;
      input_busy_q <= mcast_taken_input_i;
      output_busy_q <= mcast_taken_output_i;
      work_output_q <= '0;
      phase_band_q <= BAND_TOP;
      phase_iter_q <= '0;
      total_iter_q <= '0;
      cut_short_q <= 1'b0;
    end else begin
      input_matched_q <= final_valid;
      output_matched_q <= output_matched_q | output_accepted;
      input_busy_q <= input_busy_q | accept_valid;
      output_busy_q <= output_busy_q | output_accepted;
      work_output_q <= final_output;
      if (cut_now) begin
        cut_short_q <= 1'b1;
      end
      if (grant_cycle && run_valid_q) begin
        if (grant_go) begin
          phase_band_q <= sel_band;
          phase_iter_q <= continue_phase ? phase_iter_q + 1'b1 : CAP_W'(1);
          total_iter_q <= total_iter_q + 1'b1;
        end else begin
          phase_band_q <= BAND_NONE;
        end
      end
    end
  end

  // Register the result at the end of the run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= '0;
      result_output_q <= '0;
    end else if (snapshot) begin
      result_valid_q <= final_valid;
      for (int i = 0; i < NUM_PORTS; i++) begin
        result_output_q[i] <= final_valid[i] ? final_output[i] : '0;
      end
    end
  end

  // Outputs
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      work_valid_o[i]   = input_matched_q[i];
      work_output_o[i]  = input_matched_q[i] ? PORT_W'(work_output_q[i]) : '0;
      match_valid_o[i]  = result_valid_q[i];
      match_output_o[i] = PORT_W'(result_output_q[i]);
    end
  end

  // Result of the last iteration, in the cycle before it is registered
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      match_output_next_o[i] = PORT_W'(final_output[i]);
    end
  end

`ifndef SYNTHESIS
  // Assertion helpers
  port_vec_t result_outputs;
  logic result_one_per_output;
  logic final_maximal;
  logic issued_agrees;
  port_vec_t taken_input_q;
  port_vec_t taken_output_q;
  port_vec_t final_outputs;
  logic keep_unmatched;
  logic moved_not_kept;

  always_comb begin
    result_one_per_output = 1'b1;
    result_outputs = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (result_valid_q[i]) begin
        if (int'(result_output_q[i]) >= NUM_PORTS || result_outputs[result_output_q[i]]) begin
          result_one_per_output = 1'b0;
        end else begin
          result_outputs[result_output_q[i]] = 1'b1;
        end
      end
    end
  end

  // At the end of an uncut run no request of an active band joins two free ports
  always_comb begin
    final_maximal = 1'b1;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (active_band[b] && exists[b]) begin
        final_maximal = 1'b0;
      end
    end
  end

  // Keep the multicast ports of the run in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_input_q  <= '0;
      taken_output_q <= '0;
    end else if (snapshot) begin
      taken_input_q  <= mcast_taken_input_i;
      taken_output_q <= mcast_taken_output_i;
    end
  end

  always_comb begin
    final_outputs = output_matched_q | output_accepted;
  end

  // The issue step reports this engine's result, except that a matched input whose buffer
  // is flushing is reported as unmatched
  always_comb begin
    issued_agrees = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (issued_xfer_i[i].matched && !result_valid_q[i]) begin
        issued_agrees = 1'b0;
      end
      if (issued_xfer_i[i].matched &&
          (issued_xfer_i[i].output_port != PORT_W'(result_output_q[i]))) begin
        issued_agrees = 1'b0;
      end
    end
  end

  // Only a matched pair keeps moves, and a pair that moved a cell was not drained
  always_comb begin
    keep_unmatched = 1'b0;
    moved_not_kept = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (issued_keep_i[i] && !issued_xfer_i[i].matched) begin
        keep_unmatched = 1'b1;
      end
      if ((issued_xfer_i[i].count != '0) && !issued_keep_i[i]) begin
        moved_not_kept = 1'b1;
      end
    end
  end

  // A result pairs each output with at most one input
  `EMB_ASSERT(a_result_valid, result_one_per_output)

  // Ports taken by the multicast step are never matched
  `EMB_ASSERT(a_mcast_input_unmatched, (final_valid & taken_input_q) == '0)
  `EMB_ASSERT(a_mcast_output_unmatched, (final_outputs & taken_output_q) == '0)
  `EMB_ASSERT(a_busy_inputs, input_busy_q == (input_matched_q | taken_input_q))
  `EMB_ASSERT(a_busy_outputs, output_busy_q == (output_matched_q | taken_output_q))

  // The issue reported in the cycle after it carries this engine's result
  `EMB_ASSERT(a_issued_is_result, issued_cycle |-> issued_agrees)

  // Keep flags describe matched pairs
  `EMB_ASSERT(a_keep_matched, issued_valid_i |-> !keep_unmatched)
  `EMB_ASSERT(a_moved_kept, issued_valid_i |-> !moved_not_kept)

  // The registered run decode follows the slot timer
  `EMB_ASSERT(a_other_finished, other_finished_q == (run_cycle >= RUN_W'(OTHER_LEAD_CYCLES)))

  // Iterations stay within the caps
  `EMB_ASSERT(a_total_cap, total_iter_q <= total_cap_q)
  `EMB_ASSERT(a_band_cap, phase_iter_q <= band_cap_q)

  // An uncut run ends maximal on every active band
  `EMB_ASSERT(
      a_maximal,
      (run_valid_q && grant_cycle && !grant_go && !cut_short_q && !cut_now) |-> final_maximal)

  // An accept stage follows a grant stage of a running engine
  `EMB_ASSERT(a_accept_after_grant, accept_go_q |-> run_valid_q && !grant_cycle)

  // Band of the phase that matched each port in this run, one bit per band
  band_vec_t [NUM_PORTS-1:0] input_band_q;
  band_vec_t [NUM_PORTS-1:0] output_band_q;
  band_vec_t [NUM_PORTS-1:0] input_band;
  band_vec_t [NUM_PORTS-1:0] output_band;
  logic emm_ok;

  always_comb begin
    input_band  = input_band_q;
    output_band = output_band_q;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (accept_valid[i]) begin
        input_band[i] = iter_band_q;
        output_band[accept_index[i]] = iter_band_q;
      end
    end
  end

  // Note the run ending before its iterations ran out, as a_maximal checks it, and whether
  // its snapshot kept every second band at or below the band, which EMM relies on
  logic run_done_q;
  logic second_legal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_legal_q <= 1'b0;
    end else if (snapshot) begin
      second_legal_q <= 1'b1;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (req_band2_i[i][j] > req_band_i[i][j]) begin
            second_legal_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_band_q  <= '0;
      output_band_q <= '0;
      run_done_q    <= 1'b0;
    end else if (snapshot) begin
      input_band_q  <= '0;
      output_band_q <= '0;
      run_done_q    <= 1'b0;
    end else begin
      input_band_q  <= input_band;
      output_band_q <= output_band;
      if (run_valid_q && grant_cycle && !grant_go) begin
        run_done_q <= 1'b1;
      end
    end
  end

  // EMM(k) on every active band: each request of band k or more between ports left free by
  // the multicast step has a port matched in a phase of band k or more
  always_comb begin
    emm_ok = 1'b1;
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (active_band[b] && !taken_input_q[i] && !taken_output_q[j]
              && (second_column[j][i] ? snap_ge2_q[b][j][i] : snap_ge_q[b][j][i])
              && ((input_band[i] >> b) == '0) && ((output_band[j] >> b) == '0)) begin
            emm_ok = 1'b0;
          end
        end
      end
    end
  end

  // Diagonal pairs of the run with a top-band request between ports that the multicast step
  // left free, and not held by the own previous result or the other engine's matching
  logic [IDX_W-1:0] diag_q;
  logic [NUM_PORTS-1:0][IDX_W-1:0] diag_output;
  port_vec_t diag_due_q;
  logic diag_step_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_q <= '0;
    end else if (snapshot) begin
      diag_q <= run_diag;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      diag_output[i] = IDX_W'(port_plus(PORT_W'(i), PORT_W'(diag_q), NUM_PORTS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_due_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        diag_due_q[i] <= first_cycle && run_valid_q && !taken_input_q[i]
            && !taken_output_q[diag_output[i]] && snap_ge_q[TOP][diag_output[i]][i]
            && !second_column[diag_output[i]][i];
      end
    end
  end

  // Each such pair is accepted in the first iteration
  always_comb begin
    diag_step_ok = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (diag_due_q[i] && !(accept_valid[i] && (accept_index[i] == diag_output[i]))) begin
        diag_step_ok = 1'b0;
      end
    end
  end

  // A run that ended uncut hands over a matching that is EMM on every active band
  `EMB_ASSERT(a_emm,
              (snapshot && run_valid_q && run_done_q && !cut_short_q && second_legal_q) |-> emm_ok)

  // The first iteration matches every due diagonal pair
  `EMB_ASSERT(a_diag_step, (run_cycle == RUN_W'(1)) |-> diag_step_ok)
`endif

endmodule
