// Valid matching proof harness around the request builder and the engines

module emb_formal_matching
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                              clk_i,
    input cfg_t                                                              cfg_next_i,
    input enq_notice_t    [NUM_PORTS-1:0]                                    enq_i,
    input head_stamp_t    [NUM_PORTS-1:0]                                    head_stamp_i,
    input mcast_cell_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window_i,
    input credit_ret_t    [NUM_PORTS-1:0]                                    credit_i,
    input credit_ret_t    [NUM_PORTS-1:0][  NUM_BANKS-1:0]                   drop_credit_i,
    input credit_cancel_t [NUM_PORTS-1:0][  NUM_BANKS-1:0]                   cancel_i,
    input logic           [NUM_PORTS-1:0]                                    flush_i,
    input logic           [NUM_PORTS-1:0]                                    fence_next_i,
    input logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0]                   pause_i
);

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic        [  PHASE_W-1:0]                            phase;
  logic        [    AGE_W-1:0]                            slot;
  logic                                                   issue;
  slot_time_t                                             slot_time;
  logic        [NUM_PORTS-1:0]                            xfer_valid_input;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2;
  logic        [NUM_PORTS-1:0]                            mcast_taken_input;
  logic        [NUM_PORTS-1:0]                            mcast_taken_output;
  logic                                                   xfer_valid;
  xfer_t       [NUM_PORTS-1:0]                            xfer;
  logic        [NUM_PORTS-1:0]                            keep;
  mcast_xfer_t [NUM_PORTS-1:0]                            mcast_xfer;
  logic        [          1:0][NUM_PORTS-1:0]             work_valid;
  logic        [          1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output;
  logic        [          1:0][NUM_PORTS-1:0]             engine_valid;
  logic        [          1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_output;
  logic        [          1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_output_next;
  logic        [NUM_PORTS-1:0]                            match_valid;
  logic        [NUM_PORTS-1:0][   PORT_W-1:0]             match_output;
  logic        [NUM_PORTS-1:0][   PORT_W-1:0]             match_output_next;
  cfg_t                                                   cfg;
  logic                                                   running_q;

  emb_request_builder #(
      .NUM_PORTS(NUM_PORTS)
  ) u_request_builder (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .phase_i             (phase),
      .slice_time_i        ({NUM_PORTS{slot_time}}),
      .mcast_time_i        (slot_time),
      .cfg_i               (cfg),
      .cfg_next_i          (cfg_next_i),
      .enq_i               (enq_i),
      .head_stamp_i        (head_stamp_i),
      .mcast_window_i      (mcast_window_i),
      .credit_i            (credit_i),
      .drop_credit_i       (drop_credit_i),
      .cancel_i            (cancel_i),
      .flush_i             (flush_i),
      .fence_next_i        (fence_next_i),
      .pause_i             (pause_i),
      .req_band_o          (req_band),
      .req_band2_o         (req_band2),
      .issue_i             (issue),
      .match_valid_i       (match_valid),
      .match_output_i      (match_output),
      .match_output_next_i (match_output_next),
      .xfer_o              (xfer),
      .xfer_valid_o        (xfer_valid),
      .xfer_valid_input_o  (xfer_valid_input),
      .keep_o              (keep),
      .mcast_taken_input_o (mcast_taken_input),
      .mcast_taken_output_o(mcast_taken_output),
      .mcast_xfer_o        (mcast_xfer)
  );

  emb_formal_engine_pair #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pair (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .req_band_i          (req_band),
      .req_band2_i         (req_band2),
      .mcast_taken_input_i (mcast_taken_input),
      .mcast_taken_output_i(mcast_taken_output),
      .issued_valid_i      (xfer_valid),
      .issued_xfer_i       (xfer),
      .issued_keep_i       (keep),
      .phase_o             (phase),
      .slot_o              (slot),
      .issue_o             (issue),
      .work_valid_o        (work_valid),
      .work_output_o       (work_output),
      .match_valid_o       (engine_valid),
      .match_output_o      (engine_output),
      .match_output_next_o (engine_output_next)
  );

  // The input is the next state of the active set, as the control block presents it. A commit
  // changes the plane fence at any slot boundary, never to both planes, and the control block
  // loads the fence in the first cycle after reset. The thresholds, caps, weight, wait
  // thresholds and the rest of the active set stay free in every cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
      running_q <= 1'b0;
    end else begin
      cfg <= cfg_next_i;
      running_q <= 1'b1;
    end
  end

  always_comb begin
    assume (cfg_next_i.plane_fence != plane_fence_e'(2'd3));
    if (running_q && (phase != PHASE_W'(SLOT_CYCLES - 1))) begin
      assume (cfg_next_i.plane_fence == cfg.plane_fence);
    end
  end

  // Hand every slice and the multicast scheduler the pair's slot timer
  assign slot_time.phase = phase;
  assign slot_time.slot = SLOT_W'(slot);
  assign slot_time.slot_diag = PORT_W'(slot) & PORT_W'(NUM_PORTS - 1);
  assign slot_time.issue = issue;

  // The engine of the current slot's parity hands its matching to the issue
  assign match_valid  = engine_valid[slot[0]];
  assign match_output = engine_output[slot[0]];

  // The engine that ends its run in phase 7 hands its result over a cycle early
  assign match_output_next = engine_output_next[!slot[0]];

  // Count the users of every output and check every input for a second use
  logic [NUM_PORTS-1:0][1:0] output_users;
  logic                      matching_ok;
  logic [          2:0]      pairs;

  always_comb begin
    matching_ok = 1'b1;
    output_users = '0;
    pairs = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (xfer[i].matched && mcast_xfer[i].valid) begin
        matching_ok = 1'b0;
      end
      if (xfer[i].matched) begin
        pairs = pairs + 1'b1;
        if (32'(xfer[i].output_port) >= NUM_PORTS) begin
          matching_ok = 1'b0;
        end
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (xfer[i].matched && (xfer[i].output_port == PORT_W'(j))) begin
          output_users[j] = output_users[j] + 1'b1;
        end
        if (mcast_xfer[i].dest[j]) begin
          output_users[j] = output_users[j] + 1'b1;
        end
      end
      if (mcast_xfer[i].dest[MAX_PORTS-1:NUM_PORTS] != '0) begin
        matching_ok = 1'b0;
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (output_users[j] > 2'd1) begin
        matching_ok = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_valid_matching : assert (matching_ok);
    end
  end

  // Check the registered transfers against the fence of their issue cycle: one cell per pair
  // with a plane fenced, each cell on a plane in use, on its own bank's plane with none fenced
  logic [NUM_PLANES-1:0] plane_open;
  logic                  planes_ok;
  logic                  crossed;
  logic                  mcast_crossed;

  plane_fence_e fence_q;

  always_ff @(posedge clk_i) begin
    fence_q <= cfg.plane_fence;
  end

  assign plane_open = planes_in_use(fence_q);

  always_comb begin
    planes_ok = 1'b1;
    crossed = 1'b0;
    mcast_crossed = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if ((xfer[i].count != 2'd0) && !plane_open[xfer[i].plane[0]]) begin
        planes_ok = 1'b0;
      end
      if ((xfer[i].count == 2'd2) && (fence_q != FENCE_NONE)) begin
        planes_ok = 1'b0;
      end
      if ((xfer[i].count == 2'd2) && !plane_open[xfer[i].plane[1]]) begin
        planes_ok = 1'b0;
      end
      if ((fence_q == FENCE_NONE) && (xfer[i].count != 2'd0) && (xfer[i].plane !=
          {xfer[i].count[1] && !xfer[i].head_bank, xfer[i].head_bank})) begin
        planes_ok = 1'b0;
      end
      if ((mcast_xfer[i].dest != '0) && !plane_open[mcast_xfer[i].plane]) begin
        planes_ok = 1'b0;
      end
      if ((fence_q == FENCE_NONE) && (mcast_xfer[i].plane != mcast_xfer[i].head_bank)) begin
        planes_ok = 1'b0;
      end
      if ((xfer[i].count != 2'd0) && (xfer[i].plane[0] != xfer[i].head_bank)) begin
        crossed = 1'b1;
      end
      if ((mcast_xfer[i].dest != '0) && (mcast_xfer[i].plane != mcast_xfer[i].head_bank)) begin
        mcast_crossed = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && xfer_valid) begin
      a_planes_in_use : assert (planes_ok);
    end
  end

  // Reach an issue with four pairs matched, and one with a multicast copy beside a pair
  logic mcast_beside_pair;

  always_comb begin
    mcast_beside_pair = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (mcast_xfer[i].dest != '0 && pairs != '0) begin
        mcast_beside_pair = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && xfer_valid) begin
      c_four_pairs : cover (pairs == 3'd4);
      c_mcast_beside_pair : cover (mcast_beside_pair);
      c_single_plane_crossed : cover ((fence_q != FENCE_NONE) && crossed);
      c_mcast_crossed : cover (mcast_crossed);
    end
  end

endmodule
