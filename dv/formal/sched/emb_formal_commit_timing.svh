// Commit timing of a slice harness

// This file is included in the body of a harness, which declares clk_i, rst_n, phase_q, the
// inputs plane_fence_i, weight_i, wait_thresh_i, match_valid_i and match_output_i, the issue
// cycle issue, and the request slice u_slice.

// Let a commit change the plane fence, the weight and the wait thresholds at any slot
// boundary, never fencing both planes
plane_fence_e                             fence_q;
weight_e                                  weight_q;
logic         [MAX_THRESH-1:0][AGE_W-1:0] wait_thresh_q;

logic                                     running_q;

// The inputs are the next state of the active set, which the slice copies at each edge. They
// may change in phase 7, so that the copy changes at the slot boundary, and in the first
// cycle after reset, where the control block loads the fence.
assign fence_q = u_slice.plane_fence_q;
assign weight_q = u_slice.weight_q;
assign wait_thresh_q = u_slice.wait_thresh_q;

always_ff @(posedge clk_i or negedge rst_n) begin
  if (!rst_n) begin
    running_q <= 1'b0;
  end else begin
    running_q <= 1'b1;
  end
end

always_comb begin
  assume (plane_fence_i != plane_fence_e'(2'd3));
  if (running_q && (phase_q != PHASE_W'(SLOT_CYCLES - 1))) begin
    assume (plane_fence_i == fence_q);
    assume (weight_i == weight_q);
    assume (wait_thresh_i == wait_thresh_q);
  end
end

// The engine hands the slice its matching in phase 7, and the next phase 0 issues it
logic [PORT_W-1:0] match_output_q;

always_ff @(posedge clk_i) begin
  match_output_q <= match_output_i;
end

always_comb begin
  if (issue && match_valid_i) begin
    assume (match_output_i == match_output_q);
  end
end
