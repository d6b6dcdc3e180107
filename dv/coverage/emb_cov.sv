// Functional coverage

// Band and iteration of every accept
module emb_cov_engine
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    localparam int unsigned IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              accept_go_q,
    input logic [int'(BAND_TOP)-1:0]         iter_band_q,
    input logic                              iter_first_q,
    input logic [CAP_W-1:0]                  total_iter_q,
    input logic [NUM_PORTS-1:0]              accept_valid,
    input logic [NUM_PORTS-1:0][IDX_W-1:0]   accept_index,
    input logic [IDX_W-1:0]                  diag_q
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_grant_band_iteration with function sample (int unsigned band, int unsigned iteration);
    cp_band: coverpoint band {
      bins band_1 = {1};
      bins band_2 = {2};
      bins band_3 = {3};
      bins band_4 = {4};
      bins band_5 = {5};
    }
    cp_iteration: coverpoint iteration {
      bins iteration_0 = {0};
      bins iteration_1 = {1};
      bins iteration_2 = {2};
      bins iteration_3 = {3};
      bins iteration_4 = {4};
      bins iteration_5 = {5};
      bins iteration_6 = {6};
      bins iteration_7 = {7};
    }
    band_x_iteration: cross cp_band, cp_iteration;
  endgroup

  covergroup cg_top_diagonal with function sample (int unsigned hit);
    cp_diagonal: coverpoint hit {bins diagonal_pair_matched = {1};}
  endgroup

  cg_grant_band_iteration grant_band_iteration = new;
  cg_top_diagonal top_diagonal = new;

  // Output on the run's diagonal for input i
  function automatic int unsigned diagonal_output(input int unsigned i);
    return (i + int'(diag_q)) % NUM_PORTS;
  endfunction

  // Sample every accepted pair in its accept cycle; the grant cycle has already counted it
  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni && accept_go_q) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (accept_valid[i]) begin
          for (int b = 0; b < int'(BAND_TOP); b++) begin
            if (iter_band_q[b]) grant_band_iteration.sample(b + 1, int'(total_iter_q) - 1);
          end

          // Count a diagonal pair accepted in the first iteration of the top band
          if (iter_band_q[int'(BAND_TOP)-1] && iter_first_q
              && (int'(accept_index[i]) == diagonal_output(i))) begin
            top_diagonal.sample(1);
          end
        end
      end
    end
  end

endmodule

// Issue step of one input: band by class, credits left, and queues matched by both engines
module emb_cov_slice
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned EGRESS_BANK_CELLS = 64,
    localparam int unsigned OUT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   issue_i,
    input logic                                                   issue_hit,
    input logic                                                   issue_write,
    input logic [OUT_W-1:0]                                       issue_output,
    input logic [CLASS_W-1:0]                                     issue_cls,
    input logic [BAND_W-1:0]                                      issue_best_band,
    input logic [1:0]                                             issue_count,
    input logic [NUM_CLASSES-1:0][OCC_W-1:0]                      issue_cocc,
    input logic [NUM_CLASSES-1:0]                                 issue_head,
    input logic [NUM_CLASSES-1:0][BAND_W-1:0]                     issue_band,
    input logic                                                   match_valid_i,
    input logic [PORT_W-1:0]                                      match_output_i,
    input logic                                                   sweep_active,
    input logic [CLASS_W-1:0]                                     sweep_cls,
    input logic                                                   sweep_promote[NUM_PORTS],
    input logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used,
    input logic [CREDIT_W-1:0]                                    total[NUM_PORTS][NUM_BANKS],
    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0]                   reserve
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_issue_band_class with function sample (int unsigned band, int unsigned cls);
    cp_band: coverpoint band {
      bins band_1 = {1};
      bins band_2 = {2};
      bins band_3 = {3};
      bins band_4 = {4};
      bins band_5 = {5};
    }
    cp_class: coverpoint cls {
      bins class_0 = {0};
      bins class_1 = {1};
      bins class_2 = {2};
      bins class_3 = {3};
    }
    band_x_class: cross cp_band, cp_class;
  endgroup

  covergroup cg_issue_credit with function sample (int unsigned head_left, int unsigned other_left,
                                                     int unsigned moved);
    cp_head_left: coverpoint head_left {
      bins left_0 = {0};
      bins left_1 = {1};
      bins left_2_or_more = {[2:$]};
    }
    cp_other_left: coverpoint other_left {
      bins left_0 = {0};
      bins left_1 = {1};
      bins left_2_or_more = {[2:$]};
    }
    cp_moved: coverpoint moved {
      bins moved_0 = {0};
      bins moved_1 = {1};
      bins moved_2 = {2};
    }
    head_x_moved: cross cp_head_left, cp_moved;
    other_x_moved: cross cp_other_left, cp_moved;
  endgroup

  covergroup cg_both_engines with function sample (int unsigned cells);
    cp_cells: coverpoint cells {
      bins one_cell = {1};
      bins two_cells = {2};
    }
  endgroup

  covergroup cg_promoted_same_cycle with function sample (int unsigned hit);
    cp_set_and_cleared: coverpoint hit {bins set_and_cleared = {1};}
  endgroup

  cg_issue_band_class issue_band_class = new;
  cg_issue_credit issue_credit = new;
  cg_both_engines both_engines = new;
  cg_promoted_same_cycle promoted_same_cycle = new;

  // Credits that class cls could still take in bank e of output j
  function automatic int unsigned credits_left(input int unsigned j, input int unsigned e,
                                               input int unsigned cls);
    int unsigned bank_free;
    int unsigned class_room;
    int unsigned pool;
    int unsigned pool_used;
    int unsigned reserve_sum;
    pool_used = 0;
    reserve_sum = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reserve_sum += int'(reserve[c]);
      if (used[j][e][c] > reserve[c]) pool_used += int'(used[j][e][c]) - int'(reserve[c]);
    end
    pool = (reserve_sum < EGRESS_BANK_CELLS) ? EGRESS_BANK_CELLS - reserve_sum : 0;
    bank_free = EGRESS_BANK_CELLS - int'(total[j][e]);
    class_room = (used[j][e][cls] < reserve[cls]) ? int'(reserve[cls]) - int'(used[j][e][cls]) : 0;
    class_room += (int'(pool) > pool_used) ? int'(pool) - pool_used : 0;
    return (bank_free < class_room) ? bank_free : class_room;
  endfunction

  // Previous issue of this input, made by the other engine
  logic             last_matched_q;
  logic [OUT_W-1:0] last_output_q;
  int unsigned      last_cocc_q;

  int unsigned      chosen;
  int unsigned      chosen_band;
  logic             any_cell;

  // Class the issue took, or the one it would take if every class were eligible
  always_comb begin
    chosen = int'(issue_cls);
    chosen_band = 0;
    any_cell = issue_write;
    if (!issue_write) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (issue_cocc[c] != '0 && int'(issue_band[c]) >= chosen_band) begin
          chosen = c;
          chosen_band = int'(issue_band[c]);
          any_cell = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni) begin
      if (issue_write) issue_band_class.sample(int'(issue_best_band), int'(issue_cls));
      if (issue_hit && any_cell) begin
        issue_credit.sample(credits_left(int'(issue_output), int'(issue_head[chosen]), chosen),
                            credits_left(int'(issue_output), int'(!issue_head[chosen]), chosen),
                            int'(issue_count));
      end

      // Sample a pair that the previous issue also matched, by the cells its queue held then
      if (issue_i) begin
        if (issue_hit && last_matched_q && (last_output_q == issue_output)) begin
          both_engines.sample(last_cocc_q);
        end
        last_matched_q <= issue_hit && issue_write;
        last_output_q <= issue_output;
        last_cocc_q <= int'(issue_cocc[issue_cls]);
      end

      if (sweep_active && issue_write && (issue_cls == sweep_cls) && sweep_promote[issue_output]) begin
        promoted_same_cycle.sample(1);
      end
    end else begin
      last_matched_q <= 1'b0;
    end
  end

endmodule

// Wait weight in one input slice: bands reached, weight switches and events that meet the sweep
module emb_cov_wait
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               wait_weight,
    input logic [    PHASE_W-1:0]             phase_i,
    input logic                               flush_i,
    input logic                               issue_hit,
    input logic                               issue_write,
    input logic [    CLASS_W-1:0]             issue_cls,
    input logic [NUM_CLASSES-1:0][ OCC_W-1:0] issue_cocc,
    input logic [NUM_CLASSES-1:0][BAND_W-1:0] issue_band,
    input logic [      OCC_W-1:0]             issue_cocc_after,
    input logic [  NUM_PORTS-1:0][BAND_W-1:0] req_band_o,
    input logic                               sweep_active,
    input logic [    CLASS_W-1:0]             sweep_cls,
    input logic                               enq_valid,
    input logic [    CLASS_W-1:0]             enq_cls,
    input logic                               enq_band_write
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_wait_band with function sample (int unsigned band);
    cp_band: coverpoint band {
      bins band_0 = {0};
      bins band_1 = {1};
      bins band_2 = {2};
      bins band_3 = {3};
      bins band_4 = {4};
    }
  endgroup

  covergroup cg_weight_switch with function sample (int unsigned to_wait, int unsigned moved);
    cp_direction: coverpoint to_wait {
      bins wait_to_occupancy = {0};
      bins occupancy_to_wait = {1};
    }
    cp_boundary_issue: coverpoint moved {
      bins nothing_moved = {0};
      bins cells_moved = {1};
    }
    direction_x_issue: cross cp_direction, cp_boundary_issue;
  endgroup

  covergroup cg_wait_sweep_issue with function sample (int unsigned emptied);
    cp_queue: coverpoint emptied {
      bins left_non_empty = {0};
      bins emptied = {1};
    }
  endgroup

  covergroup cg_wait_sweep_notice with function sample (int unsigned sets_band);
    cp_notice: coverpoint sets_band {
      bins band_kept = {0};
      bins band_set = {1};
    }
  endgroup

  cg_wait_band wait_band = new;
  cg_weight_switch weight_switch = new;
  cg_wait_sweep_issue wait_sweep_issue = new;
  cg_wait_sweep_notice wait_sweep_notice = new;

  logic wait_weight_q;

  always_ff @(posedge clk_i) begin
    wait_weight_q <= rst_ni && wait_weight;
    if (armed_q && rst_ni) begin
      // Threshold bands of the snapshot's requests, and of every class holding cells at an issue
      if (wait_weight && (phase_i == PHASE_W'(SLOT_CYCLES - 1))) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if ((req_band_o[j] != BAND_NONE) && (req_band_o[j] != BAND_TOP)) begin
            wait_band.sample(int'(req_band_o[j]));
          end
        end
      end
      if (wait_weight && issue_hit) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if ((issue_cocc[c] != '0) && (issue_band[c] != BAND_TOP)) begin
            wait_band.sample(int'(issue_band[c]));
          end
        end
      end

      // The first cycle under a new weight is the phase 0 of the boundary issue
      if (wait_weight != wait_weight_q) weight_switch.sample(int'(wait_weight), int'(issue_write));

      if (wait_weight && sweep_active && issue_write && (issue_cls == sweep_cls)) begin
        wait_sweep_issue.sample(int'(issue_cocc_after == '0));
      end
      if (wait_weight && sweep_active && enq_valid && !flush_i && (enq_cls == sweep_cls)) begin
        wait_sweep_notice.sample(int'(enq_band_write));
      end
    end
  end

endmodule

// Deficit round robin events at one egress port
module emb_cov_sched
  import emb_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start,
    input logic                   drr_start,
    input logic                   drr_keep,
    input logic [NUM_CLASSES-1:0] strict_eligible,
    input logic [NUM_CLASSES-1:0] group_eligible,
    input logic                   flush_start_i,
    input logic                   open_cells
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_drr with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins deficit_carried = {0};
      bins strict_over_group = {1};
    }
  endgroup

  covergroup cg_output_flush with function sample (int unsigned hit);
    cp_cell_in_transmission: coverpoint hit {bins cell_in_transmission = {1};}
  endgroup

  cg_drr drr = new;
  cg_output_flush output_flush = new;

  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni) begin
      if (drr_start && drr_keep) drr.sample(0);
      if (start && (strict_eligible != '0) && (group_eligible != '0)) drr.sample(1);

      // A cell started before the flush and not yet sent in full
      if (flush_start_i && open_cells) output_flush.sample(1);
    end
  end

endmodule

// Flush of an input while it receives a cell, and port disable and discard at the ingress
module emb_cov_ingress (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       flush_after_q,
    input logic [2:0] beat_q,
    input logic       input_disable_i,
    input logic       beat_fire,
    input logic       tlast,
    input logic       terminating,
    input logic       discard_q,
    input logic       purge_q,
    input logic       between_cells,
    input logic       stopped_q,
    input logic       discard_end,
    input logic       discard_rest,
    input logic       cell_alloc_q,
    input logic       cell_cancel_q,
    input logic       header_beat,
    input logic       header_dest_bad,
    input logic       header_mcast,
    input logic       header_disabled,
    input logic       header_removes,
    input logic       copy_drop_valid
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_flush with function sample (int unsigned hit);
    cp_cell_in_reception: coverpoint hit {bins cell_in_reception = {1};}
  endgroup

  covergroup cg_stop_flag with function sample (int unsigned change);
    cp_change: coverpoint change {
      bins set_between_cells = {0};
      bins set_at_terminating_beat = {1};
      bins set_after_missing_tlast = {2};
      bins set_by_discard = {3};
      bins set_in_rest_of_ended_cell = {4};
      bins cleared = {5};
      bins cleared_with_rest_to_come = {6};
    }
  endgroup

  covergroup cg_fanout_mask with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins unicast_to_disabled_output = {0};
      bins multicast_copies_removed = {1};
      bins multicast_every_copy_removed = {2};
      bins removed_copies_counted = {3};
    }
  endgroup

  covergroup cg_discard_input with function sample (int unsigned state);
    cp_cell_state: coverpoint state {
      bins allocated_crc_good = {0};
      bins not_allocated = {1};
      bins cancelled_by_earlier_flush = {2};
      bins flush_starting_same_cycle = {3};
    }
  endgroup

  covergroup cg_discard_rest with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins missing_tlast_discard_ended = {0};
      bins ended_on_tlast_beat = {1};
      bins rest_discarded_to_tlast = {2};
    }
  endgroup

  cg_flush flush = new;
  cg_stop_flag stop_flag = new;
  cg_fanout_mask fanout_mask = new;
  cg_discard_input discard_input = new;
  cg_discard_rest discard_rest_seen = new;

  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni) begin
      if (flush_i && !flush_after_q && (beat_q != '0)) flush.sample(1);

      // Classify the cycle at whose end the stop flag is set or cleared
      if (!stopped_q && input_disable_i && between_cells) begin
        if (discard_end || discard_rest) stop_flag.sample(3);
        else if (beat_fire && purge_q) stop_flag.sample(4);
        else if (beat_fire && terminating) stop_flag.sample(1);
        else if (beat_fire && discard_q && tlast) stop_flag.sample(2);
        else if (!purge_q) stop_flag.sample(0);
        else stop_flag.sample(4);
      end
      if (stopped_q && !input_disable_i) stop_flag.sample(purge_q ? 6 : 5);

      // Sample the header check of a beat 0 with a valid destination against the disabled outputs
      if (header_beat && !header_dest_bad) begin
        if (!header_mcast && header_disabled) fanout_mask.sample(0);
        if (header_mcast && header_disabled) fanout_mask.sample(2);
        if (header_mcast && !header_disabled && header_removes) fanout_mask.sample(1);
      end
      if (copy_drop_valid) fanout_mask.sample(3);

      // Sample the state of the cell that a discard ends, and how the discard meets a tlast
      if (discard_end) begin
        if (cell_alloc_q && flush_i) discard_input.sample(3);
        else if (cell_alloc_q) discard_input.sample(0);
        else if (cell_cancel_q) discard_input.sample(2);
        else discard_input.sample(1);
        if (beat_fire && tlast) discard_rest_seen.sample(1);
      end
      if (discard_rest && !purge_q) discard_rest_seen.sample(0);
      if (purge_q && beat_fire && tlast) discard_rest_seen.sample(2);
    end
  end

endmodule

// Flush of an input with transfers issued or reading
module emb_cov_dequeue (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic xfer_valid_i,
    input logic busy_0,
    input logic busy_1,
    input logic fresh_0,
    input logic fresh_1
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_flush with function sample (int unsigned hit);
    cp_transfers_in_flight: coverpoint hit {bins transfers_in_flight = {1};}
  endgroup

  cg_flush flush = new;
  logic flush_q;

  always_ff @(posedge clk_i) begin
    flush_q <= rst_ni && flush_i;
    if (armed_q && rst_ni && flush_i && !flush_q && (busy_0 || busy_1 || fresh_0 || fresh_1 || xfer_valid_i)) begin
      flush.sample(1);
    end
  end

endmodule

// Flush of an input whose multicast cell has copies left
module emb_cov_mcast
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic [NUM_PORTS-1:0]                                  flush_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] served_q,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] committed_residue,
    input logic [NUM_PORTS-1:0]                                  fence_i
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_flush with function sample (int unsigned hit);
    cp_mcast_residue: coverpoint hit {bins mcast_residue_pending = {1};}
  endgroup

  covergroup cg_output_flush with function sample (int unsigned hit);
    cp_mcast_residue: coverpoint hit {bins mcast_residue_pending = {1};}
  endgroup

  cg_flush flush = new;
  cg_output_flush output_flush = new;
  logic [NUM_PORTS-1:0] flush_q;
  logic [NUM_PORTS-1:0] fence_q;

  always_ff @(posedge clk_i) begin
    flush_q <= rst_ni ? flush_i : '0;
    fence_q <= rst_ni ? fence_i : '0;
    if (armed_q && rst_ni) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (flush_i[i] && !flush_q[i] && (served_q[i] != '0)) flush.sample(1);
      end

      // An output flush that starts while a residue still names the output
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (fence_i[j] && !fence_q[j]) begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            for (int c = 0; c < NUM_CLASSES; c++) begin
              if (committed_residue[i][c][j]) output_flush.sample(1);
            end
          end
        end
      end
    end
  end

endmodule

// Reset of an input in the middle of its flush
module emb_cov_flush (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_o
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_flush with function sample (int unsigned hit);
    cp_reset: coverpoint hit {bins reset_in_flush = {1};}
  endgroup

  cg_flush flush = new;

  // Keep the flush seen at the last edge out of reset, so that the first edge in reset sees it
  logic flush_seen_q;

  always_ff @(posedge clk_i) begin
    flush_seen_q <= armed_q && rst_ni && flush_o;
    if (armed_q && !rst_ni && flush_seen_q) flush.sample(1);
  end

endmodule

// Cells that reach an output in its flush, from transfers issued before it, and drops at a sink
module emb_cov_egress
  import emb_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [NUM_BANKS-1:0]              link_flush,
    input logic                              sink_q,
    input logic [NUM_BANKS-1:0]              link_drop,
    input logic [NUM_BANKS-1:0]              link_poison_q,
    input logic [NUM_BANKS-1:0][CLASS_W-1:0] link_cls_q,
    input logic                              purge,
    input logic [  CLASS_W-1:0]              purge_cls
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_output_flush with function sample (int unsigned hit);
    cp_transfers_in_flight: coverpoint hit {bins transfers_in_flight = {1};}
  endgroup

  covergroup cg_sink_drop with function sample (int unsigned held, int unsigned cls);
    cp_cell: coverpoint held {
      bins arriving = {0};
      bins held = {1};
    }
    cp_class: coverpoint cls {bins class_[] = {[0:3]};}
    cell_x_class: cross cp_cell, cp_class;
  endgroup

  cg_output_flush output_flush = new;
  cg_sink_drop sink_drop = new;

  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni) begin
      if (link_flush != '0) output_flush.sample(1);

      // Sample an arriving cell dropped only because the output discards, and a queued cell dropped
      for (int p = 0; p < NUM_BANKS; p++) begin
        if (link_drop[p] && sink_q && !link_poison_q[p]) sink_drop.sample(0, int'(link_cls_q[p]));
      end
      if (purge) sink_drop.sample(1, int'(purge_cls));
    end
  end

endmodule

// Reset of an output in the middle of its flush
module emb_cov_output_reset (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_o
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_output_flush with function sample (int unsigned hit);
    cp_reset: coverpoint hit {bins reset_in_flush = {1};}
  endgroup

  cg_output_flush output_flush = new;

  // Keep the flush seen at the last edge out of reset, so that the first edge in reset sees it
  logic flush_seen_q;

  always_ff @(posedge clk_i) begin
    flush_seen_q <= armed_q && rst_ni && flush_o;
    if (armed_q && !rst_ni && flush_seen_q) output_flush.sample(1);
  end

endmodule

// Top level: multicast fanout, commits, memory errors and pauses
module emb_cov_top
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [PHASE_W-1:0]                    phase_q,
    input logic [SLOT_W-1:0]                     slot_q,
    input logic                                  issue_valid,
    input mcast_xfer_t [NUM_PORTS-1:0]           issue_mcast,
    input logic                                  commit_write,
    input ecc_report_t [NUM_PORTS-1:0]           in_data_report,
    input ecc_report_t [NUM_PORTS-1:0]           in_queue_report,
    input ecc_report_t [NUM_PORTS-1:0]           out_data_report,
    input ecc_report_t [NUM_PORTS-1:0]           out_queue_report,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_xoff_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_q,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] ingress_xoff_o,
    input plane_fence_e                          plane_fence,
    input xfer_t [NUM_PORTS-1:0]                 issue_xfer,
    input logic [NUM_PORTS-1:0][NUM_PLANES-1:0]  fenced_beat
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_plane_fence with function sample (int unsigned from, int unsigned to);
    cp_change: coverpoint 3 * from + to {
      bins none_to_plane0 = {1};
      bins none_to_plane1 = {2};
      bins plane0_to_none = {3};
      bins plane0_to_plane1 = {5};
      bins plane1_to_none = {6};
      bins plane1_to_plane0 = {7};
    }
  endgroup

  covergroup cg_single_plane_cell with function sample (int unsigned plane, int unsigned bank,
                                                          int unsigned multicast);
    cp_plane: coverpoint plane {bins plane[] = {[0:1]};}
    cp_bank: coverpoint bank {bins bank[] = {[0:1]};}
    cp_kind: coverpoint multicast {
      bins unicast = {0};
      bins multicast = {1};
    }
    plane_x_bank_x_kind: cross cp_plane, cp_bank, cp_kind;
  endgroup

  covergroup cg_fenced_beat with function sample (int unsigned plane);
    cp_plane: coverpoint plane {bins discarded[] = {[0:1]};}
  endgroup

  cg_plane_fence plane_fence_change = new;
  cg_single_plane_cell single_plane_cell = new;
  cg_fenced_beat fenced_beat_seen = new;

  covergroup cg_mcast_fanout with function sample (int unsigned size, int unsigned carried,
                                                     int unsigned plane);
    cp_size: coverpoint size {
      bins size_1 = {1};
      bins size_2 = {2};
      bins size_3_to_4 = {[3:4]};
      bins size_5_to_8 = {[5:8]};
      bins size_9_to_16 = {[9:16]};
      bins size_17_to_32 = {[17:32]};
    }
    cp_residue: coverpoint carried {
      bins last_copies = {0};
      bins residue_carried = {1};
    }
    cp_plane: coverpoint plane {
      bins plane_0 = {0};
      bins plane_1 = {1};
    }
    size_x_residue: cross cp_size, cp_residue;
    size_x_plane: cross cp_size, cp_plane;
  endgroup

  covergroup cg_commit_engine_cycle with function sample (int unsigned engine_a, int unsigned engine_b);
    cp_engine_a: coverpoint engine_a {bins cycle[] = {[0:15]};}
    cp_engine_b: coverpoint engine_b {bins cycle[] = {[0:15]};}
  endgroup

  covergroup cg_memory_error with function sample (int unsigned kind, int unsigned memory,
                                                     int unsigned position);
    cp_kind: coverpoint kind {
      bins corrected = {0};
      bins uncorrectable = {1};
    }
    cp_memory: coverpoint memory {
      bins cell_bank = {0};
      bins link = {1};
      bins free_list = {2};
      bins fanout = {3};
      bins egress_cell_bank = {4};
      bins egress_link = {5};
      bins egress_free_list = {6};
    }
    cp_position: coverpoint position {
      bins first_port = {0};
      bins middle_port = {1};
      bins last_port = {2};
    }
    kind_x_memory_x_position: cross cp_kind, cp_memory, cp_position;
  endgroup

  covergroup cg_pause_phase with function sample (int unsigned which, int unsigned raised,
                                                    int unsigned phase);
    cp_which: coverpoint which {
      bins egress_pause = {0};
      bins ingress_pause = {1};
    }
    cp_edge: coverpoint raised {
      bins released = {0};
      bins raised = {1};
    }
    cp_phase: coverpoint phase {bins phase[] = {[0:7]};}
    which_x_edge_x_phase: cross cp_which, cp_edge, cp_phase;
  endgroup

  cg_mcast_fanout mcast_fanout = new;
  cg_commit_engine_cycle commit_engine_cycle = new;
  cg_memory_error memory_error = new;
  cg_pause_phase pause_phase = new;

  function automatic int unsigned position_of(input int unsigned port);
    if (port == 0) return 0;
    if (port == NUM_PORTS - 1) return 2;
    return 1;
  endfunction

  function automatic int unsigned ones(input logic [MAX_PORTS-1:0] bits);
    int unsigned count;
    count = 0;
    for (int k = 0; k < MAX_PORTS; k++) count += int'(bits[k]);
    return count;
  endfunction

  // Sample a report that logged an error
  function automatic void sample_report(input ecc_report_t report, input int unsigned port);
    if (report.log_valid) begin
      memory_error.sample(int'(report.log_uncorrectable), int'(report.log_mem), position_of(port));
    end
  endfunction

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] ingress_xoff_q;
  int unsigned                           run_cycle;

  assign run_cycle = int'(phase_q) + (slot_q[0] ? 8 : 0);

  plane_fence_e plane_fence_q;
  logic         fence_issue_q;

  always_ff @(posedge clk_i) begin
    ingress_xoff_q <= rst_ni ? ingress_xoff_o : '0;
    plane_fence_q <= rst_ni ? plane_fence : FENCE_NONE;
    fence_issue_q <= rst_ni && (plane_fence != FENCE_NONE) && (phase_q == '0);
    if (armed_q && rst_ni) begin
      // Fence changes after the load from the input in cycle 0
      if ((plane_fence != plane_fence_q) && (slot_q != '0)) begin
        plane_fence_change.sample(int'(plane_fence_q), int'(plane_fence));
      end

      // Cells issued with a plane fenced, by plane and input bank
      if (issue_valid && fence_issue_q) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (issue_xfer[i].count != '0) begin
            single_plane_cell.sample(int'(issue_xfer[i].plane[0]), int'(issue_xfer[i].head_bank), 0);
          end
          if (issue_mcast[i].valid && (issue_mcast[i].dest != '0)) begin
            single_plane_cell.sample(int'(issue_mcast[i].plane), int'(issue_mcast[i].head_bank), 1);
          end
        end
      end

      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          if (fenced_beat[j][p]) fenced_beat_seen.sample(p);
        end
      end

      if (issue_valid) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (issue_mcast[i].valid && (issue_mcast[i].dest != '0)) begin
            mcast_fanout.sample(ones(issue_mcast[i].dest), int'(!issue_mcast[i].last),
                                int'(issue_mcast[i].head_bank));
          end
        end
      end

      // Engine A starts on even slots and engine B on odd slots
      if (commit_write) commit_engine_cycle.sample(run_cycle, (run_cycle + 8) % 16);

      for (int p = 0; p < NUM_PORTS; p++) begin
        sample_report(in_data_report[p], p);
        sample_report(in_queue_report[p], p);
        sample_report(out_data_report[p], p);
        sample_report(out_queue_report[p], p);
      end

      if ((egress_xoff_i & ~pause_q) != '0) pause_phase.sample(0, 1, int'(phase_q));
      if ((~egress_xoff_i & pause_q) != '0) pause_phase.sample(0, 0, int'(phase_q));
      if ((ingress_xoff_o & ~ingress_xoff_q) != '0) pause_phase.sample(1, 1, int'(phase_q));
      if ((~ingress_xoff_o & ingress_xoff_q) != '0) pause_phase.sample(1, 0, int'(phase_q));
    end
  end

endmodule

// Drained bits: the conditions that held each one back last, and the enables that clear them
module emb_cov_drain #(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_PORTS-1:0] port_disable_i,
    input logic [NUM_PORTS-1:0] disable_1_q,
    input logic [NUM_PORTS-1:0] held_disabled,
    input logic [NUM_PORTS-1:0] in_busy,
    input logic [NUM_PORTS-1:0] out_busy,
    input logic [NUM_PORTS-1:0] ingress_idle_i,
    input logic [NUM_PORTS-1:0] input_empty_i,
    input logic [NUM_PORTS-1:0] owed_any,
    input logic [NUM_PORTS-1:0] holds_any,
    input logic [NUM_PORTS-1:0] queue_empty_i,
    input logic [NUM_PORTS-1:0] transmit_idle_i,
    input logic [NUM_PORTS-1:0] in_drained_d,
    input logic [NUM_PORTS-1:0] in_drained_q,
    input logic [NUM_PORTS-1:0] out_drained_d,
    input logic [NUM_PORTS-1:0] out_drained_q
);

  localparam int unsigned IN_CONDITIONS = 4;
  localparam int unsigned OUT_CONDITIONS = 6;

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_in_drained with function sample (int unsigned condition);
    cp_last_condition: coverpoint condition {
      bins disable_held = {0};
      bins ingress_stop = {1};
      bins input_buffer = {2};
      bins issue_in_flight = {3};
    }
  endgroup

  covergroup cg_out_drained with function sample (int unsigned condition);
    cp_last_condition: coverpoint condition {
      bins disable_held = {0};
      bins held_unicast_cell = {1};
      bins owed_copy = {2};
      bins issue_in_flight = {3};
      bins egress_queue = {4};
      bins transmit_beat = {5};
    }
  endgroup

  covergroup cg_port_enable with function sample (int unsigned drained);
    cp_drained_bits: coverpoint drained {
      bins neither = {0};
      bins one_direction = {1};
      bins both = {2};
    }
  endgroup

  cg_in_drained in_drained = new;
  cg_out_drained out_drained = new;
  cg_port_enable port_enable = new;

  // Register the conditions that the drain unit registers, so that they line up with its own
  logic [NUM_PORTS-1:0] idle_q;
  logic [NUM_PORTS-1:0] empty_q;
  logic [NUM_PORTS-1:0] owed_q;
  logic [NUM_PORTS-1:0] holds_q;
  logic [NUM_PORTS-1:0] queue_empty_q;
  logic [NUM_PORTS-1:0] transmit_idle_q;

  // Conditions that keep each bit from being set, in the cycle and in the cycle before
  logic [NUM_PORTS-1:0][ IN_CONDITIONS-1:0] in_blocked;
  logic [NUM_PORTS-1:0][OUT_CONDITIONS-1:0] out_blocked;
  logic [NUM_PORTS-1:0][ IN_CONDITIONS-1:0] in_blocked_q;
  logic [NUM_PORTS-1:0][OUT_CONDITIONS-1:0] out_blocked_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_blocked[p] = {in_busy[p], !empty_q[p], !idle_q[p], !held_disabled[p]};
      out_blocked[p] = {
        !transmit_idle_q[p],
        !queue_empty_q[p],
        out_busy[p],
        owed_q[p],
        holds_q[p],
        !held_disabled[p]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    idle_q <= ingress_idle_i;
    empty_q <= input_empty_i;
    owed_q <= owed_any;
    holds_q <= holds_any;
    queue_empty_q <= queue_empty_i;
    transmit_idle_q <= transmit_idle_i;
    in_blocked_q <= in_blocked;
    out_blocked_q <= out_blocked;
    if (armed_q && rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Sample a bit set at this edge by the conditions that held it back in the cycle before
        if (in_drained_d[p] && !in_drained_q[p]) begin
          for (int k = 0; k < IN_CONDITIONS; k++) begin
            if (in_blocked_q[p][k]) in_drained.sample(k);
          end
        end
        if (out_drained_d[p] && !out_drained_q[p]) begin
          for (int k = 0; k < OUT_CONDITIONS; k++) begin
            if (out_blocked_q[p][k]) out_drained.sample(k);
          end
        end

        // Sample the drained bits that an enable clears
        if (disable_1_q[p] && !port_disable_i[p]) begin
          port_enable.sample(int'(in_drained_q[p]) + int'(out_drained_q[p]));
        end
      end
    end
  end

endmodule

// Owed copies of one input that fall to zero, by what took the last one
module emb_cov_owed
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_PORTS-1:0] owes_o,
    input logic                 issue_valid_q,
    input logic [MAX_PORTS-1:0] copy_dest_q,
    input logic                 release_q,
    input logic                 release_mcast_q,
    input logic                 flush_reset_q
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_owed_zero with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins issued = {0};
      bins released = {1};
      bins flush_reset = {2};
    }
  endgroup

  cg_owed_zero owed_zero = new;

  // Events that the counters took at the last edge
  logic [NUM_PORTS-1:0] owes_q;
  logic [NUM_PORTS-1:0] issued_q;
  logic                 released_q;
  logic                 flushed_q;

  always_ff @(posedge clk_i) begin
    owes_q <= owes_o;
    issued_q <= issue_valid_q ? copy_dest_q[NUM_PORTS-1:0] : '0;
    released_q <= release_q && release_mcast_q;
    flushed_q <= flush_reset_q;
    if (armed_q && rst_ni) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (owes_q[j] && !owes_o[j]) begin
          if (flushed_q) owed_zero.sample(2);
          else if (issued_q[j]) owed_zero.sample(0);
          else if (released_q) owed_zero.sample(1);
        end
      end
    end
  end

endmodule

// Interrupt status bit of a drain that ends in both directions
module emb_cov_ctrl #(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_PORTS-1:0] drained_edge_i,
    input logic [NUM_PORTS-1:0] port_disable_q,
    input logic [NUM_PORTS-1:0] port_disable_d
);

  // Sample only after the first reset, because random initial state is not the core's
  logic armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  covergroup cg_port_drained_irq with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins set = {0};
      bins set_as_enable_applies = {1};
      bins hidden_by_enable = {2};
    }
  endgroup

  cg_port_drained_irq port_drained_irq = new;

  always_ff @(posedge clk_i) begin
    if (armed_q && rst_ni) begin
      if ((drained_edge_i & port_disable_q) != '0) port_drained_irq.sample(0);
      if ((drained_edge_i & port_disable_q & ~port_disable_d) != '0) port_drained_irq.sample(1);
      if ((drained_edge_i & ~port_disable_q) != '0) port_drained_irq.sample(2);
    end
  end

endmodule

bind emb_match_engine emb_cov_engine #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .accept_go_q (accept_go_q),
    .iter_band_q (iter_band_q),
    .iter_first_q(iter_first_q),
    .total_iter_q(total_iter_q),
    .accept_valid(accept_valid),
    .accept_index(accept_index),
    .diag_q      (diag_q)
);

bind emb_rb_slice emb_cov_slice #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue_i        (issue_i),
    .issue_hit      (issue_hit),
    .issue_write    (issue_write),
    .issue_output   (issue_output),
    .issue_cls      (issue_cls),
    .issue_best_band(issue_best_band),
    .issue_count    (issue_count),
    .issue_cocc     (issue_cocc),
    .issue_head     (issue_head),
    .issue_band     (issue_band),
    .match_valid_i  (match_valid_i),
    .match_output_i (match_output_i),
    .sweep_active   (sweep_active),
    .sweep_cls      (sweep_cls),
    .sweep_promote  (sweep_promote),
    .used           (u_credit.used),
    .total          (u_credit.total),
    .reserve        (u_credit.reserve_i)
);

bind emb_rb_slice emb_cov_wait #(
    .NUM_PORTS(NUM_PORTS)
) u_cov_wait (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wait_weight     (wait_weight),
    .phase_i         (phase_i),
    .flush_i         (flush_i),
    .issue_hit       (issue_hit),
    .issue_write     (issue_write),
    .issue_cls       (issue_cls),
    .issue_cocc      (issue_cocc),
    .issue_band      (issue_band),
    .issue_cocc_after(issue_cocc_after),
    .req_band_o      (req_band_o),
    .sweep_active    (sweep_active),
    .sweep_cls       (sweep_cls),
    .enq_valid       (enq_valid),
    .enq_cls         (enq_i.cls),
    .enq_band_write  (enq_band_write)
);

bind emb_egress_sched emb_cov_sched u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start          (start),
    .drr_start      (drr_start),
    .drr_keep       (drr_keep),
    .strict_eligible(strict_eligible),
    .group_eligible (group_eligible),
    .flush_start_i  (flush_start_i),
    .open_cells     (open_cells_q != '0)
);

bind emb_ingress_port emb_cov_ingress u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .flush_after_q  (flush_after_q),
    .beat_q         (beat_q),
    .input_disable_i(input_disable_i),
    .beat_fire      (beat_fire),
    .tlast          (s_axis_tlast_i),
    .terminating    (terminating),
    .discard_q      (discard_q),
    .purge_q        (purge_q),
    .between_cells  (between_cells),
    .stopped_q      (stopped_q),
    .discard_end    (discard_end),
    .discard_rest   (discard_rest),
    .cell_alloc_q   (cell_alloc_q),
    .cell_cancel_q  (cell_cancel_q),
    .header_beat    (cell_beat && (beat_q == '0)),
    .header_dest_bad(header_dest_bad),
    .header_mcast   (header_mcast),
    .header_disabled(header_disabled),
    .header_removes ((header.dest_map & output_disable_i) != '0),
    .copy_drop_valid(copy_drop_o.valid)
);

bind emb_dequeue_seq emb_cov_dequeue u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .xfer_valid_i(xfer_valid_i),
    .busy_0      (g_bank[0].read_busy_q),
    .busy_1      (g_bank[1].read_busy_q),
    .fresh_0     (g_bank[0].read_fresh_q),
    .fresh_1     (g_bank[1].read_fresh_q)
);

bind emb_mcast_sched emb_cov_mcast #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i          (flush_i),
    .served_q         (served_q),
    .committed_residue(committed_residue),
    // The scheduler sees the fence only folded into its pauses, so take it from the request builder
    .fence_i          (u_request_builder.fence_i)
);

bind emb_voq_flush emb_cov_flush u_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_o(flush_o)
);

bind emb_egress_buffer emb_cov_egress u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .link_flush   (link_flush),
    .sink_q       (sink_q),
    .link_drop    (link_drop),
    .link_poison_q(link_poison_q),
    .link_cls_q   (link_cls_q),
    .purge        (purge),
    .purge_cls    (purge_cls)
);

bind emb_egress_flush emb_cov_output_reset u_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_o(flush_o)
);

bind emb_cioq emb_cov_top #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .phase_q         (phase_q),
    .slot_q          (slot_q),
    .issue_valid     (issue_valid),
    .issue_mcast     (issue_mcast),
    .commit_write    (u_ctrl.commit_write),
    .in_data_report  (in_data_report),
    .in_queue_report (in_queue_report),
    .out_data_report (out_data_report),
    .out_queue_report(out_queue_report),
    .egress_xoff_i   (egress_xoff_i),
    .pause_q         (pause_q),
    .ingress_xoff_o  (ingress_xoff_o),
    .plane_fence     (cfg.plane_fence),
    .issue_xfer      (issue_xfer),
    .fenced_beat     (fenced_beat)
);

bind emb_port_drain emb_cov_drain #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .port_disable_i (port_disable_i),
    .disable_1_q    (disable_1_q),
    .held_disabled  (held_disabled),
    .in_busy        (in_busy),
    .out_busy       (out_busy),
    .ingress_idle_i (ingress_idle_i),
    .input_empty_i  (input_empty_i),
    .owed_any       (owed_any),
    .holds_any      (holds_any),
    .queue_empty_i  (queue_empty_i),
    .transmit_idle_i(transmit_idle_i),
    .in_drained_d   (in_drained_d),
    .in_drained_q   (in_drained_q),
    .out_drained_d  (out_drained_d),
    .out_drained_q  (out_drained_q)
);

bind emb_input_drain emb_cov_owed #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .owes_o         (owes_o),
    .issue_valid_q  (issue_valid_q),
    .copy_dest_q    (copy_dest_q),
    .release_q      (release_q),
    .release_mcast_q(release_mcast_q),
    .flush_reset_q  (flush_reset_q)
);

bind emb_ctrl emb_cov_ctrl #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .drained_edge_i(drained_edge_i),
    .port_disable_q(port_disable_q),
    .port_disable_d(port_disable_d)
);
