// Request builder

`include "emb_assert.svh"

module emb_request_builder
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter int unsigned EGRESS_CELLS = 128,
    parameter bit MCAST_EN = 1'b1
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic           [  PHASE_W-1:0]                                    phase_i,
    input  slot_time_t     [NUM_PORTS-1:0]                                    slice_time_i,
    input  slot_time_t                                                        mcast_time_i,
    input  cfg_t                                                              cfg_i,
    input  cfg_t                                                              cfg_next_i,
    input  enq_notice_t    [NUM_PORTS-1:0]                                    enq_i,
    input  head_stamp_t    [NUM_PORTS-1:0]                                    head_stamp_i,
    input  mcast_cell_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window_i,
    input  credit_ret_t    [NUM_PORTS-1:0]                                    credit_i,
    input  credit_ret_t    [NUM_PORTS-1:0][  NUM_BANKS-1:0]                   drop_credit_i,
    input  credit_cancel_t [NUM_PORTS-1:0][  NUM_BANKS-1:0]                   cancel_i,
    input  logic           [NUM_PORTS-1:0]                                    flush_i,
    input  logic           [NUM_PORTS-1:0]                                    fence_i,
    input  logic           [NUM_PORTS-1:0]                                    fence_next_i,
    input  logic           [NUM_PORTS-1:0]                                    credit_reset_i,
    input  logic           [NUM_PORTS-1:0][NUM_CLASSES-1:0]                   pause_i,
    output logic           [NUM_PORTS-1:0][  NUM_PORTS-1:0][      BAND_W-1:0] req_band_o,
    output logic           [NUM_PORTS-1:0][  NUM_PORTS-1:0][      BAND_W-1:0] req_band2_o,
    input  logic                                                              issue_i,
    input  logic           [NUM_PORTS-1:0]                                    match_valid_i,
    input  logic           [NUM_PORTS-1:0][     PORT_W-1:0]                   match_output_i,
    input  logic           [NUM_PORTS-1:0][     PORT_W-1:0]                   match_output_next_i,
    output xfer_t          [NUM_PORTS-1:0]                                    xfer_o,
    output logic                                                              xfer_valid_o,
    output logic           [NUM_PORTS-1:0]                                    xfer_valid_input_o,
    output logic           [NUM_PORTS-1:0]                                    keep_o,
    output logic           [NUM_PORTS-1:0]                                    mcast_taken_input_o,
    output logic           [NUM_PORTS-1:0]                                    mcast_taken_output_o,
    output mcast_xfer_t    [NUM_PORTS-1:0]                                    mcast_xfer_o
);

  // One registered copy of the credit check and of the pause mask per slice, and one for the
  // multicast scheduler
  localparam int unsigned NUM_READERS = NUM_PORTS + (MCAST_EN ? 1 : 0);

  // A downstream pause counts once it has been high for a whole slot
  localparam int unsigned HELD_CYCLES = SLOT_CYCLES;
  localparam int unsigned RUN_W = $clog2(HELD_CYCLES);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(HELD_CYCLES - 1);

  // Samples of the held pause taken for the snapshots, and the phase that takes them
  localparam int unsigned SAMPLES = 3;
  localparam logic [PHASE_W-1:0] SAMPLE_PHASE = PHASE_W'(SLOT_CYCLES - 3);

  logic        [NUM_READERS-1:0][  NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take;
  logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0][      RUN_W-1:0]                  run_q;
  logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                                   held_next;
  logic        [    SAMPLES-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_sample_q;
  logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                                   pause_next;
  logic        [NUM_READERS-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_q;
  logic        [NUM_READERS-1:0][  NUM_PORTS-1:0]                                   fence_q;
  xfer_t       [  NUM_PORTS-1:0]                                                    grant;
  logic        [  NUM_PORTS-1:0]                                                    keep;
  logic        [  NUM_PORTS-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  promoted;
  logic        [  NUM_PORTS-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  head_bank;
  logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                                   turn_pause_q;
  logic        [  NUM_PORTS-1:0]                                                    mcast_held;
  mcast_xfer_t [  NUM_PORTS-1:0]                                                    mcast_issue;

  // Count the cycles of each pause, up to the seven before the cycle that completes a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!pause_i[j][c]) begin
            run_q[j][c] <= '0;
          end else if (run_q[j][c] != RUN_FULL) begin
            run_q[j][c] <= run_q[j][c] + 1'b1;
          end
        end
      end
    end
  end

  // Hold a pause in the cycle after its eighth, and fence a flushing output as if every class
  // were paused, so a multicast residue keeps the output for a later slot. The fence comes from
  // the flush unit's next state, so the registered mask holds it in exactly the cycles of the
  // flush.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held_next[j][c] = pause_i[j][c] && (run_q[j][c] == RUN_FULL);
      end
      pause_next[j] = held_next[j] | {NUM_CLASSES{fence_next_i[j]}};
    end
  end

  // Sample in phase 5 the held pause that the snapshot reads in phase 6. An issue comes 18
  // cycles after its snapshot, and the snapshots of the next two engines are taken before it,
  // so three samples are kept and the slices read the oldest in phase 7.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_sample_q <= '0;
    end else if (phase_i == SAMPLE_PHASE) begin
      held_sample_q <= {held_sample_q[SAMPLES-2:0], held_next};
    end
  end

  // Register the mask and the fence once per reader, the issue step reading the fence of its
  // own cycle beside the sample. Every copy has the same input, and keep stops synthesis from
  // merging them back into one register with 33 loads.
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_pause_reader
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pause_q[reader] <= '0;
        fence_q[reader] <= '0;
      end else begin
        pause_q[reader] <= pause_next;
        fence_q[reader] <= fence_next_i;
      end
    end
  end

  // Give the credit turn a copy of the mask of its own, kept apart from the readers' copies
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_pause_q <= '0;
    end else begin
      turn_pause_q <= pause_next;
    end
  end

  // Credits per output, bank and class, the credit turns per output and class and the pool
  // turns per output and bank
  emb_rb_credit #(
      .NUM_PORTS   (NUM_PORTS),
      .EGRESS_CELLS(EGRESS_CELLS),
      .NUM_READERS (NUM_READERS)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (cfg_i.credit_reserve),
      .grant_i      (grant),
      .mcast_issue_i(mcast_issue),
      .credit_i     (credit_i),
      .drop_credit_i(drop_credit_i),
      .cancel_i     (cancel_i),
      .reset_i      (credit_reset_i),
      .promoted_i   (promoted),
      .head_bank_i  (head_bank),
      .pause_i      (turn_pause_q),
      .held_i       (mcast_held),
      .can_take_o   (can_take)
  );

  // Committed state and requests per input
  for (genvar input_index = 0; input_index < NUM_PORTS; input_index++) begin : g_slice
    emb_rb_slice #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS)
    ) u_slice (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .phase_i            (slice_time_i[input_index].phase),
        .slot_i             (slice_time_i[input_index].slot[AGE_W-1:0]),
        .age_limit_i        (cfg_i.age_limit),
        .thresh_count_next_i(cfg_next_i.thresh_count),
        .thresh_next_i      (cfg_next_i.thresh),
        .plane_fence_next_i (cfg_next_i.plane_fence),
        .weight_next_i      (cfg_next_i.weight),
        .wait_thresh_next_i (cfg_next_i.wait_thresh),
        .enq_i              (enq_i[input_index]),
        .head_stamp_i       (head_stamp_i[input_index]),
        .flush_i            (flush_i[input_index]),
        .pause_i            (pause_q[input_index]),
        .held_sample_i      (held_sample_q[SAMPLES-1]),
        .fence_i            (fence_q[input_index]),
        .can_take_i         (can_take[input_index]),
        .issue_i            (slice_time_i[input_index].issue),
        .match_valid_i      (match_valid_i[input_index]),
        .match_output_i     (match_output_i[input_index]),
        .match_output_next_i(match_output_next_i[input_index]),
        .grant_o            (grant[input_index]),
        .keep_o             (keep[input_index]),
        .promoted_o         (promoted[input_index]),
        .head_bank_o        (head_bank[input_index]),
        .req_band_o         (req_band_o[input_index]),
        .req_band2_o        (req_band2_o[input_index])
    );

    // Register the issue strobe again for this input's dequeue sequencer, from the slice's own
    // copy of the slot timer, so that synthesis keeps it apart from the others
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xfer_valid_input_o[input_index] <= 1'b0;
      end else begin
        xfer_valid_input_o[input_index] <= slice_time_i[input_index].issue;
      end
    end

    logic unused_time;
    assign unused_time = ^{slice_time_i[input_index].slot[SLOT_W-1:AGE_W],
                           slice_time_i[input_index].slot_diag};
  end

  // Multicast scheduler
  if (MCAST_EN) begin : g_mcast
    emb_mcast_sched #(
        .NUM_PORTS(NUM_PORTS)
    ) u_mcast_sched (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .phase_i       (mcast_time_i.phase),
        .issue_i       (mcast_time_i.issue),
        .flush_i       (flush_i),
        .plane_fence_i (cfg_i.plane_fence),
        .pause_i       (pause_q[NUM_PORTS]),
        .fence_i       (fence_q[NUM_PORTS]),
        .can_take_i    (can_take[NUM_PORTS]),
        .window_i      (mcast_window_i),
        .taken_input_o (mcast_taken_input_o),
        .taken_output_o(mcast_taken_output_o),
        .held_input_o  (mcast_held),
        .issue_o       (mcast_issue),
        .xfer_o        (mcast_xfer_o)
    );
  end else begin : g_no_mcast
    logic unused_mcast;
    assign unused_mcast = ^{mcast_window_i, mcast_time_i.phase, mcast_time_i.issue};
    assign mcast_taken_input_o = '0;
    assign mcast_taken_output_o = '0;
    assign mcast_held = '0;
    assign mcast_issue = '0;
    assign mcast_xfer_o = '0;
  end

  // Caps, ingress and egress settings belong to other units
  logic unused_cfg;
  logic unused_time;
  assign unused_cfg = ^{cfg_i.band_cap, cfg_i.total_cap, cfg_i.admit_shift, cfg_i.xoff_level,
                        cfg_i.xon_level, cfg_i.strict, cfg_i.quantum};
  assign unused_time = ^{mcast_time_i.slot, mcast_time_i.slot_diag};

  // The slices copy only the bands' settings and the fence from the next state
  logic unused_cfg_next;
  assign unused_cfg_next = ^{cfg_next_i.band_cap, cfg_next_i.total_cap, cfg_next_i.admit_shift,
                             cfg_next_i.credit_reserve, cfg_next_i.xoff_level,
                             cfg_next_i.xon_level, cfg_next_i.age_limit, cfg_next_i.strict,
                             cfg_next_i.quantum};

  // Register the issued transfers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_o <= '0;
      keep_o <= '0;
      xfer_valid_o <= 1'b0;
    end else begin
      xfer_o <= grant;
      keep_o <= keep;
      xfer_valid_o <= issue_i;
    end
  end

  // A matching pairs each output with at most one input
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] holders;
  logic                                matching_fault;

  always_comb begin
    matching_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        holders[j][i] = match_valid_i[i] && (match_output_i[i] == PORT_W'(j));
      end
      if ((holders[j] & (holders[j] - 1'b1)) != '0) begin
        matching_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_matching_valid, issue_i |-> !matching_fault)

  // Multicast grants and unicast pairs of one issue use different ports
  logic mcast_overlap;

  always_comb begin
    mcast_overlap = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (mcast_issue[i].valid && match_valid_i[i]) begin
        mcast_overlap = 1'b1;
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (mcast_issue[i].grant[j] && (holders[j] != '0)) begin
          mcast_overlap = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_mcast_unicast_disjoint, issue_i |-> !mcast_overlap)

  // A fenced output gets no cell, unicast or multicast, and its credits are reset only inside
  // the fence
  logic fence_fault;

  always_comb begin
    fence_fault = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if ((grant[i].count != 2'd0) && (grant[i].output_port == PORT_W'(j)) && fence_i[j]) begin
          fence_fault = 1'b1;
        end
      end
      if ((mcast_issue[i].dest[NUM_PORTS-1:0] & fence_i) != '0) begin
        fence_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_fence_no_cell, !fence_fault)
  `EMB_ASSERT(a_credit_reset_fenced, (credit_reset_i & ~fence_i) == '0)

  // Every reader and the credit turn see the same mask, and every reader the fence of its cycle
  logic pause_copy_fault;

  always_comb begin
    pause_copy_fault = 1'b0;
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      pause_copy_fault = pause_copy_fault || (pause_q[reader] != pause_q[0]) ||
          (fence_q[reader] != fence_i);
    end
    pause_copy_fault = pause_copy_fault || (turn_pause_q != pause_q[0]);
  end

  `EMB_ASSERT(a_pause_copies_agree, !pause_copy_fault)

`ifndef SYNTHESIS
  // Keep the registered pause of the last eight cycles, low through reset, and the held pause
  // of the cycles since the snapshot of the matching that issues next
  localparam int unsigned ISSUE_LAG = 2 * SLOT_CYCLES + 2;

  logic [HELD_CYCLES-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_history_q;
  logic [  ISSUE_LAG-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] held_history_q;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_seen;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  fenced;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  issue_paused;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  held_seen_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_history_q <= '0;
      held_history_q  <= '0;
    end else begin
      pause_history_q <= {pause_history_q[HELD_CYCLES-2:0], pause_i};
      held_history_q  <= {held_history_q[ISSUE_LAG-2:0], held_seen};
    end
  end

  // Hold a pause that was high in each of the last eight cycles, and the pause of an issue in
  // this cycle: held in the cycle of its snapshot or fenced now
  always_comb begin
    held_seen = '1;
    for (int k = 0; k < HELD_CYCLES; k++) begin
      held_seen = held_seen & pause_history_q[k];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      fenced[j] = {NUM_CLASSES{fence_i[j]}};
    end
    issue_paused  = held_history_q[ISSUE_LAG-1] | fenced;
    held_seen_due = held_history_q[ISSUE_LAG-2];
  end

  `EMB_ASSERT(a_pause_registered, pause_q[0] == (held_seen | fenced))
  `EMB_ASSERT(
      a_issue_pause_sampled,
      (phase_i == PHASE_W'(SLOT_CYCLES - 1)) |-> (held_sample_q[SAMPLES-1] == held_seen_due))

  // No issue moves a cell of a class paused at the issue, and every multicast grant names only
  // outputs whose class was not held at its snapshot, so the fence alone can close them there
  logic issue_pause_fault;

  always_comb begin
    issue_pause_fault = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        issue_pause_fault = issue_pause_fault || ((grant[i].count != 2'd0) &&
            (grant[i].output_port == PORT_W'(j)) && issue_paused[j][grant[i].cls]);
        issue_pause_fault = issue_pause_fault ||
            (mcast_issue[i].grant[j] && held_history_q[ISSUE_LAG-1][j][mcast_issue[i].cls]);
      end
    end
  end

  `EMB_ASSERT(a_issue_pause, issue_i |-> !issue_pause_fault)
`endif

  // Issued pairs and copies use each input and each output at most once
  logic [NUM_PORTS-1:0][7:0] issued_users;
  logic                      issued_fault;

  always_comb begin
    issued_fault = 1'b0;
    issued_users = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (xfer_o[i].matched && mcast_xfer_o[i].valid) begin
        issued_fault = 1'b1;
      end
      if (xfer_o[i].matched && (32'(xfer_o[i].output_port) >= NUM_PORTS)) begin
        issued_fault = 1'b1;
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        issued_users[j] = issued_users[j] + 8'(xfer_o[i].matched
            && (xfer_o[i].output_port == PORT_W'(j))) + 8'(mcast_xfer_o[i].dest[j]);
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (issued_users[j] > 8'd1) begin
        issued_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_issued_matching_valid, !issued_fault)

  // Issues happen in phase 0 only
  `EMB_ASSERT(a_issue_phase, issue_i |-> (phase_i == '0))

  // The active fence never names both planes, and it holds from the issue to the registered
  // transfers, so they name only planes in use
  logic [NUM_PLANES-1:0] plane_open;
  logic                  issued_plane_fault;

  assign plane_open = planes_in_use(cfg_i.plane_fence);

  always_comb begin
    issued_plane_fault = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if ((xfer_o[i].count != 2'd0) && !plane_open[xfer_o[i].plane[0]]) begin
        issued_plane_fault = 1'b1;
      end
      if ((xfer_o[i].count == 2'd2) && !plane_open[xfer_o[i].plane[1]]) begin
        issued_plane_fault = 1'b1;
      end
      if ((mcast_xfer_o[i].dest != '0) && !plane_open[mcast_xfer_o[i].plane]) begin
        issued_plane_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_fence_one_plane, cfg_i.plane_fence != plane_fence_e'(2'd3))
  `EMB_ASSERT(a_issued_planes_open, xfer_valid_o |-> !issued_plane_fault)

  // Check every input's copy of the issue register against the shared one
  `EMB_ASSERT(a_xfer_valid_inputs, xfer_valid_input_o == {NUM_PORTS{xfer_valid_o}})

`ifndef SYNTHESIS
  // The next state leads the active set by exactly one cycle, from reset on, so every slice's
  // copy equals the active set
  cfg_t cfg_next_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_next_seen_q <= CFG_RESET;
    end else begin
      cfg_next_seen_q <= cfg_next_i;
    end
  end

  `EMB_ASSERT(a_cfg_next_ahead, cfg_next_seen_q == cfg_i)
`endif

  // Active thresholds are limited to 1 to 4
  `EMB_ASSERT(a_thresh_count_range,
              (cfg_i.thresh_count >= 3'd1) && (32'(cfg_i.thresh_count) <= MAX_THRESH))

endmodule
