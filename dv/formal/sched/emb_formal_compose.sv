// Service bound from the proved steps

module emb_formal_compose
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                            clk_i,
    input enq_notice_t                                                     enq_i,
    input head_stamp_t                                                     head_stamp_i,
    input logic                                                            flush_i,
    input logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_sample_i,
    input logic         [ NUM_PORTS-1:0]                                   fence_i,
    input logic         [ NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_i,
    input logic                                                            match_valid_i,
    input logic         [    PORT_W-1:0]                                   match_output_i,
    input logic                                                            mcast_taken_input_i,
    input logic                                                            mcast_taken_output_i,
    input plane_fence_e                                                    plane_fence_i,
    input weight_e                                                         weight_i,
    input logic         [MAX_THRESH-1:0][      AGE_W-1:0]                  wait_thresh_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned WAIT_W = AGE_W + 1;
  localparam int unsigned SPAN = 3 + 4 * NUM_PORTS;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned VOQ_CELLS_DEFAULT = 1024;

  // One window tracker is enough only while diagonal runs are at least three slots apart
  if (NUM_PORTS < 3) begin : g_size_check
    $error("emb_formal_compose needs NUM_PORTS of 3 or more");
  end

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Run the slot timer of the top level, which issues in phase 0 from slot 2 on
  logic [PHASE_W-1:0] phase_q;
  logic [  AGE_W-1:0] slot_q;
  logic               issue_enable_q;
  logic               issue;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      slot_q <= '0;
      issue_enable_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == AGE_W'(1)) begin
          issue_enable_q <= 1'b1;
        end
      end
    end
  end

  assign issue = issue_enable_q && (phase_q == '0);

  // Reset settings with an age limit chosen by the solver, 0 acting as 1, and the fence, the
  // weight and the wait thresholds set by commits
  logic [ AGE_W-1:0] age_limit_q;
  logic [WAIT_W-1:0] age_limit;
  logic [WAIT_W-1:0] bound;
  cfg_t              cfg;

  always_ff @(posedge clk_i) begin
    age_limit_q <= age_limit_q;
  end

  assign age_limit = (age_limit_q == '0) ? WAIT_W'(1) : WAIT_W'(age_limit_q);
  assign bound = age_limit + WAIT_W'(SPAN);

  always_comb begin
    cfg = CFG_RESET;
    cfg.age_limit = age_limit_q;
    cfg.plane_fence = plane_fence_i;
    cfg.weight = weight_i;
    cfg.wait_thresh = wait_thresh_i;
  end

  // Commit timing of the fence, the weight and the wait thresholds
  `include "emb_formal_commit_timing.svh"

  // The target queue is chosen by the solver and never changes
  logic [  IDX_W-1:0] target_input_q;
  logic [  IDX_W-1:0] target_output_q;
  logic [CLASS_W-1:0] target_cls_q;

  always_ff @(posedge clk_i) begin
    target_input_q  <= target_input_q;
    target_output_q <= target_output_q;
    target_cls_q    <= target_cls_q;
  end

  // Request slice of the target input, matched by a free engine result
  xfer_t                             grant;
  logic                              keep;
  logic  [NUM_PORTS-1:0][BAND_W-1:0] req_band;
  logic  [NUM_PORTS-1:0][BAND_W-1:0] req_band2;

  emb_rb_slice #(
      .NUM_PORTS(NUM_PORTS)
  ) u_slice (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase_q),
      .slot_i        (slot_q),
      .age_limit_i   (cfg.age_limit),
      .thresh_count_next_i(cfg.thresh_count),
      .thresh_next_i      (cfg.thresh),
      .plane_fence_next_i (cfg.plane_fence),
      .weight_next_i      (cfg.weight),
      .wait_thresh_next_i (cfg.wait_thresh),
      .enq_i         (enq_i),
      .head_stamp_i  (head_stamp_i),
      .flush_i       (flush_i),
      .pause_i       (pause_i),
      .held_sample_i (held_sample_i),
      .fence_i       (fence_i),
      .can_take_i    (can_take_i),
      .issue_i       (issue),
      .match_valid_i (match_valid_i),
      .match_output_i(match_output_i),
      .match_output_next_i(match_output_i),
      .grant_o       (grant),
      .keep_o        (keep),
      .promoted_o    (),
      .req_band_o    (req_band),
      .req_band2_o   (req_band2)
  );

  // Notices, head stamps and matches name a real output
  always_comb begin
    assume (!enq_i.valid || (32'(enq_i.output_port) < NUM_PORTS));
    assume (!head_stamp_i.valid || (32'(head_stamp_i.output_port) < NUM_PORTS));
    assume (!match_valid_i || (32'(match_output_i) < NUM_PORTS));
  end

  // A port takes one cell per slot, and a notice comes in the odd cycle after the cell's
  // last row is written, so notices are odd cycles at least 8 apart
  logic [2:0] enq_wait_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enq_wait_q <= '0;
    end else if (enq_i.valid && !enq_i.mcast) begin
      enq_wait_q <= 3'd7;
    end else if (enq_wait_q != '0) begin
      enq_wait_q <= enq_wait_q - 1'b1;
    end
  end

  always_comb begin
    assume (!enq_i.valid || (phase_q[0] && (enq_wait_q == '0)));
  end

  // The input buffer holds at most 1,024 cells, so a notice never takes a count past it
  always_comb begin
    assume (!enq_i.valid || enq_i.mcast || (32'(u_slice.enq_base_cocc) < VOQ_CELLS_DEFAULT));
  end

  // The input buffer sends a head stamp after an issue that moved cells of a queue, once, in
  // a later phase of the same slot, and names that queue
  logic               moved_q;
  logic [ PORT_W-1:0] moved_output_q;
  logic [CLASS_W-1:0] moved_cls_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
      moved_output_q <= '0;
      moved_cls_q <= '0;
    end else if (phase_q == '0) begin
      moved_q <= issue && (grant.count != 2'd0);
      moved_output_q <= grant.output_port;
      moved_cls_q <= grant.cls;
    end else if (head_stamp_i.valid) begin
      moved_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!head_stamp_i.valid || ((phase_q != '0) && moved_q
            && (head_stamp_i.output_port == moved_output_q) && (head_stamp_i.cls == moved_cls_q)));
  end

  // The target cell becomes committed head in slot X0, either by a notice that finds the
  // queue with no committed cell or by an issue that moves the head before it
  logic              head_notice;
  logic              head_issue;
  logic              became_head;
  logic              active_q;
  logic [ AGE_W-1:0] start_slot_q;
  logic              served;
  logic              served_q;
  logic              waiting;
  logic [WAIT_W-1:0] waited_q;

  assign head_notice = enq_i.valid && !enq_i.mcast && !flush_i
      && (enq_i.output_port == PORT_W'(target_output_q)) && (enq_i.cls == target_cls_q)
      && (u_slice.cocc_q[target_output_q][target_cls_q] == '0);
  assign head_issue = (grant.count != 2'd0) && (grant.output_port == PORT_W'(target_output_q))
      && (grant.cls == target_cls_q)
      && (u_slice.cocc_q[target_output_q][target_cls_q] > OCC_W'(grant.count));
  assign became_head = !active_q && (head_notice || head_issue);

  // An issue of the target class on the target pair moves the target cell
  assign served = active_q && (grant.count != 2'd0)
      && (grant.output_port == PORT_W'(target_output_q)) && (grant.cls == target_cls_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      start_slot_q <= '0;
      served_q <= 1'b0;
    end else if (became_head) begin
      active_q <= 1'b1;
      start_slot_q <= slot_q;
    end else if (served) begin
      served_q <= 1'b1;
    end
  end

  // Count the slots waited, wider than the stamps because the bound can pass 1,023
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else if (became_head) begin
      waited_q <= WAIT_W'(phase_q == PHASE_W'(SLOT_CYCLES - 1));
    end else if (waiting && !served && (phase_q == PHASE_W'(SLOT_CYCLES - 1))) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  assign waiting = active_q && !served_q;

  // Held pause of the matched output, which the slice registers in phase 7 for the issue
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] held_sample_q;

  always_ff @(posedge clk_i) begin
    held_sample_q <= held_sample_i;
  end

  // Conditions of the bound while the target waits: its class is not paused and has room for
  // two credits in its head bank, so the slice's own copy of the check is high whatever the
  // credit turn, no multicast step takes its input or output, and its input is not flushed
  logic target_promoted;
  logic target_eligible;

  assign target_promoted = u_slice.promoted_q[target_output_q][target_cls_q];
  assign target_eligible = target_promoted && !held_sample_q[target_output_q][target_cls_q]
      && !fence_i[target_output_q]
      && can_take_i[target_output_q][u_slice.head_q[target_output_q][target_cls_q]][target_cls_q];

  always_comb begin
    if (waiting) begin
      assume (!pause_i[target_output_q][target_cls_q]);
      assume (!held_sample_i[target_output_q][target_cls_q]);
      assume (!fence_i[target_output_q]);
      assume (can_take_i[target_output_q][u_slice.head_q[target_output_q][target_cls_q]]
                        [target_cls_q]);
      assume (!mcast_taken_input_i);
      assume (!mcast_taken_output_i);
      assume (!flush_i);
    end
  end

  // Open a window at each snapshot of a run on the pair's diagonal that sees the pair in
  // band 5 with its ports free of multicast. The window covers the issues of the run's
  // slot and the next two.
  logic [IDX_W-1:0] pair_diag;
  logic             diag_due;
  logic             pair_match;
  logic             counted;
  logic             window_q;
  logic [      1:0] window_issues_q;
  logic             window_hit_q;
  logic             window_counted_q;
  logic             window_close;
  logic             window_kept;

  assign pair_diag = target_output_q - target_input_q;
  assign diag_due = issue_enable_q && (phase_q == PHASE_W'(SLOT_CYCLES - 1))
      && (IDX_W'(slot_q + 1'b1) == pair_diag)
      && (req_band[target_output_q] == BAND_TOP) && !mcast_taken_input_i && !mcast_taken_output_i;
  assign pair_match = issue && match_valid_i && (match_output_i == PORT_W'(target_output_q));
  assign counted = waiting && (waited_q >= age_limit + 1'b1);
  assign window_close = window_q && issue && (window_issues_q == 2'd2);
  assign window_kept = !window_close || window_hit_q || pair_match;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
      window_issues_q <= '0;
      window_hit_q <= 1'b0;
      window_counted_q <= 1'b0;
    end else if (diag_due) begin
      window_q <= 1'b1;
      window_issues_q <= '0;
      window_hit_q <= 1'b0;
      window_counted_q <= counted;
    end else if (window_q && issue) begin
      window_issues_q <= window_issues_q + 1'b1;
      window_hit_q <= window_hit_q || pair_match;
      if (window_issues_q == 2'd2) begin
        window_q <= 1'b0;
        window_counted_q <= 1'b0;
      end
    end
  end

  // Assume the diagonal step in the form that formal-diag-step proves it, carried to the
  // issue: the first iteration matches the pair, or the engine's own previous matching
  // (issued in the run's slot) or the other engine's run (issued one slot later) holds it,
  // and kept work carries the pair into the issued matching
  always @(posedge clk_i) begin
    if (rst_n) begin
      l_diag_issue : assume (window_kept);
    end
  end

  // Check the class rotation step again here, which is as fast as assuming it
  emb_formal_rotation_step u_rotation (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .output_i  (PORT_W'(target_output_q)),
      .cls_i     (target_cls_q),
      .flush_i   (flush_i),
      .promoted_i(target_promoted),
      .eligible_i(target_eligible),
      .pointer_i (u_slice.rr_q[target_output_q]),
      .grant_i   (grant)
  );

  // Count the windows opened and closed since the target became head, from the first
  // snapshot that follows its promotion
  logic [COUNT_W-1:0] opened_q;
  logic [COUNT_W-1:0] closed_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= '0;
      closed_q <= '0;
    end else if (became_head) begin
      opened_q <= '0;
      closed_q <= '0;
    end else begin
      if (diag_due && counted) begin
        opened_q <= opened_q + 1'b1;
      end
      if (window_close && window_counted_q) begin
        closed_q <= closed_q + 1'b1;
      end
    end
  end

  // Expected windows: one for every diagonal slot from X0 + age limit + 2 on whose snapshot
  // has been taken, and the last of them still open until its third issue
  logic [COUNT_W-1:0] opened_expected;
  logic               open_expected;

  always_comb begin
    opened_expected = '0;
    open_expected   = 1'b0;
    for (int unsigned offset = 2; offset <= SPAN; offset++) begin
      if ((waited_q >= age_limit + WAIT_W'(offset))
          && (IDX_W'(start_slot_q) + IDX_W'(age_limit) + IDX_W'(offset) == pair_diag)) begin
        opened_expected = opened_expected + 1'b1;
        if ((waited_q < age_limit + WAIT_W'(offset + 2))
            || ((waited_q == age_limit + WAIT_W'(offset + 2)) && (phase_q == '0))) begin
          open_expected = 1'b1;
        end
      end
    end
  end

  // Invariants that carry the bound through induction
  logic               window_ok;
  logic               count_ok;
  logic               promoted_ok;
  logic               stamp_ok;
  logic               moved_ok;
  logic               request_ok;
  logic               timer_ok;
  logic [  AGE_W-1:0] target_stamp;
  logic [  AGE_W-1:0] target_age;
  logic [PHASE_W-1:0] sweep_phase;

  assign target_stamp = u_slice.stamp_q[target_output_q][target_cls_q];
  assign sweep_phase  = PHASE_W'(target_cls_q);

  // Stored threshold bands stay below the promoted band
  logic bands_ok;

  always_comb begin
    bands_ok = 1'b1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (u_slice.band_q[j][c] >= BAND_TOP) begin
          bands_ok = 1'b0;
        end
      end
    end
  end

  assign timer_ok = (issue_enable_q || (slot_q <= AGE_W'(1)))
      && (!waiting || issue_enable_q || (waited_q <= WAIT_W'(slot_q)))
      && (!waiting || (slot_q == start_slot_q + AGE_W'(waited_q)))
      && (!window_q || issue_enable_q);

  assign window_ok = !window_q || ((window_issues_q <= 2'd2)
      && ((phase_q == '0) || (window_issues_q != '0))
      && (IDX_W'(slot_q) - pair_diag == IDX_W'(window_issues_q) - IDX_W'(phase_q != '0)));

  assign count_ok = !waiting || ((opened_q == opened_expected)
      && ((window_q && window_counted_q) == open_expected)
      && (closed_q == opened_q - COUNT_W'(window_q && window_counted_q))
      && (3'(u_rotation.passed_q) >= closed_q + COUNT_W'(window_q && window_counted_q
                                                          && window_hit_q)));

  assign promoted_ok = !waiting || (waited_q < age_limit + 1'b1)
      || ((waited_q == age_limit + 1'b1) && (phase_q <= sweep_phase))
      || target_promoted;

  // A head not promoted after the sweep of slot X0 + 1 ages one slot per slot from below the
  // limit, so the sweep of slot X0 + age limit + 1 promotes it
  assign target_age = slot_q - target_stamp;
  assign stamp_ok = !waiting || target_promoted || (waited_q == '0)
      || ((WAIT_W'(target_age) + 1'b1 >= waited_q)
          && ((phase_q <= sweep_phase) || (WAIT_W'(target_age) < age_limit)));

  assign moved_ok = !waiting || (waited_q == '0) || ((waited_q == WAIT_W'(1)) && (phase_q == '0))
      || (!(moved_q && (moved_output_q == PORT_W'(target_output_q))
            && (moved_cls_q == target_cls_q))
          && !(u_slice.moved_valid_q && (u_slice.moved_output_q == target_output_q)
               && (u_slice.moved_cls_q == target_cls_q)));

  assign request_ok = !waiting || (waited_q < age_limit + 1'b1)
      || ((waited_q == age_limit + 1'b1) && (phase_q <= PHASE_W'(NUM_CLASSES)))
      || (req_band[target_output_q] == BAND_TOP);

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_service_bound : assert (!(waiting && issue && (waited_q == bound) && !served));
      a_wait_within :
      assert (!waiting || (waited_q < bound) || ((waited_q == bound) && (phase_q == '0)));
      a_cocc_held : assert (!waiting || (u_slice.cocc_q[target_output_q][target_cls_q] != '0));
      a_counted_active : assert (!window_counted_q || active_q);
      a_timer : assert (timer_ok);
      a_window : assert (window_ok);
      a_count : assert (count_ok);
      a_promoted : assert (promoted_ok);
      a_stamp : assert (stamp_ok);
      a_moved : assert (moved_ok);
      a_request : assert (request_ok);
      a_bands : assert (bands_ok);
    end
  end

  // Reach an issue of the promoted target after its pair was issued another class, one
  // within two slots of the bound, one at a longer age limit, and one under the wait weight
  logic served_wait;

  assign served_wait = served && target_promoted && (weight_q == WEIGHT_WAIT) &&
      (u_rotation.passed_q != '0);

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_served_promoted : cover (served && target_promoted && (u_rotation.passed_q != '0));
      c_served_late : cover (served && (waited_q + 2'd2 >= bound));
      c_served_limit_4 : cover (served && target_promoted && (age_limit_q == AGE_W'(4)));
      c_served_wait : cover (served_wait);
    end
  end

  logic unused_signals;

  assign unused_signals = ^{keep, req_band2};

endmodule
