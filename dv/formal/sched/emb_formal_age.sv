// Age bound harness around the engine pair

module emb_formal_age
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                            clk_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2_i,
    input logic [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input logic [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input logic [NUM_PORTS-1:0]                            drained_i,
    input logic                                            mark_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned TOP = int'(BAND_TOP) - 1;

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The target pair is chosen by the solver and never changes
  logic [IDX_W-1:0] target_input_q;
  logic [IDX_W-1:0] target_output_q;

  always_ff @(posedge clk_i) begin
    target_input_q  <= target_input_q;
    target_output_q <= target_output_q;
  end

  // Requests: a band of the two thresholds active at reset or the promoted band, and a
  // second band never above the band
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        assume (req_band2_i[i][j] <= req_band_i[i][j]);
        assume ((req_band_i[i][j] <= BAND_W'(CFG_RESET.thresh_count)) || (req_band_i[i][j] == BAND_TOP));
        assume ((req_band2_i[i][j] <= BAND_W'(CFG_RESET.thresh_count)) || (req_band2_i[i][j] == BAND_TOP));
      end
    end
  end

  // Service bound conditions: the target queue is promoted and eligible, so its pair
  // requests in the promoted band, and no multicast step takes its input or output
  always_comb begin
    assume (req_band_i[target_input_q][target_output_q] == BAND_TOP);
    assume (!mcast_taken_input_i[target_input_q]);
    assume (!mcast_taken_output_i[target_output_q]);
  end

  logic  [  PHASE_W-1:0]                            phase;
  logic  [    AGE_W-1:0]                            slot;
  logic                                             issue;
  logic  [          1:0][NUM_PORTS-1:0]             work_valid;
  logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output;
  logic  [          1:0][NUM_PORTS-1:0]             match_valid;
  logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output;
  logic                                             issued_valid_q;
  xfer_t [NUM_PORTS-1:0]                            issued_xfer_q;
  logic  [NUM_PORTS-1:0]                            issued_keep_q;

  emb_formal_engine_pair #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pair (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (CFG_RESET),
      .req_band_i          (req_band_i),
      .req_band2_i         (req_band2_i),
      .mcast_taken_input_i (mcast_taken_input_i),
      .mcast_taken_output_i(mcast_taken_output_i),
      .issued_valid_i      (issued_valid_q),
      .issued_xfer_i       (issued_xfer_q),
      .issued_keep_i       (issued_keep_q),
      .phase_o             (phase),
      .slot_o              (slot),
      .issue_o             (issue),
      .work_valid_o        (work_valid),
      .work_output_o       (work_output),
      .match_valid_o       (match_valid),
      .match_output_o      (match_output)
  );

  // Keep each engine's snapshot of the run being issued
  logic [1:0][NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] snap_req_q;
  logic [1:0][NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] issued_req_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      snap_req_q   <= '0;
      issued_req_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if ((slot[0] != e[0]) && (phase == PHASE_W'(SLOT_CYCLES - 1))) begin
          snap_req_q[e]   <= req_band_i;
          issued_req_q[e] <= snap_req_q[e];
        end
      end
    end
  end

  // Issue the engine's matching as the request builder does. A pair may be found drained,
  // except one whose request was in the promoted band, which moves a cell by the conditions.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= 1'b0;
      issued_xfer_q  <= '0;
      issued_keep_q  <= '0;
    end else begin
      issued_valid_q <= issue;
      for (int i = 0; i < NUM_PORTS; i++) begin
        issued_xfer_q[i] <= '0;
        issued_keep_q[i] <= 1'b0;
        if (issue && match_valid[slot[0]][i]) begin
          issued_xfer_q[i].matched <= 1'b1;
          issued_xfer_q[i].output_port <= match_output[slot[0]][i];
          if ((issued_req_q[slot[0]][i][match_output[slot[0]][i][IDX_W-1:0]] == BAND_TOP)
              || !drained_i[i]) begin
            issued_xfer_q[i].count <= 2'd1;
            issued_keep_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // An issued matching that holds the target pair serves it
  logic served;

  assign served = issue && match_valid[slot[0]][target_input_q]
      && (match_output[slot[0]][target_input_q] == PORT_W'(target_output_q));

  // Distance from one port index up to another, with wrap-around
  function automatic int distance(input int from, input int to);
    return (to >= from) ? to - from : to + int'(NUM_PORTS) - from;
  endfunction

  logic [1:0] refused;
  logic [1:0] work_has;

  for (genvar engine = 0; engine < 2; engine++) begin : g_step
    logic [3:0] run_cycle;
    logic [IDX_W-1:0] grant_read_q;
    logic [IDX_W-1:0] accept_read_q;
    logic request_q;
    logic [NUM_PORTS-1:0] top_move;
    logic [IDX_W-1:0] target_match;
    logic target_matched;
    int moved_distance;
    int read_distance;
    logic step_ok;
    logic masked_ok;
    logic work_has_q;
    logic kept_ok;

    assign run_cycle = {slot[0] != engine[0], phase};

    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        top_move[i] = u_pair.g_engine[engine].u_engine.move_valid_d[i]
            && u_pair.g_engine[engine].u_engine.move_band_d[i][TOP];
      end
    end

    // Keep the top-band pointers and the target's request as the first iteration sees them
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        grant_read_q <= '0;
        accept_read_q <= '0;
        request_q <= 1'b0;
      end else if (run_cycle == 4'd0) begin
        grant_read_q <= u_pair.g_engine[engine].u_engine.grant_ptr_q[TOP][target_output_q];
        accept_read_q <= u_pair.g_engine[engine].u_engine.accept_ptr_q[TOP][target_input_q];
        request_q <= u_pair.g_engine[engine].u_engine.run_valid_q
            && u_pair.g_engine[engine].u_engine.effective_ge[TOP][target_output_q][target_input_q];
      end
    end

    // Compare the target input's new accept pointer with the one the run read
    assign target_match = u_pair.g_engine[engine].u_engine.final_output[target_input_q];
    assign target_matched = u_pair.g_engine[engine].u_engine.final_valid[target_input_q]
        && (target_match == target_output_q);
    assign moved_distance = distance(
        (int'(target_match) == NUM_PORTS - 1) ? 0 : int'(target_match) + 1, int'(target_output_q)
    );
    assign read_distance = distance(int'(accept_read_q), int'(target_output_q));

    // A run whose first iteration finds the output's pointer at the target input matches the
    // pair, or leaves that pointer alone and moves the input's pointer strictly closer
    always_comb begin
      step_ok = 1'b1;
      refused[engine] = request_q && (grant_read_q == target_input_q) && !target_matched;
      if (refused[engine]) begin
        if (!top_move[target_input_q] || (moved_distance >= read_distance)) begin
          step_ok = 1'b0;
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (top_move[i] && (u_pair.g_engine[engine].u_engine.final_output[i] == target_output_q)) begin
            step_ok = 1'b0;
          end
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_n && (run_cycle == 4'd15)) begin
        a_pointer_step : assert (step_ok);
        c_refused : cover (refused[engine]);
      end
    end

    // A run that sees no promoted request from the target pair runs beside a matching that
    // holds it: its own previous one, issued in this cycle, or the other engine's work
    assign work_has[engine] = work_valid[engine][target_input_q]
        && (work_output[engine][target_input_q] == PORT_W'(target_output_q));

    always_comb begin
      masked_ok = 1'b1;
      if (issue && (run_cycle == 4'd0) && u_pair.g_engine[engine].u_engine.run_valid_q
          && !u_pair.g_engine[engine].u_engine.effective_ge[TOP][target_output_q][target_input_q]
          && !served && !work_has[1-engine]) begin
        masked_ok = 1'b0;
      end
    end

    // Work that holds the target pair keeps it to the end of the run, and the result holds it
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        work_has_q <= 1'b0;
      end else begin
        work_has_q <= work_has[engine];
      end
    end

    assign kept_ok = !work_has_q || ((run_cycle == 4'd0)
        ? (match_valid[engine][target_input_q]
           && (match_output[engine][target_input_q] == PORT_W'(target_output_q)))
        : work_has[engine]);

    always @(posedge clk_i) begin
      if (rst_n) begin
        a_masked_served : assert (masked_ok);
        a_work_kept : assert (kept_ok);
      end
    end
  end

  // Reach an issue of the target pair by an engine whose pointer had refused it before
  logic refused_before_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      refused_before_q <= 1'b0;
    end else if ((refused != '0) && (phase == PHASE_W'(SLOT_CYCLES - 1))) begin
      refused_before_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_promoted_issued : cover (refused_before_q && served);
    end
  end

`ifdef AGE_LOOP
  // Whole engine state, compared at the start of every engine A run
  logic [2047:0] state;

  assign state = 2048'({
    u_pair.g_engine[0].u_engine.other_finished_q,
    u_pair.g_engine[0].u_engine.snap_ge_q,
    u_pair.g_engine[0].u_engine.snap_ge2_q,
    u_pair.g_engine[0].u_engine.run_valid_q,
    u_pair.g_engine[0].u_engine.thresh_count_q,
    u_pair.g_engine[0].u_engine.band_cap_q,
    u_pair.g_engine[0].u_engine.total_cap_q,
    u_pair.g_engine[0].u_engine.accept_go_q,
    u_pair.g_engine[0].u_engine.iter_band_q,
    u_pair.g_engine[0].u_engine.iter_first_q,
    u_pair.g_engine[0].u_engine.grant_onehot_q,
    u_pair.g_engine[0].u_engine.input_matched_q,
    u_pair.g_engine[0].u_engine.output_matched_q,
    u_pair.g_engine[0].u_engine.input_busy_q,
    u_pair.g_engine[0].u_engine.output_busy_q,
    u_pair.g_engine[0].u_engine.work_output_q,
    u_pair.g_engine[0].u_engine.move_valid_q,
    u_pair.g_engine[0].u_engine.move_band_q,
    u_pair.g_engine[0].u_engine.phase_band_q,
    u_pair.g_engine[0].u_engine.phase_iter_q,
    u_pair.g_engine[0].u_engine.total_iter_q,
    u_pair.g_engine[0].u_engine.cut_short_q,
    u_pair.g_engine[0].u_engine.grant_ptr_q,
    u_pair.g_engine[0].u_engine.accept_ptr_q,
    u_pair.g_engine[0].u_engine.result_valid_q,
    u_pair.g_engine[0].u_engine.result_output_q,
    u_pair.g_engine[0].u_engine.result_move_valid_q,
    u_pair.g_engine[0].u_engine.result_move_band_q,
    u_pair.g_engine[1].u_engine.other_finished_q,
    u_pair.g_engine[1].u_engine.snap_ge_q,
    u_pair.g_engine[1].u_engine.snap_ge2_q,
    u_pair.g_engine[1].u_engine.run_valid_q,
    u_pair.g_engine[1].u_engine.thresh_count_q,
    u_pair.g_engine[1].u_engine.band_cap_q,
    u_pair.g_engine[1].u_engine.total_cap_q,
    u_pair.g_engine[1].u_engine.accept_go_q,
    u_pair.g_engine[1].u_engine.iter_band_q,
    u_pair.g_engine[1].u_engine.iter_first_q,
    u_pair.g_engine[1].u_engine.grant_onehot_q,
    u_pair.g_engine[1].u_engine.input_matched_q,
    u_pair.g_engine[1].u_engine.output_matched_q,
    u_pair.g_engine[1].u_engine.input_busy_q,
    u_pair.g_engine[1].u_engine.output_busy_q,
    u_pair.g_engine[1].u_engine.work_output_q,
    u_pair.g_engine[1].u_engine.move_valid_q,
    u_pair.g_engine[1].u_engine.move_band_q,
    u_pair.g_engine[1].u_engine.phase_band_q,
    u_pair.g_engine[1].u_engine.phase_iter_q,
    u_pair.g_engine[1].u_engine.total_iter_q,
    u_pair.g_engine[1].u_engine.cut_short_q,
    u_pair.g_engine[1].u_engine.grant_ptr_q,
    u_pair.g_engine[1].u_engine.accept_ptr_q,
    u_pair.g_engine[1].u_engine.result_valid_q,
    u_pair.g_engine[1].u_engine.result_output_q,
    u_pair.g_engine[1].u_engine.result_move_valid_q,
    u_pair.g_engine[1].u_engine.result_move_band_q,
    issued_valid_q,
    issued_xfer_q,
    issued_keep_q,
    snap_req_q,
    issued_req_q
  });

  // The solver marks one start of an engine A run. The same state found later, with the
  // target never served in between, repeats forever under the same requests.
  logic          loop_point;
  logic          marked_q;
  logic          served_q;
  logic [2047:0] saved_q;

  assign loop_point = issue && (slot[0] == 1'b0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= 1'b0;
      served_q <= 1'b0;
      saved_q  <= '0;
    end else begin
      if (loop_point && mark_i && !marked_q) begin
        marked_q <= 1'b1;
        saved_q  <= state;
        served_q <= served;
      end else if (marked_q && served) begin
        served_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_no_starved_loop : assert (!(marked_q && loop_point && !served_q && (state == saved_q)));
    end
  end

`endif

endmodule
