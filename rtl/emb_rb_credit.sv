// Request builder egress credits

`include "emb_assert.svh"

module emb_rb_credit
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned EGRESS_CELLS = 128,
    parameter int unsigned NUM_READERS = NUM_PORTS + 1,
    localparam int unsigned EGRESS_BANK_CELLS = EGRESS_CELLS / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] reserve_i,
    input xfer_t [NUM_PORTS-1:0] grant_i,
    input mcast_xfer_t [NUM_PORTS-1:0] mcast_issue_i,
    input credit_ret_t [NUM_PORTS-1:0] credit_i,
    input credit_ret_t [NUM_PORTS-1:0][NUM_BANKS-1:0] drop_credit_i,
    input credit_cancel_t [NUM_PORTS-1:0][NUM_BANKS-1:0] cancel_i,
    input logic [NUM_PORTS-1:0] reset_i,
    output logic [NUM_READERS-1:0][NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_o
);

  // Reserve sums reach four times the largest reserve
  localparam int unsigned SUM_W = CREDIT_W + 2;

  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0]
      used_q
/* verilator public_flat_rd */;
  logic [CREDIT_W-1:0] total_q[NUM_PORTS][NUM_BANKS];

  // Credit check per output, bank and class. Each class counts at no less than its reserve, so
  // the shared pool has room while that sum stays below the bank, with no subtraction.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][SUM_W-1:0] claimed;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] bank_room;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pool_room;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        claimed[j][e] = '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          claimed[j][e] = claimed[j][e] + SUM_W'((used_q[j][e][c] > reserve_i[c]) ?
              used_q[j][e][c] : reserve_i[c]);
        end
        bank_room[j][e] = (total_q[j][e] < CREDIT_W'(EGRESS_BANK_CELLS));
        pool_room[j][e] = (claimed[j][e] < SUM_W'(EGRESS_BANK_CELLS));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          can_take[j][e][c] = bank_room[j][e] &&
              ((used_q[j][e][c] < reserve_i[c]) || pool_room[j][e]);
        end
      end
    end
  end

  // Register the check once per reader. Credits are taken only in phase 0, so the value of the
  // cycle before already holds the previous issue's takes and can only hide a credit returned
  // since. Each copy drives one reader alone, and keep stops synthesis from merging the copies
  // back into one register with 33 loads.
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        can_take_o[reader] <= '1;
      end else begin
        can_take_o[reader] <= can_take;
      end
    end
  end

  // Issue increments, one source per counter in a valid matching
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] take_source;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] copy_source;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0]                take;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                                 take_any;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            take_source[j][e][c][i] = (grant_i[i].output_port == PORT_W'(j)) &&
                (grant_i[i].cls == CLASS_W'(c)) &&
                (((grant_i[i].count != 2'd0) && (grant_i[i].head_bank == e[0])) ||
                 ((grant_i[i].count == 2'd2) && (grant_i[i].head_bank != e[0])));
            copy_source[j][e][c][i] = mcast_issue_i[i].dest[j] &&
                (mcast_issue_i[i].head_bank == e[0]) && (mcast_issue_i[i].cls == CLASS_W'(c));
          end
          take[j][e][c] = (|take_source[j][e][c]) || (|copy_source[j][e][c]);
        end
      end
    end
  end

  // Decode bank takes without the class, because the class compare would only lengthen the
  // late issue path into the bank totals
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] bank_take_source;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] bank_copy_source;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          bank_take_source[j][e][i] = (grant_i[i].output_port == PORT_W'(j)) &&
              (((grant_i[i].count != 2'd0) && (grant_i[i].head_bank == e[0])) ||
               ((grant_i[i].count == 2'd2) && (grant_i[i].head_bank != e[0])));
          bank_copy_source[j][e][i] = mcast_issue_i[i].dest[j] &&
              (mcast_issue_i[i].head_bank == e[0]);
        end
        take_any[j][e] = (|bank_take_source[j][e]) || (|bank_copy_source[j][e]);
      end
    end
  end

  // Credit returns. A transmitted cell, a poisoned cell dropped at egress and a cancelled
  // transfer can each return a credit to one counter in the same cycle. An egress bank
  // receives from one input per issue, so at most one cancel record names it.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] cancel_source;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0]                tx_return;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0]                drop_return;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0]                cancel_return;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][          1:0] give_back;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][            1:0]                give_back_all;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        give_back_all[j][e] = '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            cancel_source[j][e][c][i] = cancel_i[i][e].valid && cancel_i[i][e].dest[j] &&
                (cancel_i[i][e].cls == CLASS_W'(c));
          end
          tx_return[j][e][c] = credit_i[j].valid && (credit_i[j].bank == e[0]) &&
              (credit_i[j].cls == CLASS_W'(c));
          drop_return[j][e][c] = drop_credit_i[j][e].valid &&
              (drop_credit_i[j][e].cls == CLASS_W'(c));
          cancel_return[j][e][c] = |cancel_source[j][e][c];
          give_back[j][e][c] = 2'(tx_return[j][e][c]) + 2'(drop_return[j][e][c]) +
              2'(cancel_return[j][e][c]);
          give_back_all[j][e] = give_back_all[j][e] + give_back[j][e][c];
        end
      end
    end
  end

  // Subtract returns ahead of the issue. The issue increment arrives late in the cycle, so it
  // only selects between the counter after returns and that value plus one.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used_returned;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used_taken;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][   CREDIT_W-1:0]               total_returned;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][   CREDIT_W-1:0]               total_taken;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          used_returned[j][e][c] = used_q[j][e][c] - CREDIT_W'(give_back[j][e][c]);
          used_taken[j][e][c] = used_returned[j][e][c] + CREDIT_W'(1);
        end
        total_returned[j][e] = total_q[j][e] - CREDIT_W'(give_back_all[j][e]);
        total_taken[j][e] = total_returned[j][e] + CREDIT_W'(1);
      end
    end
  end

  // Apply issues and returns of the cycle together. An output flush returns every credit of
  // its output at once, in the cycle it counts the cells it held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          total_q[j][e] <= '0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            used_q[j][e][c] <= '0;
          end
        end
      end
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (reset_i[j]) begin
              used_q[j][e][c] <= '0;
            end else if (take[j][e][c]) begin
              used_q[j][e][c] <= used_taken[j][e][c];
            end else begin
              used_q[j][e][c] <= used_returned[j][e][c];
            end
          end
          if (reset_i[j]) begin
            total_q[j][e] <= '0;
          end else if (take_any[j][e]) begin
            total_q[j][e] <= total_taken[j][e];
          end else begin
            total_q[j][e] <= total_returned[j][e];
          end
        end
      end
    end
  end

  // Counter invariants
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][                  SUM_W-1:0] used_sum;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][2*NUM_CLASSES*NUM_PORTS-1:0] bank_source;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][              NUM_PORTS-1:0] cancel_column;
  logic [NUM_PORTS-1:0]                                             unicast_at_output;
  logic [NUM_PORTS-1:0]                                             copy_at_output;
  logic                                                             count_fault;
  logic                                                             source_fault;
  logic                                                             take_fault;
  logic                                                             return_fault;
  logic                                                             cancel_fault;
  logic                                                             drop_bank_fault;
  logic                                                             disjoint_fault;
  logic                                                             reset_fault;
  logic                                                             limit_fault;

  always_comb begin
    count_fault     = 1'b0;
    source_fault    = 1'b0;
    take_fault      = 1'b0;
    return_fault    = 1'b0;
    cancel_fault    = 1'b0;
    drop_bank_fault = 1'b0;
    disjoint_fault  = 1'b0;
    reset_fault     = 1'b0;
    limit_fault     = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      unicast_at_output[j] = 1'b0;
      copy_at_output[j] = 1'b0;
      for (int e = 0; e < NUM_BANKS; e++) begin
        used_sum[j][e] = '0;
        bank_source[j][e] = {take_source[j][e], copy_source[j][e]};
        if ((bank_source[j][e] & (bank_source[j][e] - 1'b1)) != '0) begin
          source_fault = 1'b1;
        end
        cancel_column[j][e] = '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cancel_column[j][e] = cancel_column[j][e] | cancel_source[j][e][c];
        end
        if ((cancel_column[j][e] & (cancel_column[j][e] - 1'b1)) != '0) begin
          cancel_fault = 1'b1;
        end
        if (drop_credit_i[j][e].valid && (drop_credit_i[j][e].bank != e[0])) begin
          drop_bank_fault = 1'b1;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          unicast_at_output[j] = unicast_at_output[j] || (|take_source[j][e][c]);
          copy_at_output[j] = copy_at_output[j] || (|copy_source[j][e][c]);
          used_sum[j][e] = used_sum[j][e] + SUM_W'(used_q[j][e][c]);
          if (take[j][e][c] && !can_take_o[0][j][e][c]) begin
            take_fault = 1'b1;
          end
          if (CREDIT_W'(give_back[j][e][c]) > used_q[j][e][c]) begin
            return_fault = 1'b1;
          end
          if ((32'(used_q[j][e][c]) + 32'(take[j][e][c])) > EGRESS_BANK_CELLS) begin
            limit_fault = 1'b1;
          end
          if (reset_i[j] && (take[j][e][c] || (give_back[j][e][c] != '0))) begin
            reset_fault = 1'b1;
          end
          if (32'(used_q[j][e][c]) > EGRESS_BANK_CELLS) begin
            count_fault = 1'b1;
          end
        end
        if ((used_sum[j][e] != SUM_W'(total_q[j][e])) || (32'(total_q[j][e]) > EGRESS_BANK_CELLS)) begin
          count_fault = 1'b1;
        end
      end
      if (unicast_at_output[j] && copy_at_output[j]) begin
        disjoint_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_used_within_bank, !count_fault)
  `EMB_ASSERT(a_one_take_per_counter, !source_fault)
  `EMB_ASSERT(a_take_has_credit, !take_fault)

  // Every reader sees the same check, one cycle after the counters it was made from
  logic copy_fault;

  always_comb begin
    copy_fault = 1'b0;
    for (int unsigned reader = 1; reader < NUM_READERS; reader++) begin
      if (can_take_o[reader] != can_take_o[0]) begin
        copy_fault = 1'b1;
      end
    end
  end

  `EMB_ASSERT(a_copies_agree, !copy_fault)
  `EMB_ASSERT(a_check_registered, can_take_o[0] == $past(can_take))

  // The class-free bank take agrees with the class takes
  logic bank_take_fault;

  always_comb begin
    bank_take_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (take_any[j][e] != (|take[j][e])) begin
          bank_take_fault = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_bank_take_matches, !bank_take_fault)

  // No credit count goes below zero or above its limit
  `EMB_ASSERT(a_return_no_underflow, !return_fault)
  `EMB_ASSERT(a_take_no_overflow, !limit_fault)

  // Nothing is issued to or returned from an output in the cycle its flush resets it
  `EMB_ASSERT(a_reset_quiet, !reset_fault)

  // One cancelled transfer per egress bank, and drop returns name their own bank
  `EMB_ASSERT(a_one_cancel_per_bank, !cancel_fault)
  `EMB_ASSERT(a_drop_bank, !drop_bank_fault)

  // Unicast pairs and multicast copies of one issue use different outputs
  `EMB_ASSERT(a_copy_unicast_disjoint, !disjoint_fault)

endmodule
