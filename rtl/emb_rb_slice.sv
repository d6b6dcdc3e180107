// Request builder input slice

`include "emb_assert.svh"

module emb_rb_slice
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    localparam int unsigned OUT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic        [   PHASE_W-1:0]                                   phase_i,
    input  logic        [           2:0]                                   thresh_count_i,
    input  logic        [MAX_THRESH-1:0][      OCC_W-1:0]                  thresh_i,
    input  enq_notice_t                                                    enq_i,
    input  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input  logic        [ NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_i,
    input  logic                                                           issue_i,
    input  logic                                                           match_valid_i,
    input  logic        [    PORT_W-1:0]                                   match_output_i,
    output xfer_t                                                          grant_o,
    output logic        [ NUM_PORTS-1:0][     BAND_W-1:0]                  req_band_o,
    output logic        [ NUM_PORTS-1:0][     BAND_W-1:0]                  req_band2_o
);

  localparam int unsigned SWEEP_PHASES = 4;

  // Band of an occupancy under the active thresholds
  function automatic logic [BAND_W-1:0] band_of(input logic [OCC_W-1:0] occupancy,
                                                input logic [2:0] thresh_count,
                                                input logic [MAX_THRESH-1:0][OCC_W-1:0] thresh);
    logic [BAND_W-1:0] band;
    band = '0;
    if (occupancy != '0) begin
      for (int k = 0; k < MAX_THRESH; k++) begin
        if ((k < int'(thresh_count)) && (occupancy >= thresh[k])) begin
          band = band + 1'b1;
        end
      end
    end
    return band;
  endfunction

  // Band after the queue loses up to two cells
  function automatic logic [BAND_W-1:0] band2_of(input logic [OCC_W-1:0] occupancy,
                                                 input logic [2:0] thresh_count,
                                                 input logic [MAX_THRESH-1:0][OCC_W-1:0] thresh);
    logic [OCC_W-1:0] remaining;
    remaining = (occupancy > OCC_W'(2)) ? occupancy - OCC_W'(2) : '0;
    return band_of(remaining, thresh_count, thresh);
  endfunction

  // Committed state per (output, class)
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][ OCC_W-1:0] cocc_q;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]             head_q;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][BAND_W-1:0] band_q;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][BAND_W-1:0] band2_q;

  // Issue step
  logic                                                issue_hit;
  logic [      OUT_W-1:0]                              issue_output;
  logic [NUM_CLASSES-1:0][      OCC_W-1:0]             issue_cocc;
  logic [NUM_CLASSES-1:0]                              issue_head;
  logic [NUM_CLASSES-1:0][     BAND_W-1:0]             issue_band;
  logic [NUM_CLASSES-1:0]                              issue_eligible;
  logic                                                issue_any;
  logic [    CLASS_W-1:0]                              issue_cls;
  logic [     BAND_W-1:0]                              issue_best_band;
  logic [      OCC_W-1:0]                              chosen_cocc;
  logic                                                chosen_head;
  logic                                                pair_ok;
  logic [            1:0]                              issue_count;
  logic                                                issue_write;
  logic [      OCC_W-1:0]                              issue_cocc_after;
  logic                                                issue_head_after;
  logic [     BAND_W-1:0]                              issue_band_after;
  logic [     BAND_W-1:0]                              issue_band2_after;

  assign issue_hit = issue_i && match_valid_i;
  assign issue_output = match_output_i[OUT_W-1:0];

  // Read the matched pair's classes
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      issue_cocc[c] = cocc_q[issue_output][c];
      issue_head[c] = head_q[issue_output][c];
      issue_band[c] = band_of(issue_cocc[c], thresh_count_i, thresh_i);
      issue_eligible[c] = (issue_band[c] != BAND_NONE) && !pause_i[issue_output][c] &&
          can_take_i[issue_output][issue_head[c]][c];
    end
  end

  // Pick the eligible class with the highest band, ties to the higher class
  always_comb begin
    issue_any = 1'b0;
    issue_cls = '0;
    issue_best_band = BAND_NONE;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (issue_eligible[c] && (issue_band[c] >= issue_best_band)) begin
        issue_any = 1'b1;
        issue_cls = CLASS_W'(c);
        issue_best_band = issue_band[c];
      end
    end
  end

  assign chosen_cocc = issue_cocc[issue_cls];
  assign chosen_head = issue_head[issue_cls];
  assign pair_ok = can_take_i[issue_output][!chosen_head][issue_cls];

  // Count the cells that move
  always_comb begin
    issue_count = 2'd0;
    if (issue_hit && issue_any) begin
      if (chosen_cocc >= OCC_W'(2)) begin
        issue_count = pair_ok ? 2'd2 : 2'd1;
      end else begin
        issue_count = 2'd1;
      end
    end
  end

  assign issue_write = (issue_count != 2'd0);
  assign issue_cocc_after = chosen_cocc - OCC_W'(issue_count);
  assign issue_head_after = chosen_head ^ issue_count[0];
  assign issue_band_after = band_of(issue_cocc_after, thresh_count_i, thresh_i);
  assign issue_band2_after = band2_of(issue_cocc_after, thresh_count_i, thresh_i);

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
      end
    end
  end

  // Enqueue notice
  logic [ OUT_W-1:0] enq_output;
  logic              enq_same_queue;
  logic [ OCC_W-1:0] enq_base_cocc;
  logic              enq_base_head;
  logic [ OCC_W-1:0] enq_cocc_after;
  logic              enq_head_after;
  logic [BAND_W-1:0] enq_band_after;
  logic [BAND_W-1:0] enq_band2_after;

  assign enq_output = enq_i.output_port[OUT_W-1:0];

  // Fold in a same-cycle issue on the same queue
  assign enq_same_queue = issue_write && (issue_output == enq_output) && (issue_cls == enq_i.cls);
  assign enq_base_cocc = enq_same_queue ? issue_cocc_after : cocc_q[enq_output][enq_i.cls];
  assign enq_base_head = enq_same_queue ? issue_head_after : head_q[enq_output][enq_i.cls];
  assign enq_cocc_after = enq_base_cocc + 1'b1;
  assign enq_head_after = (enq_base_cocc == '0) ? enq_i.bank : enq_base_head;
  assign enq_band_after = band_of(enq_cocc_after, thresh_count_i, thresh_i);
  assign enq_band2_after = band2_of(enq_cocc_after, thresh_count_i, thresh_i);

  // Sweep one class of every output per cycle in phases 0 to 3
  logic                             sweep_active;
  logic [  CLASS_W-1:0]             sweep_cls;
  logic [NUM_PORTS-1:0][BAND_W-1:0] sweep_band;
  logic [NUM_PORTS-1:0][BAND_W-1:0] sweep_band2;

  assign sweep_active = (phase_i < PHASE_W'(SWEEP_PHASES));
  assign sweep_cls = phase_i[CLASS_W-1:0];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      sweep_band[j]  = band_of(cocc_q[j][sweep_cls], thresh_count_i, thresh_i);
      sweep_band2[j] = band2_of(cocc_q[j][sweep_cls], thresh_count_i, thresh_i);
    end
  end

  // Update committed state, the event winning over the sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cocc_q[j][c]  <= '0;
          head_q[j][c]  <= 1'b0;
          band_q[j][c]  <= BAND_NONE;
          band2_q[j][c] <= BAND_NONE;
        end
      end
    end else begin
      if (sweep_active) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          band_q[j][sweep_cls]  <= sweep_band[j];
          band2_q[j][sweep_cls] <= sweep_band2[j];
        end
      end

      // Later writes win, so the enqueue result covers a same-queue issue
      if (issue_write) begin
        cocc_q[issue_output][issue_cls]  <= issue_cocc_after;
        head_q[issue_output][issue_cls]  <= issue_head_after;
        band_q[issue_output][issue_cls]  <= issue_band_after;
        band2_q[issue_output][issue_cls] <= issue_band2_after;
      end
      if (enq_i.valid) begin
        cocc_q[enq_output][enq_i.cls]  <= enq_cocc_after;
        head_q[enq_output][enq_i.cls]  <= enq_head_after;
        band_q[enq_output][enq_i.cls]  <= enq_band_after;
        band2_q[enq_output][enq_i.cls] <= enq_band2_after;
      end
    end
  end

  // Request per output from the stored bands
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] eligible;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0] best_cls;
  logic [NUM_PORTS-1:0][     BAND_W-1:0] best_band;
  logic [NUM_PORTS-1:0][     BAND_W-1:0] second_band;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      // Mask classes that are empty, paused or out of credit
      for (int c = 0; c < NUM_CLASSES; c++) begin
        eligible[j][c] = (band_q[j][c] != BAND_NONE) && !pause_i[j][c] &&
            can_take_i[j][head_q[j][c]][c];
      end

      // Choose the class the issue step would take
      best_cls[j]  = '0;
      best_band[j] = BAND_NONE;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[j][c] && (band_q[j][c] >= best_band[j])) begin
          best_cls[j]  = CLASS_W'(c);
          best_band[j] = band_q[j][c];
        end
      end

      // Take the chosen class at its reduced band
      second_band[j] = BAND_NONE;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[j][c]) begin
          if (CLASS_W'(c) == best_cls[j]) begin
            if (band2_q[j][c] > second_band[j]) begin
              second_band[j] = band2_q[j][c];
            end
          end else if (band_q[j][c] > second_band[j]) begin
            second_band[j] = band_q[j][c];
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
      req_band_o  <= best_band;
      req_band2_o <= second_band;
    end
  end

  // Notices and matches name a real output
  `EMB_ASSERT(a_enq_output_range, enq_i.valid |-> (32'(enq_i.output_port) < NUM_PORTS))
  `EMB_ASSERT(a_match_output_range, issue_hit |-> (32'(match_output_i) < NUM_PORTS))

  // Counts stay within the buffer
  `EMB_ASSERT(a_issue_within_cocc, issue_hit |-> (OCC_W'(issue_count) <= chosen_cocc))
  `EMB_ASSERT(a_enq_no_overflow, enq_i.valid |-> (32'(enq_base_cocc) < VOQ_CELLS))

  // A moved class was eligible and its credits were free
  `EMB_ASSERT(a_issue_eligible, issue_write |-> issue_eligible[issue_cls])
  `EMB_ASSERT(a_pair_credit, (issue_count == 2'd2) |-> pair_ok)

endmodule
