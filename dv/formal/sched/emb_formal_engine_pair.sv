// Engine pair with its slot timer for the scheduler proofs

module emb_formal_engine_pair
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    // A proof that has proved the invariants below elsewhere may assume them instead
    parameter bit LEMMA = 1'b0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  cfg_t                                             cfg_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input  logic                                             issued_valid_i,
    input  xfer_t [NUM_PORTS-1:0]                            issued_xfer_i,
    input  logic  [NUM_PORTS-1:0]                            issued_keep_i,
    output logic  [  PHASE_W-1:0]                            phase_o,
    output logic  [    AGE_W-1:0]                            slot_o,
    output logic  [   PORT_W-1:0]                            slot_diag_o,
    output logic                                             issue_o,
    output logic  [          1:0][NUM_PORTS-1:0]             work_valid_o,
    output logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output_o,
    output logic  [          1:0][NUM_PORTS-1:0]             match_valid_o,
    output logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output_o,
    output logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output_next_o
);

  logic [PHASE_W-1:0] phase_q;
  logic [  AGE_W-1:0] slot_q;
  logic [ PORT_W-1:0] slot_diag_q;
  logic               issue_enable_q;

  // Count phases and slots as the top level does, the slot modulo the stamp range and
  // modulo the port count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q <= '0;
      slot_diag_q <= '0;
      issue_enable_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        slot_q <= slot_q + 1'b1;
        slot_diag_q <= (slot_diag_q == PORT_W'(NUM_PORTS - 1)) ? '0 : slot_diag_q + 1'b1;
        if (slot_q == AGE_W'(1)) begin
          issue_enable_q <= 1'b1;
        end
      end
    end
  end

  assign phase_o = phase_q;
  assign slot_o = slot_q;
  assign slot_diag_o = slot_diag_q;
  assign issue_o = issue_enable_q && (phase_q == '0);

  // Issues run from slot 2 on, which induction cannot see once the slot count has moved on
  logic issue_enabled_ok;

  assign issue_enabled_ok = issue_enable_q || (slot_q <= AGE_W'(1));

  // Engine A on even slots, engine B on odd slots, each watching the other
  for (genvar engine = 0; engine < 2; engine++) begin : g_engine
    emb_match_engine #(
        .NUM_PORTS(NUM_PORTS),
        .ENGINE_ID(engine)
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .phase_i             (phase_q),
        .slot_parity_i       (slot_q[0]),
        .slot_diag_i         (slot_diag_q),
        .cfg_i               (cfg_i),
        .req_band_i          (req_band_i),
        .req_band2_i         (req_band2_i),
        .mcast_taken_input_i (mcast_taken_input_i),
        .mcast_taken_output_i(mcast_taken_output_i),
        .issued_valid_i      (issued_valid_i),
        .issued_xfer_i       (issued_xfer_i),
        .issued_keep_i       (issued_keep_i),
        .other_work_valid_i  (work_valid_o[1-engine]),
        .other_work_output_i (work_output_o[1-engine]),
        .other_match_valid_i (match_valid_o[1-engine]),
        .other_match_output_i(match_output_o[1-engine]),
        .work_valid_o        (work_valid_o[engine]),
        .work_output_o       (work_output_o[engine]),
        .match_valid_o       (match_valid_o[engine]),
        .match_output_o      (match_output_o[engine]),
        .match_output_next_o (match_output_next_o[engine])
    );
  end

  // Invariants of each engine's run state, proved with every property here so that
  // induction can use them: busy ports are the matched ones and the multicast ones, and a
  // registered grant names one free input and a free output
  for (genvar engine = 0; engine < 2; engine++) begin : g_invariant
    logic [NUM_PORTS-1:0] taken_input_q;
    logic [NUM_PORTS-1:0] taken_output_q;
    logic                 invariant_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_input_q  <= '0;
        taken_output_q <= '0;
      end else if ((slot_q[0] != engine[0]) && (phase_q == PHASE_W'(SLOT_CYCLES - 1))) begin
        taken_input_q  <= mcast_taken_input_i;
        taken_output_q <= mcast_taken_output_i;
      end
    end

    always_comb begin
      invariant_ok = 1'b1;
      if (g_engine[engine].u_engine.input_busy_q
          != (g_engine[engine].u_engine.input_matched_q | taken_input_q)) begin
        invariant_ok = 1'b0;
      end
      if (g_engine[engine].u_engine.output_busy_q
          != (g_engine[engine].u_engine.output_matched_q | taken_output_q)) begin
        invariant_ok = 1'b0;
      end
      if (g_engine[engine].u_engine.accept_go_q) begin
        if (phase_q[0] == 1'b0) begin
          invariant_ok = 1'b0;
        end
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (((g_engine[engine].u_engine.u_arbiters.grant_onehot_q[j]
                & (g_engine[engine].u_engine.u_arbiters.grant_onehot_q[j] - 1'b1)) != '0)
              || ((g_engine[engine].u_engine.u_arbiters.grant_onehot_q[j]
                   & g_engine[engine].u_engine.input_busy_q) != '0)
              || ((g_engine[engine].u_engine.u_arbiters.grant_onehot_q[j] != '0)
                  && g_engine[engine].u_engine.output_busy_q[j])) begin
            invariant_ok = 1'b0;
          end
        end
      end
    end
  end

  if (LEMMA) begin : g_lemma
    always @(posedge clk_i) begin
      if (rst_ni) begin
        l_issue_enabled : assume (issue_enabled_ok);
        l_run_state_0 : assume (g_invariant[0].invariant_ok);
        l_run_state_1 : assume (g_invariant[1].invariant_ok);
      end
    end
  end else begin : g_proof
    always @(posedge clk_i) begin
      if (rst_ni) begin
        a_issue_enabled : assert (issue_enabled_ok);
        a_run_state_0 : assert (g_invariant[0].invariant_ok);
        a_run_state_1 : assert (g_invariant[1].invariant_ok);
      end
    end
  end

endmodule
