// Service bound harness around one request slice and the engine pair

module emb_formal_service
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                          clk_i,
    input enq_notice_t                                                   enq_i,
    input head_stamp_t                                                   head_stamp_i,
    input logic                                                          flush_i,
    input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_sample_i,
    input logic        [NUM_PORTS-1:0]                                   fence_i,
    input logic        [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_i,
    input logic        [NUM_PORTS-1:0]                                   mcast_taken_input_i,
    input logic        [NUM_PORTS-1:0]                                   mcast_taken_output_i,
    input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0][     BAND_W-1:0] other_band_i,
    input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0][     BAND_W-1:0] other_band2_i,
    input logic        [NUM_PORTS-1:0]                                   other_drained_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned TOP = int'(BAND_TOP) - 1;
  localparam int unsigned AGE_LIMIT = 1;
  localparam int unsigned PERIOD = (NUM_PORTS >= 3) ? NUM_PORTS : 4;
  localparam int unsigned BOUND = AGE_LIMIT + 3 + 4 * PERIOD;

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Reset settings with the smallest age limit
  cfg_t cfg;

  always_comb begin
    cfg = CFG_RESET;
    cfg.age_limit = AGE_W'(AGE_LIMIT);
  end

  logic  [  PHASE_W-1:0]                            phase;
  logic  [    AGE_W-1:0]                            slot;
  logic  [   PORT_W-1:0]                            slot_diag;
  logic                                             issue;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2;
  logic  [NUM_PORTS-1:0][   BAND_W-1:0]             target_band;
  logic  [NUM_PORTS-1:0][   BAND_W-1:0]             target_band2;
  xfer_t                                            grant;
  logic                                             keep;
  logic                                             xfer_valid_q;
  xfer_t [NUM_PORTS-1:0]                            xfer_q;
  logic  [NUM_PORTS-1:0]                            keep_q;
  logic  [          1:0][NUM_PORTS-1:0]             work_valid;
  logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output;
  logic  [          1:0][NUM_PORTS-1:0]             engine_valid;
  logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_output;
  logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_output_next;

  // The target queue is chosen by the solver and never changes
  logic  [    IDX_W-1:0]                            target_input_q;
  logic  [    IDX_W-1:0]                            target_output_q;
  logic  [  CLASS_W-1:0]                            target_cls_q;

  always_ff @(posedge clk_i) begin
    target_input_q  <= target_input_q;
    target_output_q <= target_output_q;
    target_cls_q    <= target_cls_q;
  end

  // The request slice of the target input
  emb_rb_slice #(
      .NUM_PORTS(NUM_PORTS)
  ) u_slice (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .slot_i        (slot),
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
      .match_valid_i (engine_valid[slot[0]][target_input_q]),
      .match_output_i(engine_output[slot[0]][target_input_q]),
      .match_output_next_i(engine_output_next[!slot[0]][target_input_q]),
      .grant_o       (grant),
      .keep_o        (keep),
      .promoted_o    (),
      .req_band_o    (target_band),
      .req_band2_o   (target_band2)
  );

  // The other inputs request freely: bands 0 to 5, and a second band never above the band,
  // because it is the band after a loss
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        assume (other_band_i[i][j] <= BAND_TOP);
        assume (other_band2_i[i][j] <= other_band_i[i][j]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (IDX_W'(i) == target_input_q) begin
        req_band[i]  = target_band;
        req_band2[i] = target_band2;
      end else begin
        req_band[i]  = other_band_i[i];
        req_band2[i] = other_band2_i[i];
      end
    end
  end

  // Register the issued transfers as the request builder does. A pair of another input moves
  // a cell, or the solver finds it drained.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      xfer_valid_q <= 1'b0;
      xfer_q <= '0;
      keep_q <= '0;
    end else begin
      xfer_valid_q <= issue;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (IDX_W'(i) == target_input_q) begin
          xfer_q[i] <= grant;
          keep_q[i] <= keep;
        end else begin
          xfer_q[i] <= '0;
          keep_q[i] <= 1'b0;
          if (issue && engine_valid[slot[0]][i]) begin
            xfer_q[i].matched <= 1'b1;
            xfer_q[i].output_port <= engine_output[slot[0]][i];
            if (!other_drained_i[i]) begin
              xfer_q[i].count <= 2'd1;
              keep_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // The engine invariants, which the other engine proofs prove, are assumed
  emb_formal_engine_pair #(
      .NUM_PORTS(NUM_PORTS),
      .LEMMA    (1'b1)
  ) u_pair (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .req_band_i          (req_band),
      .req_band2_i         (req_band2),
      .mcast_taken_input_i (mcast_taken_input_i),
      .mcast_taken_output_i(mcast_taken_output_i),
      .issued_valid_i      (xfer_valid_q),
      .issued_xfer_i       (xfer_q),
      .issued_keep_i       (keep_q),
      .phase_o             (phase),
      .slot_o              (slot),
      .slot_diag_o         (slot_diag),
      .issue_o             (issue),
      .work_valid_o        (work_valid),
      .work_output_o       (work_output),
      .match_valid_o       (engine_valid),
      .match_output_o      (engine_output),
      .match_output_next_o (engine_output_next)
  );

  // Enqueue notices and head stamps name a real output
  always_comb begin
    assume (!enq_i.valid || (32'(enq_i.output_port) < NUM_PORTS));
    assume (!head_stamp_i.valid || (32'(head_stamp_i.output_port) < NUM_PORTS));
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
    assume (!enq_i.valid || (phase[0] && (enq_wait_q == '0)));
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
    end else if (phase == '0) begin
      moved_q <= issue && (grant.count != 2'd0);
      moved_output_q <= grant.output_port;
      moved_cls_q <= grant.cls;
    end else if (head_stamp_i.valid) begin
      moved_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!head_stamp_i.valid || ((phase != '0) && moved_q
            && (head_stamp_i.output_port == moved_output_q) && (head_stamp_i.cls == moved_cls_q)));
  end

  // The target cell is the one whose notice finds the target queue with no committed cell, so
  // it becomes committed head in that slot (X0), with that slot as its stamp
  logic             target_notice;
  logic             armed_q;
  logic             active_q;
  logic             target_bank_q;
  logic [AGE_W-1:0] start_slot_q;
  logic             watch;
  logic             target_bank;
  logic             served;
  logic             served_q;
  logic [AGE_W-1:0] waited;

  assign target_notice = !armed_q && enq_i.valid && !enq_i.mcast
      && (enq_i.output_port == PORT_W'(target_output_q)) && (enq_i.cls == target_cls_q)
      && (u_slice.cocc_q[target_output_q][target_cls_q] == '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      active_q <= 1'b0;
      target_bank_q <= 1'b0;
      start_slot_q <= '0;
    end else if (target_notice) begin
      armed_q <= 1'b1;
      active_q <= 1'b1;
      target_bank_q <= enq_i.bank;
      start_slot_q <= slot;
    end
  end

  // Watch the target from its notice until it is issued
  assign watch = target_notice || (active_q && !served_q);
  assign target_bank = target_notice ? enq_i.bank : target_bank_q;

  // Conditions of the bound: the target class is not paused and has room for two credits in
  // its head bank, so the slice's own copy of the check is high whatever the credit turn, no
  // multicast step takes the target input or output, and the target input is not flushed
  always_comb begin
    if (watch) begin
      assume (!pause_i[target_output_q][target_cls_q]);
      assume (!held_sample_i[target_output_q][target_cls_q]);
      assume (!fence_i[target_output_q]);
      assume (can_take_i[target_output_q][target_bank][target_cls_q]);
      assume (!mcast_taken_input_i[target_input_q]);
      assume (!mcast_taken_output_i[target_output_q]);
      assume (!flush_i);
    end
  end

  // Assume the steps that formal-diag-step and formal-class-rotation prove: the diagonal,
  // pointer move, masked request and kept work steps of both engines, and the class
  // rotation of the target pair
  for (genvar engine = 0; engine < 2; engine++) begin : g_step
    emb_formal_diag_steps #(
        .NUM_PORTS(NUM_PORTS),
        .ENGINE   (engine),
        .LEMMA    (1'b1)
    ) u_steps (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .phase_i             (phase),
        .slot_i              (slot),
        .issue_i             (issue),
        .req_band_i          (req_band),
        .mcast_taken_input_i (mcast_taken_input_i),
        .mcast_taken_output_i(mcast_taken_output_i),
        .work_valid_i        (work_valid),
        .work_output_i       (work_output),
        .match_valid_i       (engine_valid),
        .match_output_i      (engine_output),
        .issued_valid_i      (xfer_valid_q),
        .issued_keep_i       (keep_q),
        .effective_top_i     (u_pair.g_engine[engine].u_engine.effective_ge[TOP]),
        .grant_top_pointer_i (u_pair.g_engine[engine].u_engine.u_pointers.grant_ptr_q[TOP]),
        .accept_top_pointer_i(u_pair.g_engine[engine].u_engine.u_pointers.accept_ptr_q[TOP])
    );
  end

  // Held pause of the matched output, which the slice registers in phase 7 for the issue
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] held_sample_q;

  always_ff @(posedge clk_i) begin
    held_sample_q <= held_sample_i;
  end

  logic target_promoted;
  logic target_eligible;

  assign target_promoted = u_slice.promoted_q[target_output_q][target_cls_q];
  assign target_eligible = target_promoted && !held_sample_q[target_output_q][target_cls_q]
      && !fence_i[target_output_q]
      && can_take_i[target_output_q][u_slice.head_q[target_output_q][target_cls_q]][target_cls_q];

  emb_formal_rotation_step #(
      .LEMMA(1'b1)
  ) u_rotation (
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

  // An issue of the target class on the target pair moves the target cell
  assign served = active_q && grant.matched && (grant.output_port == PORT_W'(target_output_q))
      && (grant.cls == target_cls_q) && (grant.count != 2'd0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= 1'b0;
    end else if (served) begin
      served_q <= 1'b1;
    end
  end

  // The target is issued in phase 0 of slot X0 + BOUND or earlier
  assign waited = slot - start_slot_q;

  always @(posedge clk_i) begin
    if (rst_n && active_q && issue && (waited == AGE_W'(BOUND))) begin
      a_service_bound : assert (served || served_q);
    end
  end

  // Reach an issue of the target after its pair was issued another class, and the check
  always @(posedge clk_i) begin
    if (rst_n) begin
      c_served_rotated : cover (served && (u_rotation.passed_q != '0));
      c_bound_checked : cover (active_q && issue && (waited == AGE_W'(BOUND)));
    end
  end

  logic unused_signals;

  assign unused_signals = ^slot_diag;

endmodule
