// Multicast scheduler

`include "emb_assert.svh"

module emb_mcast_sched
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    localparam int unsigned OUT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic         [  PHASE_W-1:0]                                    phase_i,
    input  logic                                                            issue_i,
    input  logic         [NUM_PORTS-1:0]                                    flush_i,
    input  plane_fence_e                                                    plane_fence_i,
    input  logic         [NUM_PORTS-1:0][NUM_CLASSES-1:0]                   pause_i,
    input  logic         [NUM_PORTS-1:0]                                    fence_i,
    input  logic         [NUM_PORTS-1:0][  NUM_BANKS-1:0][ NUM_CLASSES-1:0] can_take_i,
    input  mcast_cell_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0][MCAST_WINDOW-1:0] window_i,
    output logic         [NUM_PORTS-1:0]                                    taken_input_o,
    output logic         [NUM_PORTS-1:0]                                    taken_output_o,
    output logic         [NUM_PORTS-1:0]                                    held_input_o,
    output mcast_xfer_t  [NUM_PORTS-1:0]                                    issue_o,
    output mcast_xfer_t  [NUM_PORTS-1:0]                                    xfer_o
);

  // The step runs in the last two phases of the slot before its engine starts
  localparam logic [PHASE_W-1:0] OFFER_PHASE = PHASE_W'(SLOT_CYCLES - 2);
  localparam logic [PHASE_W-1:0] GRANT_PHASE = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] ISSUE_PHASE = '0;

  // Keep the outputs already served rather than the residue. The committed head is entry 0 of the
  // window in every phase that reads it (6, 7 and 0), because the buffer shows the pop after a
  // last copy by phase 6, so a new head needs no reload.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] served_q;

  // Step results: the two outstanding steps and the one due for issue
  logic [NUM_PORTS-1:0]                                 newer_valid_q;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                newer_cls_q;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                newer_grant_q;
  logic [NUM_PORTS-1:0]                                 older_valid_q;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                older_cls_q;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                older_grant_q;
  logic [NUM_PORTS-1:0]                                 due_valid_q;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                due_cls_q;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                due_grant_q;

  // Offers registered at the end of the offer phase
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                offer_q;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                offer_cls_q;

  // Grant pointer per output
  logic [NUM_PORTS-1:0][      OUT_W-1:0]                pointer_q;

  // Find the outputs open to each class and bank for the step, and at the issue. A grant names
  // only outputs whose class was open at its step, and the issue keeps the pause of the step,
  // so only the fence of the issue cycle can close one of them there. The issue applies the
  // fence after its bank and class select, because the fence arrives late.
  logic [NUM_BANKS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] open_output;
  logic [NUM_BANKS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] issue_room;

  always_comb begin
    for (int e = 0; e < NUM_BANKS; e++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          open_output[e][c][j] = !pause_i[j][c] && can_take_i[j][e][c];
          issue_room[e][c][j]  = can_take_i[j][e][c];
        end
      end
    end
  end

  // Compute the committed residue of every queue
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_dest;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] committed_residue;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        head_dest[i][c] = window_i[i][c][0].valid ? window_i[i][c][0].dest[NUM_PORTS-1:0] : '0;
        committed_residue[i][c] = head_dest[i][c] & ~served_q[i][c];
      end
    end
  end

  // Find the speculative head after the two outstanding steps
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]                older_moved;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]                spec_valid;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]                spec_bank;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] spec_residue;
  mcast_cell_t                                                 next_cell;

  always_comb begin
    next_cell = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        // Start from the committed head
        spec_valid[i][c] = window_i[i][c][0].valid;
        spec_bank[i][c] = window_i[i][c][0].bank;
        spec_residue[i][c] = committed_residue[i][c];
        older_moved[i][c] = 1'b0;

        // Apply the older outstanding grant
        if (older_valid_q[i] && (older_cls_q[i] == CLASS_W'(c))) begin
          spec_residue[i][c] = spec_residue[i][c] & ~older_grant_q[i];
          if (spec_valid[i][c] && (spec_residue[i][c] == '0)) begin
            next_cell = window_i[i][c][1];
            older_moved[i][c] = 1'b1;
            spec_valid[i][c] = next_cell.valid;
            spec_bank[i][c] = next_cell.bank;
            spec_residue[i][c] = next_cell.valid ? next_cell.dest[NUM_PORTS-1:0] : '0;
          end
        end

        // Apply the newer outstanding grant
        if (newer_valid_q[i] && (newer_cls_q[i] == CLASS_W'(c))) begin
          spec_residue[i][c] = spec_residue[i][c] & ~newer_grant_q[i];
          if (spec_valid[i][c] && (spec_residue[i][c] == '0)) begin
            next_cell = older_moved[i][c] ? window_i[i][c][2] : window_i[i][c][1];
            spec_valid[i][c] = next_cell.valid;
            spec_bank[i][c] = next_cell.bank;
            spec_residue[i][c] = next_cell.valid ? next_cell.dest[NUM_PORTS-1:0] : '0;
          end
        end
      end
    end
  end

  // Mask by pauses and credits, then offer the highest class left
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                offer;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                offer_cls;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      offer[i] = '0;
      offer_cls[i] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        request[i][c] = spec_residue[i][c] & open_output[spec_bank[i][c]][c];
        if (request[i][c] != '0) begin
          offer[i] = request[i][c];
          offer_cls[i] = CLASS_W'(c);
        end
      end
    end
  end

  // Hold offers for the grant phase only. A flushing input offers nothing, because the buffer
  // still shows its old window until the flush ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
      offer_cls_q <= '0;
    end else if (phase_i == OFFER_PHASE) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        offer_q[i] <= flush_i[i] ? '0 : offer[i];
      end
      offer_cls_q <= offer_cls;
    end else begin
      offer_q <= '0;
      offer_cls_q <= '0;
    end
  end

  // Grant one offering input per output
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] offer_column;
  logic [NUM_PORTS-1:0]                grant_any;
  logic [NUM_PORTS-1:0][    OUT_W-1:0] grant_index;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] grant_onehot;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] grant_set;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        offer_column[j][i] = offer_q[i][j];
      end
    end
  end

  for (genvar output_index = 0; output_index < NUM_PORTS; output_index++) begin : g_grant
    emb_rr_arbiter #(
        .WIDTH(NUM_PORTS)
    ) u_arbiter (
        .request_i     (offer_column[output_index]),
        .pointer_i     (pointer_q[output_index]),
        .grant_valid_o (grant_any[output_index]),
        .grant_index_o (grant_index[output_index]),
        .grant_onehot_o(grant_onehot[output_index])
    );
  end

  // Let each input take every grant it receives
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        grant_set[i][j] = grant_onehot[j][i];
      end
      taken_input_o[i] = |grant_set[i];
    end
  end

  assign taken_output_o = grant_any;

  // Hold the inputs of the newest step from its engine's first cycle to the next step, for the
  // credit turn
  assign held_input_o   = newer_valid_q;

  // Move pointers and shift the step results at the end of the grant phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      newer_valid_q <= '0;
      newer_cls_q <= '0;
      newer_grant_q <= '0;
      older_valid_q <= '0;
      older_cls_q <= '0;
      older_grant_q <= '0;
      due_valid_q <= '0;
      due_cls_q <= '0;
      due_grant_q <= '0;
    end else if (phase_i == GRANT_PHASE) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (grant_any[j]) begin
          pointer_q[j] <= (32'(grant_index[j]) == NUM_PORTS - 1) ? '0 : grant_index[j] + 1'b1;
        end
      end
      newer_valid_q <= taken_input_o;
      newer_cls_q <= offer_cls_q;
      newer_grant_q <= grant_set;
      older_valid_q <= newer_valid_q;
      older_cls_q <= newer_cls_q;
      older_grant_q <= newer_grant_q;
      due_valid_q <= older_valid_q;
      due_cls_q <= older_cls_q;
      due_grant_q <= older_grant_q;
    end
  end

  // Decode the active fence of the issue cycle
  logic [NUM_PLANES-1:0] plane_open;
  logic                  single_plane;

  assign plane_open   = planes_in_use(plane_fence_i);
  assign single_plane = (plane_open != '1);

  // Issue the due step against the committed head
  logic        [NUM_PORTS-1:0]                issue_hit;
  mcast_cell_t [NUM_PORTS-1:0]                issue_head;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] issue_residue;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] issue_copies;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] issue_open;
  logic        [NUM_PORTS-1:0]                issue_sent;
  logic        [NUM_PORTS-1:0]                issue_last;
  mcast_xfer_t [NUM_PORTS-1:0]                issue_record;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      issue_hit[i] = issue_i && due_valid_q[i] && !flush_i[i];
      issue_head[i] = window_i[i][due_cls_q[i]][0];
      issue_residue[i] = committed_residue[i][due_cls_q[i]];
      issue_open[i] = due_grant_q[i] & issue_room[issue_head[i].bank][due_cls_q[i]] & ~fence_i;
      issue_copies[i] = issue_hit[i] ? (issue_residue[i] & issue_open[i]) : '0;
      issue_sent[i] = (issue_copies[i] != '0);

      // A copy is the last when the whole residue is open, which reads the residue and the open
      // outputs in parallel rather than after the copies
      issue_last[i] = issue_hit[i] && (issue_residue[i] != '0) &&
          ((issue_residue[i] & ~issue_open[i]) == '0);

      // Drive the bank and plane with every grant rather than after the copies are known, which
      // keeps the late copy reduction off those bits. The credit unit reads them only beside a
      // copy, and the registered transfer clears them when nothing is sent.
      issue_o[i] = '0;
      if (issue_hit[i]) begin
        issue_o[i].valid = 1'b1;
        issue_o[i].cls = due_cls_q[i];
        issue_o[i].grant[NUM_PORTS-1:0] = due_grant_q[i];
        issue_o[i].head_bank = issue_head[i].bank;
        issue_o[i].plane = plane_of(issue_head[i].bank, plane_open);
        issue_o[i].last = issue_last[i];
        issue_o[i].dest[NUM_PORTS-1:0] = issue_copies[i];
      end

      issue_record[i] = issue_o[i];
      if (!issue_sent[i]) begin
        issue_record[i].head_bank = 1'b0;
        issue_record[i].plane = 1'b0;
      end
    end
  end

  // Record served outputs, start afresh on the next cell after the last copy, and forget the
  // committed heads of a flushing input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (flush_i[i]) begin
          served_q[i] <= '0;
        end else if (issue_sent[i]) begin
          served_q[i][due_cls_q[i]] <= issue_last[i] ? '0 :
              (served_q[i][due_cls_q[i]] | issue_copies[i]);
        end
      end
    end
  end

  // Register the issued transfers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_o <= '0;
    end else begin
      xfer_o <= issue_record;
    end
  end

  // Collect faults on the step, the window and the issue
  logic settled;
  logic window_fault;
  logic served_fault;
  logic offer_fault;
  logic grant_fault;
  logic due_fault;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] due_column;

  assign settled = (phase_i == OFFER_PHASE) || (phase_i == GRANT_PHASE) || (phase_i == ISSUE_PHASE);

  always_comb begin
    window_fault = 1'b0;
    served_fault = 1'b0;
    offer_fault = 1'b0;
    grant_fault = 1'b0;
    due_fault = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int k = 0; k + 1 < MCAST_WINDOW; k++) begin
          if (window_i[i][c][k+1].valid &&
              (!window_i[i][c][k].valid || (window_i[i][c][k+1].bank == window_i[i][c][k].bank))) begin
            window_fault = 1'b1;
          end
        end
        if ((served_q[i][c] != '0) && (committed_residue[i][c] == '0 ||
                                       (served_q[i][c] & ~head_dest[i][c]) != '0)) begin
          served_fault = 1'b1;
        end
      end
      if ((offer[i] & ~spec_residue[i][offer_cls[i]]) != '0) begin
        offer_fault = 1'b1;
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        offer_fault = offer_fault || (offer[i][j] && pause_i[j][offer_cls[i]]);
      end
      if ((grant_set[i] & ~offer_q[i]) != '0) begin
        grant_fault = 1'b1;
      end
      if ((issue_o[i].dest & ~issue_o[i].grant) != '0) begin
        due_fault = 1'b1;
      end
      due_fault = due_fault || ((issue_copies[i] & fence_i) != '0);
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        due_column[j][i] = due_valid_q[i] && due_grant_q[i][j];
      end
      if ((due_column[j] & (due_column[j] - 1'b1)) != '0) begin
        due_fault = 1'b1;
      end
    end
  end

  // Linked cells are contiguous and alternate banks, and a head with copies left is present
  `EMB_ASSERT(a_window_ordered, settled |-> !window_fault)
  `EMB_ASSERT(a_served_head_present, settled |-> !served_fault)

  // A grant names only outputs of the residue its offer came from, open to its class
  `EMB_ASSERT(a_offer_in_residue, (phase_i == OFFER_PHASE) |-> !offer_fault)
  `EMB_ASSERT(a_grant_in_offer, !grant_fault)

  // Copies stay inside the grant and away from fenced outputs, and each output serves one input
  // per step
  `EMB_ASSERT(a_dest_in_grant, !due_fault)

  // The cell crosses the plane of its bank on two planes and the plane in use on one
  logic [NUM_PORTS-1:0] plane_fault;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      plane_fault[i] = 1'b0;
      if (issue_sent[i]) begin
        if (!plane_open[issue_record[i].plane]) begin
          plane_fault[i] = 1'b1;
        end
        if (!single_plane && (issue_record[i].plane != issue_record[i].head_bank)) begin
          plane_fault[i] = 1'b1;
        end
      end else if (issue_record[i].plane || issue_record[i].head_bank || issue_o[i].last ||
                   (issue_o[i].dest != '0)) begin
        plane_fault[i] = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_mcast_plane, plane_fault == '0)

  // Issues happen in phase 0, and a due step is never skipped
  `EMB_ASSERT(a_issue_phase, issue_i |-> (phase_i == ISSUE_PHASE))
  `EMB_ASSERT(a_due_issued, ((phase_i == ISSUE_PHASE) && (due_valid_q != '0)) |-> issue_i)

  // Pointers name a real input
  for (genvar output_index = 0; output_index < NUM_PORTS; output_index++) begin : g_pointer_check
    `EMB_ASSERT(a_pointer_range, 32'(pointer_q[output_index]) < NUM_PORTS)
  end

endmodule
