// Class rotation harness around one request slice

module emb_formal_rotation
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                            clk_i,
    input logic         [     AGE_W-1:0]                                   age_limit_i,
    input logic         [           2:0]                                   thresh_count_i,
    input logic         [MAX_THRESH-1:0][      OCC_W-1:0]                  thresh_i,
    input plane_fence_e                                                    plane_fence_i,
    input weight_e                                                         weight_i,
    input logic         [MAX_THRESH-1:0][      AGE_W-1:0]                  wait_thresh_i,
    input enq_notice_t                                                     enq_i,
    input head_stamp_t                                                     head_stamp_i,
    input logic                                                            flush_i,
    input logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input logic         [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_sample_i,
    input logic         [ NUM_PORTS-1:0]                                   fence_i,
    input logic         [ NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_i,
    input logic                                                            match_valid_i,
    input logic         [    PORT_W-1:0]                                   match_output_i
);

  localparam int unsigned OUT_W = $clog2(NUM_PORTS);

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

  // Enqueue notices, head stamps and matches name a real output
  always_comb begin
    assume (!enq_i.valid || (32'(enq_i.output_port) < NUM_PORTS));
    assume (!head_stamp_i.valid || (32'(head_stamp_i.output_port) < NUM_PORTS));
    assume (!match_valid_i || (32'(match_output_i) < NUM_PORTS));
  end

  // Commit timing of the fence, the weight and the wait thresholds
  `include "emb_formal_commit_timing.svh"

  xfer_t grant;
  logic keep;
  logic [NUM_PORTS-1:0][BAND_W-1:0] req_band;
  logic [NUM_PORTS-1:0][BAND_W-1:0] req_band2;

  emb_rb_slice #(
      .NUM_PORTS(NUM_PORTS)
  ) u_slice (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase_q),
      .slot_i        (slot_q),
      .age_limit_i   (age_limit_i),
      .thresh_count_next_i(thresh_count_i),
      .thresh_next_i      (thresh_i),
      .plane_fence_next_i (plane_fence_i),
      .weight_next_i      (weight_i),
      .wait_thresh_next_i (wait_thresh_i),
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

  // The target class and output are chosen by the solver and never change
  logic [  OUT_W-1:0] target_output_q;
  logic [CLASS_W-1:0] target_cls_q;

  always_ff @(posedge clk_i) begin
    target_output_q <= target_output_q;
    target_cls_q    <= target_cls_q;
  end

  // Held pause of the matched output, which the slice registers in phase 7 for the issue
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] held_sample_q;

  always_ff @(posedge clk_i) begin
    held_sample_q <= held_sample_i;
  end

  // The target class is promoted, and eligible when its class is not paused at the issue and
  // can take a credit in its committed head bank
  logic promoted;
  logic eligible;

  assign promoted = u_slice.promoted_q[target_output_q][target_cls_q];
  assign eligible = promoted && !held_sample_q[target_output_q][target_cls_q]
      && !fence_i[target_output_q]
      && can_take_i[target_output_q][u_slice.head_q[target_output_q][target_cls_q]][target_cls_q];

  emb_formal_rotation_step u_step (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .output_i  (PORT_W'(target_output_q)),
      .cls_i     (target_cls_q),
      .flush_i   (flush_i),
      .promoted_i(promoted),
      .eligible_i(eligible),
      .pointer_i (u_slice.rr_q[target_output_q]),
      .grant_i   (grant)
  );

  // Stored bands stay threshold bands. Under wait the issue reads them directly, so induction
  // would otherwise start from a stored band of 5 or more and need a full sweep to clear it.
  logic bands_ok;

  always_comb begin
    bands_ok = 1'b1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (u_slice.band_q[j][c] > BAND_W'(MAX_THRESH)) begin
          bands_ok = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_bands : assert (bands_ok);
    end
  end

  // Reach the fourth issue under the wait weight, where the other classes' bands are wait bands
  logic wait_fourth_issue;

  assign wait_fourth_issue = (weight_q == WEIGHT_WAIT) && u_step.pair_issue && eligible &&
      u_step.chosen && (u_step.passed_q == 3'd3);

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_wait_class_after_others : cover (wait_fourth_issue);
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{keep, req_band, req_band2};

endmodule
