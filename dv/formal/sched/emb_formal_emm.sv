// EMM proof harness around the engine pair

module emb_formal_emm
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                             clk_i,
    input logic  [          2:0]                            thresh_count_i,
    input logic  [    CAP_W-1:0]                            band_cap_i,
    input logic  [    CAP_W-1:0]                            total_cap_i,
    input logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2_i,
    input logic  [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input logic  [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input logic                                             issued_valid_i,
    input xfer_t [NUM_PORTS-1:0]                            issued_xfer_i,
    input logic  [NUM_PORTS-1:0]                            issued_keep_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned NUM_BANDS = int'(BAND_TOP);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] weight_t;

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Active configuration with free thresholds and caps
  cfg_t cfg;

  always_comb begin
    cfg = CFG_RESET;
    cfg.thresh_count = thresh_count_i;
    cfg.band_cap = band_cap_i;
    cfg.total_cap = total_cap_i;
  end

  // Thresholds: 1 to 4 active
  always_comb begin
    assume (thresh_count_i >= 3'd1 && thresh_count_i <= 3'(MAX_THRESH));
  end

  // Caps: 1 to 8, and the property's condition of at least 4
  always_comb begin
    assume (band_cap_i >= CAP_W'(4) && band_cap_i <= CAP_W'(MAX_ITER));
    assume (total_cap_i >= CAP_W'(4) && total_cap_i <= CAP_W'(MAX_ITER));
  end

  // Requests: the second band never exceeds the band. Both weights and both plane modes are
  // covered here, because the engines read neither and the requests are free: the weight
  // changes only how a slice forms its bands, and the fence how many cells the second band
  // takes off. The second band proof checks this bound on a request slice with the weight,
  // the wait thresholds and the fence free at every commit.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        assume (req_band2_i[i][j] <= req_band_i[i][j]);
      end
    end
  end

  logic [PHASE_W-1:0]                            phase;
  logic [  AGE_W-1:0]                            slot;
  logic                                          issue;
  logic [        1:0][NUM_PORTS-1:0]             work_valid;
  logic [        1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output;
  logic [        1:0][NUM_PORTS-1:0]             match_valid;
  logic [        1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output;

  emb_formal_engine_pair #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pair (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .req_band_i          (req_band_i),
      .req_band2_i         (req_band2_i),
      .mcast_taken_input_i (mcast_taken_input_i),
      .mcast_taken_output_i(mcast_taken_output_i),
      .issued_valid_i      (issued_valid_i),
      .issued_xfer_i       (issued_xfer_i),
      .issued_keep_i       (issued_keep_i),
      .phase_o             (phase),
      .slot_o              (slot),
      .issue_o             (issue),
      .work_valid_o        (work_valid),
      .work_output_o       (work_output),
      .match_valid_o       (match_valid),
      .match_output_o      (match_output)
  );

  logic [1:0] emm_ok;
  logic [1:0] four_matched;

  for (genvar engine = 0; engine < 2; engine++) begin : g_check
    logic [3:0] run_cycle;
    logic snapshot;
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] snap_req_q;
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] snap_req2_q;
    logic [NUM_PORTS-1:0] taken_input_q;
    logic [NUM_PORTS-1:0] taken_output_q;
    logic [2:0] thresh_count_q;
    logic [2:0] thresh_count_last_q;
    logic [CAP_W-1:0] band_cap_q;
    logic [CAP_W-1:0] total_cap_q;
    logic seen_q;
    logic ready_q;
    weight_t weight;
    weight_t weight_last_q;
    weight_t weight_grant_q;
    logic [NUM_PORTS-1:0] work_last_q;
    logic [NUM_PORTS-1:0][BAND_W-1:0] input_weight_q;
    logic [NUM_PORTS-1:0] new_match;
    logic [NUM_PORTS-1:0][BAND_W-1:0] input_weight;
    logic [NUM_PORTS-1:0][BAND_W-1:0] output_weight;

    assign run_cycle = {slot[0] != engine[0], phase};
    assign snapshot  = (run_cycle == 4'd15);

    // Keep the snapshot, the multicast ports and the latched settings of each run
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        snap_req_q <= '0;
        snap_req2_q <= '0;
        taken_input_q <= '0;
        taken_output_q <= '0;
        thresh_count_q <= 3'd1;
        thresh_count_last_q <= 3'd1;
        band_cap_q <= '0;
        total_cap_q <= '0;
        seen_q <= 1'b0;
        ready_q <= 1'b0;
      end else if (snapshot) begin
        snap_req_q <= req_band_i;
        snap_req2_q <= req_band2_i;
        taken_input_q <= mcast_taken_input_i;
        taken_output_q <= mcast_taken_output_i;
        thresh_count_q <= thresh_count_i;
        thresh_count_last_q <= thresh_count_q;
        band_cap_q <= band_cap_i;
        total_cap_q <= total_cap_i;
        seen_q <= 1'b1;
        ready_q <= seen_q;
      end
    end

    // Weigh each pair by its effective band in this cycle, zero at a multicast port. The
    // second band applies to the own previous matching and to the pairs that the other
    // engine holds: its work before the middle of the run, its result after.
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          logic own_pair;
          logic other_pair;
          own_pair = match_valid[engine][i] && (match_output[engine][i] == PORT_W'(j));
          other_pair = (run_cycle < 4'd8)
              ? (work_valid[1-engine][i] && (work_output[1-engine][i] == PORT_W'(j)))
              : (match_valid[1-engine][i] && (match_output[1-engine][i] == PORT_W'(j)));
          if (taken_input_q[i] || taken_output_q[j]) begin
            weight[i][j] = '0;
          end else if (own_pair || other_pair) begin
            weight[i][j] = snap_req2_q[i][j];
          end else begin
            weight[i][j] = snap_req_q[i][j];
          end
        end
      end
    end

    // Delay the weights to the accept and to the cycle after it
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        weight_last_q <= '0;
        weight_grant_q <= '0;
        work_last_q <= '0;
      end else begin
        weight_last_q <= weight;
        weight_grant_q <= weight_last_q;
        work_last_q <= work_valid[engine];
      end
    end

    // Weigh each matched input by its pair at the grant. The last accept of a run shows
    // only in the result, in the first cycle of the next run.
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (run_cycle == 4'd0) begin
          new_match[i] = match_valid[engine][i] && !work_last_q[i];
        end else begin
          new_match[i] = work_valid[engine][i] && !work_last_q[i];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        input_weight_q <= '0;
      end else begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (new_match[i] && (run_cycle != 4'd0)) begin
            input_weight_q[i] <= weight_grant_q[i][work_output[engine][i][IDX_W-1:0]];
          end
        end
      end
    end

    // Weights of the result's ports in the first cycle of the next run
    always_comb begin
      output_weight = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        input_weight[i] = '0;
        if (match_valid[engine][i]) begin
          input_weight[i] = new_match[i]
              ? weight_grant_q[i][match_output[engine][i][IDX_W-1:0]] : input_weight_q[i];
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (match_valid[engine][i]) begin
          output_weight[match_output[engine][i][IDX_W-1:0]] = input_weight[i];
        end
      end
    end

    // EMM(k) for the promoted band and every active threshold k: every pair whose final
    // weight is k or more has a port matched by a pair of weight k or more
    always_comb begin
      emm_ok[engine] = 1'b1;
      for (int k = 1; k <= NUM_BANDS; k++) begin
        if ((k == NUM_BANDS) || (k <= int'(thresh_count_last_q))) begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            for (int j = 0; j < NUM_PORTS; j++) begin
              if ((int'(weight_last_q[i][j]) >= k) && (int'(input_weight[i]) < k)
                  && (int'(output_weight[j]) < k)) begin
                emm_ok[engine] = 1'b0;
              end
            end
          end
        end
      end
    end

    assign four_matched[engine] = (match_valid[engine] == '1) && (band_cap_q == CAP_W'(4))
        && (total_cap_q == CAP_W'(4));

    // Check the result in the first cycle of the next run
    always @(posedge clk_i) begin
      if (rst_n && ready_q && (run_cycle == 4'd0)) begin
        a_emm : assert (emm_ok[engine]);
      end
    end

    // Reach a result with four pairs at the smallest caps
    always @(posedge clk_i) begin
      if (rst_n && ready_q && (run_cycle == 4'd0)) begin
        c_four_pairs : cover (four_matched[engine]);
      end
    end
  end

endmodule
