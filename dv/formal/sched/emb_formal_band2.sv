// Second band proof harness around one request slice

module emb_formal_band2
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

  localparam int unsigned VOQ_CELLS_DEFAULT = 1024;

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

  // Notices, head stamps and matches name a real output
  always_comb begin
    assume (!enq_i.valid || (32'(enq_i.output_port) < NUM_PORTS));
    assume (!head_stamp_i.valid || (32'(head_stamp_i.output_port) < NUM_PORTS));
    assume (!match_valid_i || (32'(match_output_i) < NUM_PORTS));
  end

  // Commit timing, with the thresholds and the age limit free in every cycle
  `include "emb_formal_commit_timing.svh"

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

  // A queue never holds more cells than the buffer, as the input buffer guarantees
  always_comb begin
    assume (!enq_i.valid || enq_i.mcast || (32'(u_slice.enq_base_cocc) < VOQ_CELLS_DEFAULT));
  end

  // Compare the two bands of every request
  logic                 bands_ok;
  logic [NUM_PORTS-1:0] band_kept;
  logic [NUM_PORTS-1:0] band_drained;

  always_comb begin
    bands_ok = 1'b1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (req_band2[j] > req_band[j]) begin
        bands_ok = 1'b0;
      end
      band_kept[j] = (req_band[j] != BAND_TOP) && (req_band2[j] != BAND_NONE) &&
          (req_band2[j] == req_band[j]);
      band_drained[j] = (req_band[j] != BAND_TOP) && (req_band[j] != BAND_NONE) &&
          (req_band2[j] == BAND_NONE);
    end
  end

  // Check the stored bands too, so induction needs no deep window: the sweep, an enqueue and the
  // refresh write both bands of a queue from one count, or under wait both from one wait band,
  // a threshold band stays below the promoted band, and a flush leaves the second band stale
  // only beside band 0 and a clear promoted bit, where no request reads it
  logic stored_ok;

  always_comb begin
    stored_ok = 1'b1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((u_slice.band2_q[j][c] > u_slice.band_q[j][c]) &&
            ((u_slice.band_q[j][c] != BAND_NONE) || u_slice.promoted_q[j][c])) begin
          stored_ok = 1'b0;
        end
        if (u_slice.band_q[j][c] > BAND_W'(MAX_THRESH)) begin
          stored_ok = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_stored_band2_within_band : assert (stored_ok);
    end
  end

  // The second band never exceeds the band, in both weights and both plane modes, so the EMM
  // proof may assume it
  always @(posedge clk_i) begin
    if (rst_n) begin
      a_band2_within_band : assert (bands_ok);
    end
  end

  // Reach a fenced request whose loss of one cell keeps its threshold band, under the wait
  // weight a request that keeps its wait band and one whose drain empties its queue, and a
  // commit that switches to wait while a threshold band is requested
  weight_e weight_before_q;
  logic    switched_to_wait;

  always_ff @(posedge clk_i) begin
    weight_before_q <= weight_q;
  end

  assign switched_to_wait = (weight_q == WEIGHT_WAIT) && (weight_before_q == WEIGHT_OCCUPANCY);

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_single_plane_band2 : cover ((fence_q != FENCE_NONE) && (band_kept != '0));
      c_wait_band2_kept : cover ((weight_q == WEIGHT_WAIT) && (band_kept != '0));
      c_wait_band2_drained : cover ((weight_q == WEIGHT_WAIT) && (band_drained != '0));
      c_switch_to_wait : cover (switched_to_wait && (band_kept != '0));
    end
  end

endmodule
