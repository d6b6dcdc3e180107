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
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] promoted_i,
    output logic [NUM_READERS-1:0][NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_o
);

  // Reserve sums reach four times the largest reserve
  localparam int unsigned SUM_W = CREDIT_W + 2;
  localparam int unsigned TURN_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam logic [CREDIT_W-1:0] BANK_LIMIT = CREDIT_W'(EGRESS_BANK_CELLS);
  localparam logic [CREDIT_W-1:0] BANK_LIMIT_TWO = CREDIT_W'(EGRESS_BANK_CELLS - 1);

  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0]
      used_q
/* verilator public_flat_rd */;
  logic [CREDIT_W-1:0] total_q[NUM_PORTS][NUM_BANKS];

  // Credit checks per output, bank and class, for one credit and for two. Each class counts at
  // no less than its reserve, so the shared pool has room while that sum stays below the bank,
  // with no subtraction. A second credit raises that sum only for a class at or above its
  // reserve.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][SUM_W-1:0] claimed;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] bank_room;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] bank_room_two;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pool_room;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pool_room_two;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] within_reserve;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] within_reserve_two;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_two;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        claimed[j][e] = '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          claimed[j][e] = claimed[j][e] + SUM_W'((used_q[j][e][c] > reserve_i[c]) ?
              used_q[j][e][c] : reserve_i[c]);
        end
        bank_room[j][e] = (total_q[j][e] < BANK_LIMIT);
        bank_room_two[j][e] = (total_q[j][e] < BANK_LIMIT_TWO);
        pool_room[j][e] = (claimed[j][e] < SUM_W'(EGRESS_BANK_CELLS));
        pool_room_two[j][e] = (claimed[j][e] < SUM_W'(EGRESS_BANK_CELLS - 1));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          within_reserve[j][e][c] = (used_q[j][e][c] < reserve_i[c]);
          within_reserve_two[j][e][c] =
              ((CREDIT_W + 1)'(used_q[j][e][c]) + 1'b1) < (CREDIT_W + 1)'(reserve_i[c]);
          can_take[j][e][c] = bank_room[j][e] && (within_reserve[j][e][c] || pool_room[j][e]);
          can_take_two[j][e][c] = bank_room_two[j][e] && (within_reserve_two[j][e][c] ||
              (within_reserve[j][e][c] ? pool_room[j][e] : pool_room_two[j][e]));
        end
      end
    end
  end

  // Promoted queues per output and class, gathered from the slices
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] contenders;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          contenders[j][c][i] = promoted_i[i][j][c];
        end
      end
    end
  end

  // Credit turn per output and class. The owner keeps it while its queue stays promoted, and
  // otherwise it goes to the first promoted input after the owner, the owner itself last.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] turn_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             turn_valid_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] turn_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             turn_valid_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             owner_waiting;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             next_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] next_owner;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_turn_output
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_turn_class
      logic [   TURN_W-1:0] search_from;
      logic [NUM_PORTS-1:0] owner_onehot;
      logic                 unused_onehot;

      assign search_from   = turn_q[j][c] + 1'b1;
      assign unused_onehot = ^owner_onehot;

      emb_rr_arbiter #(
          .WIDTH(NUM_PORTS)
      ) u_search (
          .request_i     (contenders[j][c]),
          .pointer_i     (search_from),
          .grant_valid_o (next_valid[j][c]),
          .grant_index_o (next_owner[j][c]),
          .grant_onehot_o(owner_onehot)
      );
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owner_waiting[j][c] = turn_valid_q[j][c] && contenders[j][c][turn_q[j][c]];
        if (owner_waiting[j][c]) begin
          turn_d[j][c] = turn_q[j][c];
          turn_valid_d[j][c] = 1'b1;
        end else if (next_valid[j][c]) begin
          turn_d[j][c] = next_owner[j][c];
          turn_valid_d[j][c] = 1'b1;
        end else begin
          turn_d[j][c] = turn_q[j][c];
          turn_valid_d[j][c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q       <= '0;
      turn_valid_q <= '0;
    end else begin
      turn_q       <= turn_d;
      turn_valid_q <= turn_valid_d;
    end
  end

  // Register the check once per reader. Credits are taken only in phase 0, so the value of the
  // cycle before already holds the previous issue's takes and can only hide a credit returned
  // since. A slice takes the last credit of a bank only when no other input has the turn, and
  // the multicast scheduler reads the plain check. Each copy drives one reader alone, and keep
  // stops synthesis from merging copies with equal inputs.
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] reader_check;

    if (reader < NUM_PORTS) begin : g_unicast
      logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] turn_open;

      always_comb begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            turn_open[j][c] = !turn_valid_q[j][c] || (turn_q[j][c] == TURN_W'(reader));
            for (int e = 0; e < NUM_BANKS; e++) begin
              reader_check[j][e][c] = can_take_two[j][e][c] ||
                  (can_take[j][e][c] && turn_open[j][c]);
            end
          end
        end
      end
    end else begin : g_mcast
      assign reader_check = can_take;
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        can_take_o[reader] <= '1;
      end else begin
        can_take_o[reader] <= reader_check;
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
  logic                                                             return_fault;
  logic                                                             cancel_fault;
  logic                                                             drop_bank_fault;
  logic                                                             disjoint_fault;
  logic                                                             reset_fault;
  logic                                                             limit_fault;

  always_comb begin
    count_fault     = 1'b0;
    source_fault    = 1'b0;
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

`ifndef SYNTHESIS
  // Keep the checks and the turn of the cycle before, which every reader's copy was made from
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] room_one_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] room_two_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TURN_W-1:0] turn_seen_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  turn_seen_valid_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  waiting_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_one_q        <= '1;
      room_two_q        <= '1;
      turn_seen_q       <= '0;
      turn_seen_valid_q <= '0;
      waiting_seen_q    <= '0;
    end else begin
      room_one_q        <= can_take;
      room_two_q        <= can_take_two;
      turn_seen_q       <= turn_q;
      turn_seen_valid_q <= turn_valid_q;
      waiting_seen_q    <= owner_waiting;
    end
  end

  // A unicast reader sees room for two, or room for one while the turn of the cycle before is
  // free or its own, and the multicast reader sees room for one
  logic form_fault;

  always_comb begin
    form_fault = 1'b0;
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (reader >= NUM_PORTS) begin
              if (can_take_o[reader][j][e][c] != room_one_q[j][e][c]) begin
                form_fault = 1'b1;
              end
            end else if (can_take_o[reader][j][e][c] != (room_two_q[j][e][c] ||
                (room_one_q[j][e][c] && (!turn_seen_valid_q[j][c] ||
                 (32'(turn_seen_q[j][c]) == reader))))) begin
              form_fault = 1'b1;
            end
          end
        end
      end
    end
  end

  `EMB_ASSERT(a_reader_forms, !form_fault)

  // Room for two implies room for one
  `EMB_ASSERT(a_room_two_within_one, (room_two_q & ~room_one_q) == '0)

  // Every take had room for one, and each unicast take or copy read its own reader's copy. A
  // take by an input other than a valid owner also had room for two, so the last free credit
  // of a bank is never taken from an owner that waits.
  logic take_fault;
  logic turn_take_fault;

  always_comb begin
    take_fault = 1'b0;
    turn_take_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (take[j][e][c] && !room_one_q[j][e][c]) begin
            take_fault = 1'b1;
          end
          for (int i = 0; i < NUM_PORTS; i++) begin
            if (take_source[j][e][c][i] && !can_take_o[i][j][e][c]) begin
              take_fault = 1'b1;
            end
            if (take_source[j][e][c][i] && turn_seen_valid_q[j][c] &&
                (32'(turn_seen_q[j][c]) != i) && !room_two_q[j][e][c]) begin
              turn_take_fault = 1'b1;
            end
            if ((NUM_READERS > NUM_PORTS) && copy_source[j][e][c][i] &&
                !can_take_o[NUM_READERS-1][j][e][c]) begin
              take_fault = 1'b1;
            end
          end
        end
      end
    end
  end

  `EMB_ASSERT(a_take_has_credit, !take_fault)
  `EMB_ASSERT(a_turn_take, !turn_take_fault)

  // The turn holds while its owner is promoted, and a valid turn names an input that was
  // promoted in the cycle before
  logic hold_fault;
  logic owner_fault;

  always_comb begin
    hold_fault  = 1'b0;
    owner_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (waiting_seen_q[j][c] &&
            (!turn_valid_q[j][c] || (turn_q[j][c] != turn_seen_q[j][c]))) begin
          hold_fault = 1'b1;
        end
        if (turn_valid_d[j][c] && !contenders[j][c][turn_d[j][c]]) begin
          owner_fault = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_turn_holds, !hold_fault)
  `EMB_ASSERT(a_turn_owner_promoted, !owner_fault)
`endif

  // A turn passes only to the first promoted input after the owner, the owner itself last, and
  // with no promoted input it clears and keeps its input
  logic pass_fault;

  always_comb begin
    pass_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!owner_waiting[j][c]) begin
          if (contenders[j][c] == '0) begin
            if (turn_valid_d[j][c] || (turn_d[j][c] != turn_q[j][c])) begin
              pass_fault = 1'b1;
            end
          end else begin
            if (!turn_valid_d[j][c] || !contenders[j][c][turn_d[j][c]]) begin
              pass_fault = 1'b1;
            end
            for (int i = 0; i < NUM_PORTS; i++) begin
              if (contenders[j][c][i] && (TURN_W'(TURN_W'(i) - turn_q[j][c] - 1'b1) <
                                          TURN_W'(turn_d[j][c] - turn_q[j][c] - 1'b1))) begin
                pass_fault = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  `EMB_ASSERT(a_turn_first_in_order, !pass_fault)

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
