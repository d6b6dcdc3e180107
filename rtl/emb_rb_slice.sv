// Request builder input slice

`include "emb_assert.svh"

module emb_rb_slice
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    localparam int unsigned OUT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic         [   PHASE_W-1:0]                                   phase_i,
    input  logic         [     AGE_W-1:0]                                   slot_i,
    input  logic         [     AGE_W-1:0]                                   age_limit_i,
    input  logic         [           2:0]                                   thresh_count_next_i,
    input  logic         [MAX_THRESH-1:0][      OCC_W-1:0]                  thresh_next_i,
    input  plane_fence_e                                                    plane_fence_next_i,
    input  weight_e                                                         weight_next_i,
    input  logic         [MAX_THRESH-1:0][      AGE_W-1:0]                  wait_thresh_next_i,
    input  enq_notice_t                                                     enq_i,
    input  head_stamp_t                                                     head_stamp_i,
    input  logic                                                            flush_i,
    input  logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input  logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_sample_i,
    input  logic         [ NUM_PORTS-1:0]                                   fence_i,
    input  logic         [ NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_i,
    input  logic                                                            issue_i,
    input  logic                                                            match_valid_i,
    input  logic         [    PORT_W-1:0]                                   match_output_i,
    input  logic         [    PORT_W-1:0]                                   match_output_next_i,
    output xfer_t                                                           grant_o,
    output logic                                                            keep_o,
    output logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  promoted_o,
    output logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  head_bank_o,
    output logic         [ NUM_PORTS-1:0][     BAND_W-1:0]                  req_band_o,
    output logic         [ NUM_PORTS-1:0][     BAND_W-1:0]                  req_band2_o
);

  localparam int unsigned SWEEP_PHASES = 4;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);

  // Count the active thresholds that a value reaches
  function automatic logic [BAND_W-1:0] thresholds_reached(
      input logic [OCC_W-1:0] value, input logic [2:0] thresh_count,
      input logic [MAX_THRESH-1:0][OCC_W-1:0] thresh);
    logic [BAND_W-1:0] band;
    band = '0;
    for (int k = 0; k < MAX_THRESH; k++) begin
      if ((k < int'(thresh_count)) && (value >= thresh[k])) begin
        band = band + 1'b1;
      end
    end
    return band;
  endfunction

  // Band of an occupancy under the active thresholds
  function automatic logic [BAND_W-1:0] band_of(input logic [OCC_W-1:0] occupancy,
                                                input logic [2:0] thresh_count,
                                                input logic [MAX_THRESH-1:0][OCC_W-1:0] thresh);
    return (occupancy != '0) ? thresholds_reached(occupancy, thresh_count, thresh) : BAND_NONE;
  endfunction

  // Band after the queue loses the most cells one pair can move: two, or one on a single plane
  function automatic logic [BAND_W-1:0] band2_of(
      input logic [OCC_W-1:0] occupancy, input logic [2:0] thresh_count,
      input logic [MAX_THRESH-1:0][OCC_W-1:0] thresh, input logic single_plane);
    logic [OCC_W-1:0] remaining;
    if (single_plane) begin
      remaining = (occupancy != '0) ? occupancy - OCC_W'(1) : '0;
    end else begin
      remaining = (occupancy > OCC_W'(2)) ? occupancy - OCC_W'(2) : '0;
    end
    return band_of(remaining, thresh_count, thresh);
  endfunction

  // Tell whether a queue keeps a cell after the largest drain of one pair
  function automatic logic beyond_drain(input logic [OCC_W-1:0] occupancy,
                                        input logic single_plane);
    return single_plane ? (occupancy > OCC_W'(1)) : (occupancy > OCC_W'(2));
  endfunction

  // Copy the active thresholds, weight and fence. Each copy loads from the control block's next
  // state, so it holds the active value in every cycle, the issue of the commit cycle included,
  // and the issue step starts at a flop of the slice rather than at the shared register.
  logic         [           2:0]            thresh_count_q;
  logic         [MAX_THRESH-1:0][OCC_W-1:0] thresh_q;
  plane_fence_e                             plane_fence_q;
  weight_e                                  weight_q;
  logic         [MAX_THRESH-1:0][AGE_W-1:0] wait_thresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_count_q <= CFG_RESET.thresh_count;
      thresh_q       <= CFG_RESET.thresh;
      plane_fence_q  <= CFG_RESET.plane_fence;
      weight_q       <= CFG_RESET.weight;
      wait_thresh_q  <= CFG_RESET.wait_thresh;
    end else begin
      thresh_count_q <= thresh_count_next_i;
      thresh_q       <= thresh_next_i;
      plane_fence_q  <= plane_fence_next_i;
      weight_q       <= weight_next_i;
      wait_thresh_q  <= wait_thresh_next_i;
    end
  end

  // Decode the fence
  logic [NUM_PLANES-1:0] plane_open;
  logic                  single_plane;

  assign plane_open   = planes_in_use(plane_fence_q);
  assign single_plane = (plane_open != '1);

  // Decode the weight
  logic                             wait_weight;
  logic [MAX_THRESH-1:0][OCC_W-1:0] wait_thresh;
  logic [    BAND_W-1:0]            wait_band_new;

  assign wait_weight = (weight_q == WEIGHT_WAIT);

  always_comb begin
    for (int k = 0; k < MAX_THRESH; k++) begin
      wait_thresh[k] = OCC_W'(wait_thresh_q[k]);
    end
  end

  // Wait band of a head that has just arrived
  assign wait_band_new = thresholds_reached('0, thresh_count_q, wait_thresh);

  // Committed state per (output, class)
  logic [      OCC_W-1:0]                   cocc_q             [NUM_PORTS] [NUM_CLASSES];
  logic                                     head_q             [NUM_PORTS] [NUM_CLASSES];
  logic [     BAND_W-1:0]                   band_q             [NUM_PORTS] [NUM_CLASSES];
  logic [     BAND_W-1:0]                   band2_q            [NUM_PORTS] [NUM_CLASSES];
  logic [      AGE_W-1:0]                   stamp_q            [NUM_PORTS] [NUM_CLASSES];
  logic                                     promoted_q         [NUM_PORTS] [NUM_CLASSES];

  // Class pointer per output for ties in the promoted band
  logic [    CLASS_W-1:0]                   rr_q               [NUM_PORTS];

  // Queue moved by this slot's issue
  logic                                     moved_valid_q;
  logic [      OUT_W-1:0]                   moved_output_q;
  logic [    CLASS_W-1:0]                   moved_cls_q;

  // Matched output's state as the issue will see it, registered in phase 7
  logic [NUM_CLASSES-1:0][       OCC_W-1:0] matched_cocc_q;
  logic [NUM_CLASSES-1:0]                   matched_head_q;
  logic [NUM_CLASSES-1:0][      BAND_W-1:0] matched_band_q;
  logic [NUM_CLASSES-1:0]                   matched_promoted_q;
  logic [    CLASS_W-1:0]                   matched_rr_q;
  logic [NUM_CLASSES-1:0]                   matched_pause_q;

  // Issue step
  logic                                     issue_hit;
  logic [      OUT_W-1:0]                   issue_output;
  logic [NUM_CLASSES-1:0][       OCC_W-1:0] issue_cocc;
  logic [NUM_CLASSES-1:0]                   issue_head;
  logic [NUM_CLASSES-1:0][      BAND_W-1:0] issue_stored;
  logic [NUM_CLASSES-1:0][      BAND_W-1:0] issue_computed;
  logic [NUM_CLASSES-1:0][      BAND_W-1:0] issue_early;
  logic [NUM_CLASSES-1:0][      BAND_W-1:0] issue_band;
  logic [NUM_CLASSES-1:0][     CLASS_W-1:0] issue_rank;
  logic [NUM_CLASSES-1:0]                   issue_eligible;
  logic                                     issue_any;
  logic [    CLASS_W-1:0]                   issue_cls;
  logic [     BAND_W-1:0]                   issue_best_band;
  logic [NUM_CLASSES-1:0][BAND_W+CLASS_W:0] issue_key;
  logic [NUM_CLASSES-1:0]                   issue_win;
  logic [NUM_CLASSES-1:0]                   pair_ok_cls;
  logic [      OCC_W-1:0]                   chosen_cocc;
  logic                                     chosen_head;
  logic                                     pair_ok;
  logic [            1:0]                   issue_count;
  logic                                     issue_write;
  logic [      OCC_W-1:0]                   issue_cocc_after;
  logic                                     issue_head_after;

  // A flushing input gets nothing, and its pair counts as drained
  assign issue_hit = issue_i && match_valid_i && !flush_i;
  assign issue_output = match_output_i[OUT_W-1:0];

  // Read the matched pair's classes and held pause from the registered state, and its fence and
  // credits, which can change in phase 7, by the match itself
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      issue_cocc[c] = matched_cocc_q[c];
      issue_head[c] = matched_head_q[c];
      issue_stored[c] = (issue_cocc[c] != '0) ? matched_band_q[c] : BAND_NONE;
      issue_computed[c] = band_of(issue_cocc[c], thresh_count_q, thresh_q);

      // Select the weight beside the band, ahead of the class choice. The promoted band and the
      // stored band arrive early and are merged first, so the computed band, which comes late
      // from the threshold comparators, passes a single select.
      issue_early[c] = matched_promoted_q[c] ? BAND_TOP : issue_stored[c];
      issue_band[c] = (wait_weight || matched_promoted_q[c]) ? issue_early[c] : issue_computed[c];
      issue_eligible[c] = (issue_band[c] != BAND_NONE) && !matched_pause_q[c] &&
          !fence_i[issue_output] && can_take_i[issue_output][issue_head[c]][c];

      // Rank promoted classes from the pointer on, others by class number
      if (issue_band[c] == BAND_TOP) begin
        issue_rank[c] = CLASS_W'(NUM_CLASSES - 1) - (CLASS_W'(c) - matched_rr_q);
      end else begin
        issue_rank[c] = CLASS_W'(c);
      end
    end
  end

  // Pick the eligible class with the highest band, then the highest rank. Keys within one
  // band never tie, so each class compares against the others at once.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      issue_key[c] = {issue_eligible[c], issue_band[c], issue_rank[c]};

      // Allow a second cell on two planes only. The fence meets the credit check here, beside
      // the class choice, so it adds no depth to the issue path.
      pair_ok_cls[c] = !single_plane && (issue_cocc[c] >= OCC_W'(2)) &&
          can_take_i[issue_output][!issue_head[c]][c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      issue_win[c] = issue_eligible[c];
      for (int d = 0; d < NUM_CLASSES; d++) begin
        if (d != c && !(issue_key[c] > issue_key[d])) begin
          issue_win[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    issue_any = (issue_win != '0);
    issue_cls = '0;
    issue_best_band = BAND_NONE;
    chosen_cocc = '0;
    chosen_head = 1'b0;
    pair_ok = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (issue_win[c]) begin
        issue_cls = CLASS_W'(c);
        issue_best_band = issue_band[c];
        chosen_cocc = issue_cocc[c];
        chosen_head = issue_head[c];
        pair_ok = pair_ok_cls[c];
      end
    end
  end

  // Count the cells that move
  always_comb begin
    issue_count = 2'd0;
    if (issue_hit && issue_any) begin
      issue_count = pair_ok ? 2'd2 : 2'd1;
    end
  end

  assign issue_write = (issue_count != 2'd0);
  assign issue_cocc_after = chosen_cocc - OCC_W'(issue_count);
  assign issue_head_after = chosen_head ^ issue_count[0];

  // A pair keeps its pointer moves unless the issue finds it drained
  assign keep_o = issue_hit && (issue_cocc != '0);

  // Report the issue result
  always_comb begin
    grant_o = '0;
    if (issue_hit) begin
      grant_o.matched = 1'b1;
      grant_o.output_port = match_output_i;
      if (issue_write) begin
        grant_o.cls = issue_cls;
        grant_o.count = issue_count;
        grant_o.head_bank = chosen_head;
        grant_o.plane[0] = plane_of(chosen_head, plane_open);
        grant_o.plane[1] = issue_count[1] && plane_of(!chosen_head, plane_open);
      end
    end
  end

  // Enqueue notice, unicast only
  logic              enq_valid;
  logic [ OUT_W-1:0] enq_output;
  logic              enq_same_queue;
  logic [ OCC_W-1:0] enq_base_cocc;
  logic              enq_base_head;
  logic              enq_new_head;
  logic [ OCC_W-1:0] enq_cocc_after;
  logic [ OCC_W-1:0] enq_band_cocc;
  logic              enq_head_after;
  logic              enq_band_write;
  logic [BAND_W-1:0] enq_band_after;
  logic [BAND_W-1:0] enq_band2_after;

  assign enq_valid = enq_i.valid && !enq_i.mcast;
  assign enq_output = enq_i.output_port[OUT_W-1:0];

  // Fold in a same-cycle issue on the same queue
  assign enq_same_queue = issue_write && (issue_output == enq_output) && (issue_cls == enq_i.cls);
  assign enq_base_cocc = enq_same_queue ? issue_cocc_after : cocc_q[enq_output][enq_i.cls];
  assign enq_base_head = enq_same_queue ? issue_head_after : head_q[enq_output][enq_i.cls];
  assign enq_new_head = (enq_base_cocc == '0);
  assign enq_cocc_after = enq_base_cocc + 1'b1;
  assign enq_head_after = enq_new_head ? enq_i.bank : enq_base_head;
  // Bands from the stored count only, to keep them off the issue path. After a same-queue
  // issue they are one issue too high for a cycle, until the refresh below rewrites them.
  assign enq_band_cocc = cocc_q[enq_output][enq_i.cls] + 1'b1;

  // Under wait only a notice to a queue with no stored cell sets the band, to that of a new head
  always_comb begin
    if (wait_weight) begin
      enq_band_write  = (cocc_q[enq_output][enq_i.cls] == '0);
      enq_band_after  = wait_band_new;
      enq_band2_after = wait_band_new;
    end else begin
      enq_band_write  = 1'b1;
      enq_band_after  = band_of(enq_band_cocc, thresh_count_q, thresh_q);
      enq_band2_after = band2_of(enq_band_cocc, thresh_count_q, thresh_q, single_plane);
    end
  end

  // Rewrite the bands of the queue the issue moved, in the cycle after the issue. A wait band
  // does not follow the count, so under wait the queue keeps its band until the next sweep.
  logic              refresh;
  logic [ OCC_W-1:0] refresh_cocc;
  logic [BAND_W-1:0] refresh_band;
  logic [BAND_W-1:0] refresh_band2;

  assign refresh = moved_valid_q && (phase_i == PHASE_W'(1)) && !wait_weight;
  assign refresh_cocc = cocc_q[moved_output_q][moved_cls_q];
  assign refresh_band = band_of(refresh_cocc, thresh_count_q, thresh_q);
  assign refresh_band2 = band2_of(refresh_cocc, thresh_count_q, thresh_q, single_plane);

  // Head stamp from the input buffer
  logic [OUT_W-1:0] stamp_output;

  assign stamp_output = head_stamp_i.output_port[OUT_W-1:0];

  // Sweep one class of every output per cycle in phases 0 to 3
  logic                             sweep_active;
  logic [   CLASS_W-1:0]            sweep_cls;
  logic [     AGE_W-1:0]            age_limit;
  logic [MAX_THRESH-1:0][OCC_W-1:0] sweep_thresh;
  logic [     OCC_W-1:0]            sweep_value  [NUM_PORTS];
  logic                             sweep_empty  [NUM_PORTS];
  logic [    BAND_W-1:0]            sweep_band   [NUM_PORTS];
  logic [    BAND_W-1:0]            sweep_band2  [NUM_PORTS];
  logic [     AGE_W-1:0]            sweep_age    [NUM_PORTS];
  logic                             sweep_moved  [NUM_PORTS];
  logic                             sweep_promote[NUM_PORTS];

  assign sweep_active = (phase_i < PHASE_W'(SWEEP_PHASES));
  assign sweep_cls = phase_i[CLASS_W-1:0];
  assign age_limit = (age_limit_i == '0) ? AGE_W'(1) : age_limit_i;
  assign sweep_thresh = wait_weight ? wait_thresh : thresh_q;

  // The two weights share the threshold comparators: the occupancy meets T, or the wait, from
  // the promotion check's subtraction, meets WT. A head moved in phase 0 has a stale stamp
  // until the buffer sends the new one, so the sweep does not promote that queue for the rest
  // of the slot. Its wait band comes from the stale stamp until the next slot.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      sweep_age[j] = slot_i - stamp_q[j][sweep_cls];
      sweep_empty[j] = (cocc_q[j][sweep_cls] == '0);
      sweep_value[j] = wait_weight ? OCC_W'(sweep_age[j]) : cocc_q[j][sweep_cls];
      sweep_band[j] = (sweep_empty[j] && !wait_weight) ? BAND_NONE :
          thresholds_reached(sweep_value[j], thresh_count_q, sweep_thresh);

      // Under wait the second band register follows the band, so that it never exceeds the
      // band after a switch back to occupancy
      sweep_band2[j] = wait_weight ? sweep_band[j] :
          band2_of(cocc_q[j][sweep_cls], thresh_count_q, thresh_q, single_plane);
      sweep_moved[j] = (phase_i != '0) && moved_valid_q && (moved_output_q == OUT_W'(j)) &&
          (moved_cls_q == sweep_cls);
      sweep_promote[j] = sweep_active && !sweep_empty[j] && (sweep_age[j] >= age_limit) &&
          !sweep_moved[j];
    end
  end

  // Update committed state, the event winning over the sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cocc_q[j][c]     <= '0;
          head_q[j][c]     <= 1'b0;
          band_q[j][c]     <= BAND_NONE;
          band2_q[j][c]    <= BAND_NONE;
          stamp_q[j][c]    <= '0;
          promoted_q[j][c] <= 1'b0;
        end
      end
    end else begin
      if (sweep_active) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          band_q[j][sweep_cls]  <= sweep_band[j];
          band2_q[j][sweep_cls] <= sweep_band2[j];
          if (sweep_promote[j]) begin
            promoted_q[j][sweep_cls] <= 1'b1;
          end
        end
      end

      if (head_stamp_i.valid) begin
        stamp_q[stamp_output][head_stamp_i.cls] <= head_stamp_i.stamp;
      end

      if (refresh) begin
        band_q[moved_output_q][moved_cls_q]  <= refresh_band;
        band2_q[moved_output_q][moved_cls_q] <= refresh_band2;
      end

      // Later writes win, so the enqueue result covers a same-queue issue
      if (issue_write) begin
        cocc_q[issue_output][issue_cls]     <= issue_cocc_after;
        head_q[issue_output][issue_cls]     <= issue_head_after;
        promoted_q[issue_output][issue_cls] <= 1'b0;
      end
      if (enq_valid) begin
        cocc_q[enq_output][enq_i.cls] <= enq_cocc_after;
        head_q[enq_output][enq_i.cls] <= enq_head_after;
        if (enq_band_write) begin
          band_q[enq_output][enq_i.cls]  <= enq_band_after;
          band2_q[enq_output][enq_i.cls] <= enq_band2_after;
        end
        if (enq_new_head) begin
          stamp_q[enq_output][enq_i.cls] <= slot_i;
        end
      end

      // Empty every queue in every flush cycle, which also drops any notice or stamp of the
      // input. The second band and stamp are left alone, because they are read only beside a
      // band above 0 and the next enqueue notice to an empty queue loads them. The head bank
      // is cleared, because the credit turn reads it for an owner that the flush has just
      // taken out.
      if (flush_i) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            cocc_q[j][c]     <= '0;
            head_q[j][c]     <= 1'b0;
            band_q[j][c]     <= BAND_NONE;
            promoted_q[j][c] <= 1'b0;
          end
        end
      end
    end
  end

  // Promoted class pointer and the queue this slot's issue moved
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        rr_q[j] <= '0;
      end
      moved_valid_q  <= 1'b0;
      moved_output_q <= '0;
      moved_cls_q    <= '0;
    end else begin
      if (issue_write && (issue_best_band == BAND_TOP)) begin
        rr_q[issue_output] <= issue_cls + 1'b1;
      end
      if (phase_i == '0) begin
        moved_valid_q  <= issue_write;
        moved_output_q <= issue_output;
        moved_cls_q    <= issue_cls;
      end
      if (flush_i) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          rr_q[j] <= '0;
        end
      end
    end
  end

  // Promoted bits and head banks for the credit turn
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        promoted_o[j][c]  = promoted_q[j][c];
        head_bank_o[j][c] = head_q[j][c];
      end
    end
  end

  // Request per output from the stored bands
  logic               eligible   [NUM_PORTS] [NUM_CLASSES];
  logic [ BAND_W-1:0] stored_band[NUM_PORTS] [NUM_CLASSES];
  logic [ BAND_W-1:0] queue_band2[NUM_PORTS] [NUM_CLASSES];
  logic [CLASS_W-1:0] best_cls   [NUM_PORTS];
  logic [ BAND_W-1:0] best_band  [NUM_PORTS];
  logic [ BAND_W-1:0] second_band[NUM_PORTS];

  // Ties in the promoted band are left to the highest class here. The second band does not
  // depend on which tied class is taken, because the other keeps the same band.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      // Mask classes that are empty, paused or out of credit. An empty queue has band 0 from
      // its count, whatever the sweep stored. Under wait the second band is 0 when one pair can
      // drain the queue, and otherwise the stored band that its register follows.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (promoted_q[j][c]) begin
          stored_band[j][c] = BAND_TOP;
        end else if (cocc_q[j][c] == '0) begin
          stored_band[j][c] = BAND_NONE;
        end else begin
          stored_band[j][c] = band_q[j][c];
        end
        queue_band2[j][c] = (wait_weight && !beyond_drain(cocc_q[j][c], single_plane)) ? BAND_NONE :
            band2_q[j][c];
        eligible[j][c] = (stored_band[j][c] != BAND_NONE) && !pause_i[j][c] &&
            can_take_i[j][head_q[j][c]][c];
      end

      // Choose the class the issue step would take
      best_cls[j]  = '0;
      best_band[j] = BAND_NONE;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[j][c] && (stored_band[j][c] >= best_band[j])) begin
          best_cls[j]  = CLASS_W'(c);
          best_band[j] = stored_band[j][c];
        end
      end

      // Take the chosen class at its reduced band
      second_band[j] = BAND_NONE;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[j][c]) begin
          if (CLASS_W'(c) == best_cls[j]) begin
            if (queue_band2[j][c] > second_band[j]) begin
              second_band[j] = queue_band2[j][c];
            end
          end else if (stored_band[j][c] > second_band[j]) begin
            second_band[j] = stored_band[j][c];
          end
        end
      end

    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_band_o  <= '0;
      req_band2_o <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        req_band_o[j]  <= best_band[j];
        req_band2_o[j] <= second_band[j];
      end
    end
  end

  // Take the matched output's state in phase 7 from the engine's result of its last iteration,
  // so that the issue step does not select it. Phase 7 holds no issue, sweep or refresh, so only
  // an enqueue notice or a flush there can change it, and both are applied here as the state
  // registers apply them. The pause that the snapshot of this matching held comes with it.
  logic                               matched_load;
  logic [      OUT_W-1:0]             next_output;
  logic                               enq_stored_empty;
  logic                               enq_stored_head;
  logic [NUM_CLASSES-1:0]             next_enq_hit;
  logic [NUM_CLASSES-1:0][ OCC_W-1:0] matched_cocc_d;
  logic [NUM_CLASSES-1:0]             matched_head_d;
  logic [NUM_CLASSES-1:0][BAND_W-1:0] matched_band_d;
  logic [NUM_CLASSES-1:0]             matched_promoted_d;
  logic [    CLASS_W-1:0]             matched_rr_d;
  logic [NUM_CLASSES-1:0]             matched_pause_d;

  assign matched_load = (phase_i == PHASE_LAST);
  assign next_output = match_output_next_i[OUT_W-1:0];

  // Head of a notice with no issue to fold in
  assign enq_stored_empty = (cocc_q[enq_output][enq_i.cls] == '0);
  assign enq_stored_head = enq_stored_empty ? enq_i.bank : head_q[enq_output][enq_i.cls];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      next_enq_hit[c] = enq_valid && (enq_output == next_output) && (enq_i.cls == CLASS_W'(c));
      matched_cocc_d[c] = next_enq_hit[c] ? enq_band_cocc : cocc_q[next_output][c];
      matched_head_d[c] = next_enq_hit[c] ? enq_stored_head : head_q[next_output][c];
      matched_band_d[c] = (next_enq_hit[c] && enq_band_write) ? enq_band_after :
          band_q[next_output][c];
      matched_promoted_d[c] = promoted_q[next_output][c];

      // Empty the queue in a flush
      if (flush_i) begin
        matched_cocc_d[c] = '0;
        matched_head_d[c] = 1'b0;
        matched_band_d[c] = BAND_NONE;
        matched_promoted_d[c] = 1'b0;
      end
    end
    matched_rr_d = flush_i ? '0 : rr_q[next_output];
    matched_pause_d = held_sample_i[next_output];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_cocc_q     <= '0;
      matched_head_q     <= '0;
      matched_band_q     <= '0;
      matched_promoted_q <= '0;
      matched_rr_q       <= '0;
      matched_pause_q    <= '0;
    end else if (matched_load) begin
      matched_cocc_q     <= matched_cocc_d;
      matched_head_q     <= matched_head_d;
      matched_band_q     <= matched_band_d;
      matched_promoted_q <= matched_promoted_d;
      matched_rr_q       <= matched_rr_d;
      matched_pause_q    <= matched_pause_d;
    end
  end

  // Notices and matches name a real output
  `EMB_ASSERT(a_enq_output_range, enq_valid |-> (32'(enq_i.output_port) < NUM_PORTS))
  `EMB_ASSERT(a_match_output_range, issue_hit |-> (32'(match_output_i) < NUM_PORTS))
  `EMB_ASSERT(a_stamp_output_range,
              head_stamp_i.valid |-> (32'(head_stamp_i.output_port) < NUM_PORTS))

  // Counts stay within the buffer
  `EMB_ASSERT(a_issue_within_cocc, issue_hit |-> (OCC_W'(issue_count) <= chosen_cocc))
  `EMB_ASSERT(a_enq_no_overflow, enq_valid |-> (32'(enq_base_cocc) < VOQ_CELLS))

  // A moved class was eligible and its credits were free
  `EMB_ASSERT(a_issue_eligible, issue_write |-> issue_eligible[issue_cls])
  `EMB_ASSERT(a_pair_credit, (issue_count == 2'd2) |-> pair_ok)

  // With a plane fenced a pair moves at most one cell, and no cell names a fenced plane
  `EMB_ASSERT(a_single_plane_count, single_plane |-> (grant_o.count <= 2'd1))
  `EMB_ASSERT(a_first_plane_open, (grant_o.count != 2'd0) |-> plane_open[grant_o.plane[0]])
  `EMB_ASSERT(a_second_plane_open, (grant_o.count == 2'd2) |-> plane_open[grant_o.plane[1]])

  // On two planes each cell crosses the plane of its bank, and planes of absent cells are 0
  logic [1:0] bank_planes;

  assign bank_planes = {grant_o.count[1] && !grant_o.head_bank, grant_o.head_bank};

  `EMB_ASSERT(a_plane_is_bank, (issue_write && !single_plane) |-> (grant_o.plane == bank_planes))
  `EMB_ASSERT(a_plane_absent_zero, (grant_o.count == 2'd0) |-> (grant_o.plane == '0))
  `EMB_ASSERT(a_second_plane_absent_zero, (grant_o.count != 2'd2) |-> !grant_o.plane[1])

  // The second band never exceeds the band, which the engines rely on for EMM
  logic req_band2_high;

  always_comb begin
    req_band2_high = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (req_band2_o[j] > req_band_o[j]) begin
        req_band2_high = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_req_band2_within, !req_band2_high)

  // A head stamp names a queue that still holds committed cells
  `EMB_ASSERT(a_stamp_committed,
              (head_stamp_i.valid && !flush_i) |-> (cocc_q[stamp_output][head_stamp_i.cls] != '0))

  // A promoted queue always holds a committed cell
  logic promoted_empty;

  always_comb begin
    promoted_empty = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (promoted_q[j][c] && (cocc_q[j][c] == '0)) begin
          promoted_empty = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_promoted_committed, !promoted_empty)

  // An issue takes the output that the engine named in the cycle before
  `EMB_ASSERT(a_match_next, issue_hit |-> (match_output_i == $past(match_output_next_i)))

  // Issues come only in phase 0, where the sweep never sees a stale stamp
  `EMB_ASSERT(a_issue_phase_zero, issue_i |-> (phase_i == '0))

  // A new head's stamp comes in phase 3 only, so the sweep of a moved queue in phases 0 to 3
  // reads the stamp from before the issue
  `EMB_ASSERT(a_stamp_phase_three, head_stamp_i.valid |-> (phase_i == PHASE_W'(3)))

`ifndef SYNTHESIS
  // Check the bands of every queue under both weights. Once the sweep has run, every stored
  // band was written under the active settings, and under wait the second band register
  // holds the stored band of a queue with cells.
  logic              sweep_done;
  logic [BAND_W-1:0] band_limit;
  logic              empty_requests;
  logic              queue_band2_high;
  logic              stored_band_high;
  logic              wait_band2_apart;

  assign sweep_done = (phase_i >= PHASE_W'(SWEEP_PHASES));
  assign band_limit = sweep_done ? BAND_W'(thresh_count_q) : BAND_W'(MAX_THRESH);

  always_comb begin
    empty_requests   = 1'b0;
    queue_band2_high = 1'b0;
    stored_band_high = 1'b0;
    wait_band2_apart = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[j][c] && (cocc_q[j][c] == '0)) begin
          empty_requests = 1'b1;
        end
        if ((cocc_q[j][c] != '0) && (queue_band2[j][c] > stored_band[j][c])) begin
          queue_band2_high = 1'b1;
        end
        if (band_q[j][c] > band_limit) begin
          stored_band_high = 1'b1;
        end
        if (wait_weight && sweep_done && (cocc_q[j][c] != '0) && (band2_q[j][c] != band_q[j][c]))
        begin
          wait_band2_apart = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_empty_no_request, !empty_requests)
  `EMB_ASSERT(a_queue_band2_within, !queue_band2_high)
  `EMB_ASSERT(a_stored_band_range, !stored_band_high)
  `EMB_ASSERT(a_wait_band2_follows, !wait_band2_apart)

  // The registered state of the matched output is its committed state at the issue
  logic matched_stale;

  always_comb begin
    matched_stale = (matched_rr_q != rr_q[issue_output]);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((matched_cocc_q[c] != cocc_q[issue_output][c])
          || (matched_head_q[c] != head_q[issue_output][c])
          || (matched_band_q[c] != band_q[issue_output][c])
          || (matched_promoted_q[c] != promoted_q[issue_output][c])) begin
        matched_stale = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_matched_state, issue_hit |-> !matched_stale)

  // Count the issues of each pair that passed over a promoted class eligible at the issue,
  // since that class was last chosen or last found not eligible
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][1:0] passed_q;
  logic                                       rotation_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (flush_i || !promoted_q[j][c]) begin
            passed_q[j][c] <= '0;
          end else if (issue_write && (issue_output == OUT_W'(j))) begin
            if (issue_eligible[c] && (issue_cls != CLASS_W'(c))) begin
              passed_q[j][c] <= passed_q[j][c] + 1'b1;
            end else begin
              passed_q[j][c] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    rotation_late = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (issue_write && promoted_q[issue_output][c] && issue_eligible[c]
          && (issue_cls != CLASS_W'(c)) && (passed_q[issue_output][c] == 2'd3)) begin
        rotation_late = 1'b1;
      end
    end
  end

  // A promoted class that is eligible at every issue of its pair is chosen by the fourth
  `EMB_ASSERT(a_class_rotation, !rotation_late)
`endif

endmodule
