// Diagonal, pointer move, masked request and kept work steps of one engine

module emb_formal_diag_steps
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ENGINE = 0,
    // A proof that has proved these steps elsewhere may assume them instead
    parameter bit LEMMA = 1'b0,
    localparam int unsigned IDX_W = $clog2(NUM_PORTS)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [  PHASE_W-1:0]                            phase_i,
    input logic [    AGE_W-1:0]                            slot_i,
    input logic                                            issue_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input logic [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input logic [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input logic [          1:0][NUM_PORTS-1:0]             work_valid_i,
    input logic [          1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output_i,
    input logic [          1:0][NUM_PORTS-1:0]             match_valid_i,
    input logic [          1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output_i,
    input logic                                            issued_valid_i,
    input logic [NUM_PORTS-1:0]                            issued_keep_i,
    // The engine's band-5 requests between free ports in this cycle, one column per output,
    // and its stored band-5 pointers
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             effective_top_i,
    input logic [NUM_PORTS-1:0][    IDX_W-1:0]             grant_top_pointer_i,
    input logic [NUM_PORTS-1:0][    IDX_W-1:0]             accept_top_pointer_i
);

  logic [3:0] run_cycle;

  assign run_cycle = {slot_i[0] != ENGINE[0], phase_i};

  // Keep the promoted requests and the multicast ports of the snapshot
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] snap_top_q;
  logic [NUM_PORTS-1:0]                taken_input_q;
  logic [NUM_PORTS-1:0]                taken_output_q;
  logic                                seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_top_q <= '0;
      taken_input_q <= '0;
      taken_output_q <= '0;
      seen_q <= 1'b0;
    end else if (run_cycle == 4'd15) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          snap_top_q[i][j] <= (req_band_i[i][j] == BAND_TOP);
        end
      end
      taken_input_q <= mcast_taken_input_i;
      taken_output_q <= mcast_taken_output_i;
      seen_q <= 1'b1;
    end
  end

  // Find each input's diagonal output from the slot number, and the matchings that hold
  // the pair in the run's first cycle: the own previous one, issued now, and the other
  // engine's work
  logic [    IDX_W-1:0]            diag;
  logic [NUM_PORTS-1:0][IDX_W-1:0] diag_output;
  logic [NUM_PORTS-1:0]            held_own;
  logic [NUM_PORTS-1:0]            held_other;
  logic [NUM_PORTS-1:0]            due;
  logic [NUM_PORTS-1:0]            contested;

  assign diag = IDX_W'(int'(slot_i) % int'(NUM_PORTS));

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      diag_output[i] = IDX_W'((i + int'(diag)) % int'(NUM_PORTS));
      held_own[i] = match_valid_i[ENGINE][i]
          && (match_output_i[ENGINE][i] == PORT_W'(diag_output[i]));
      held_other[i] = work_valid_i[1-ENGINE][i]
          && (work_output_i[1-ENGINE][i] == PORT_W'(diag_output[i]));
      due[i] = seen_q && snap_top_q[i][diag_output[i]] && !taken_input_q[i]
          && !taken_output_q[diag_output[i]] && !held_own[i] && !held_other[i];
      contested[i] = 1'b0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if ((other != i) && snap_top_q[other][diag_output[i]] && !taken_input_q[other]) begin
          contested[i] = 1'b1;
        end
      end
    end
  end

  logic [NUM_PORTS-1:0]            due_q;
  logic [NUM_PORTS-1:0][IDX_W-1:0] due_output_q;
  logic [NUM_PORTS-1:0]            contested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
      due_output_q <= '0;
      contested_q <= '0;
    end else if (run_cycle == 4'd0) begin
      due_q <= due;
      due_output_q <= diag_output;
      contested_q <= contested;
    end
  end

  // The first iteration's accepts show in the work from the run's third cycle
  logic diag_ok;

  always_comb begin
    diag_ok = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (due_q[i] && !(work_valid_i[ENGINE][i]
                        && (work_output_i[ENGINE][i] == PORT_W'(due_output_q[i])))) begin
        diag_ok = 1'b0;
      end
    end
  end

  // A pair with a promoted request in the snapshot, between ports that the multicast step
  // left free, whose effective band is below 5 in the first cycle is held by the own
  // previous matching, issued in that cycle, or by the other engine's work
  logic masked_ok;

  always_comb begin
    masked_ok = 1'b1;
    if ((run_cycle == 4'd0) && seen_q) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (snap_top_q[i][j] && !taken_input_q[i] && !taken_output_q[j]
              && !effective_top_i[j][i]
              && !(issue_i && match_valid_i[ENGINE][i]
                   && (match_output_i[ENGINE][i] == PORT_W'(j)))
              && !(work_valid_i[1-ENGINE][i] && (work_output_i[1-ENGINE][i] == PORT_W'(j)))) begin
            masked_ok = 1'b0;
          end
        end
      end
    end
  end

  // Work keeps every pair to the end of the run, and the result holds it
  logic [NUM_PORTS-1:0]             work_valid_q;
  logic [NUM_PORTS-1:0][PORT_W-1:0] work_output_q;
  logic                             kept_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_valid_q  <= '0;
      work_output_q <= '0;
    end else begin
      work_valid_q  <= work_valid_i[ENGINE];
      work_output_q <= work_output_i[ENGINE];
    end
  end

  always_comb begin
    kept_ok = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (work_valid_q[i]) begin
        if (run_cycle == 4'd0) begin
          if (!match_valid_i[ENGINE][i] || (match_output_i[ENGINE][i] != work_output_q[i])) begin
            kept_ok = 1'b0;
          end
        end else if (!work_valid_i[ENGINE][i] || (work_output_i[ENGINE][i] != work_output_q[i])) begin
          kept_ok = 1'b0;
        end
      end
    end
  end

  // Note the pairs that a band-5 first iteration matched, in this run and the last, and the
  // pairs of the last run that the issue kept
  logic                             first_top_q;
  logic [NUM_PORTS-1:0]             top_pairs_q;
  logic [NUM_PORTS-1:0][PORT_W-1:0] top_outputs_q;
  logic [NUM_PORTS-1:0]             top_result_q;
  logic [NUM_PORTS-1:0][PORT_W-1:0] top_result_outputs_q;
  logic [NUM_PORTS-1:0]             top_kept_q;
  logic                             moves_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_top_q <= 1'b0;
      top_pairs_q <= '0;
      top_outputs_q <= '0;
      top_result_q <= '0;
      top_result_outputs_q <= '0;
      top_kept_q <= '0;
    end else begin
      if (run_cycle == 4'd0) begin
        first_top_q <= seen_q && (effective_top_i != '0);
      end
      if (run_cycle == 4'd1) begin
        top_kept_q <= issued_valid_i ? (top_result_q & issued_keep_i) : '0;
      end
      if (run_cycle == 4'd2) begin
        top_pairs_q   <= first_top_q ? work_valid_i[ENGINE] : '0;
        top_outputs_q <= work_output_i[ENGINE];
      end
      if (run_cycle == 4'd15) begin
        top_result_q <= top_pairs_q;
        top_result_outputs_q <= top_outputs_q;
      end
    end
  end

  // The issue's moves are applied at the end of the run's second cycle
  always_comb begin
    moves_ok = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (top_kept_q[i]
          && ((int'(grant_top_pointer_i[top_result_outputs_q[i][IDX_W-1:0]])
               != (i + 1) % int'(NUM_PORTS))
              || (int'(accept_top_pointer_i[i])
                  != (int'(top_result_outputs_q[i]) + 1) % int'(NUM_PORTS)))) begin
        moves_ok = 1'b0;
      end
    end
  end

  if (LEMMA) begin : g_lemma
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (run_cycle == 4'd2) begin
          l_diag_step : assume (diag_ok);
        end
        if (run_cycle == 4'd2) begin
          l_top_moves : assume (moves_ok);
        end
        l_masked_held : assume (masked_ok);
        l_work_kept : assume (kept_ok);
      end
    end
  end else begin : g_proof
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (run_cycle == 4'd2) begin
          a_diag_step : assert (diag_ok);
          c_diag_contested : cover ((due_q & contested_q) != '0);
          a_top_moves : assert (moves_ok);
          c_top_moves : cover (top_kept_q != '0);
        end
        if (run_cycle == 4'd0) begin
          c_diag_held_other : cover (seen_q && (held_other != '0));
        end
        a_masked_held : assert (masked_ok);
        a_work_kept : assert (kept_ok);
      end
    end
  end

endmodule
