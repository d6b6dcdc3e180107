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
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] head_bank_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_i,
    input logic [NUM_PORTS-1:0] held_i,
    output logic [NUM_READERS-1:0][NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_o
    /* verilator public_flat_rd */
);

  // Reserve sums reach four times the largest reserve
  localparam int unsigned SUM_W = CREDIT_W + 2;
  localparam int unsigned TURN_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam logic [CREDIT_W-1:0] BANK_LIMIT = CREDIT_W'(EGRESS_BANK_CELLS);
  localparam logic [CREDIT_W-1:0] BANK_LIMIT_TWO = CREDIT_W'(EGRESS_BANK_CELLS - 1);

  // Credits in use per output, bank and class, and their sum per bank
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0]
      used
/* verilator public_flat_rd */;
  logic [CREDIT_W-1:0] total[NUM_PORTS][NUM_BANKS];

  // Keep each as a base count and the issue take of the cycle before, which the base takes in
  // a cycle later, so the late issue decode ends at a flop of its own rather than in the count
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used_base_q;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] taken_q;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CREDIT_W-1:0] total_base_q;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] bank_taken_q;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          used[j][e][c] = used_base_q[j][e][c] + CREDIT_W'(taken_q[j][e][c]);
        end
        total[j][e] = total_base_q[j][e] + CREDIT_W'(bank_taken_q[j][e]);
      end
    end
  end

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
          claimed[j][e] = claimed[j][e] + SUM_W'((used[j][e][c] > reserve_i[c]) ?
              used[j][e][c] : reserve_i[c]);
        end
        bank_room[j][e] = (total[j][e] < BANK_LIMIT);
        bank_room_two[j][e] = (total[j][e] < BANK_LIMIT_TWO);
        pool_room[j][e] = (claimed[j][e] < SUM_W'(EGRESS_BANK_CELLS));
        pool_room_two[j][e] = (claimed[j][e] < SUM_W'(EGRESS_BANK_CELLS - 1));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          within_reserve[j][e][c] = (used[j][e][c] < reserve_i[c]);
          within_reserve_two[j][e][c] =
              ((CREDIT_W + 1)'(used[j][e][c]) + 1'b1) < (CREDIT_W + 1)'(reserve_i[c]);
          can_take[j][e][c] = bank_room[j][e] && (within_reserve[j][e][c] || pool_room[j][e]);
          can_take_two[j][e][c] = bank_room_two[j][e] && (within_reserve_two[j][e][c] ||
              (within_reserve[j][e][c] ? pool_room[j][e] : pool_room_two[j][e]));
        end
      end
    end
  end

  // Find the classes that can be given a credit at all. A class with no reserve and no shared
  // pool never takes one, so its queues must not hold a turn.
  logic [      SUM_W-1:0] reserves_total;
  logic [NUM_CLASSES-1:0] class_funded;

  always_comb begin
    reserves_total = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reserves_total = reserves_total + SUM_W'(reserve_i[c]);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_funded[c] = (reserve_i[c] != '0) || (reserves_total < SUM_W'(EGRESS_BANK_CELLS));
    end
  end

  // Inputs that contend for the turn of each output and class: promoted, with the class open
  // at the output and funded, and the input not taken by the multicast step
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] contenders;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          contenders[j][c][i] = promoted_i[i][j][c] && !pause_i[j][c] && !held_i[i] &&
              class_funded[c];
        end
      end
    end
  end

  // Credit turn per output and class
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] turn_q  /* verilator public_flat_rd */;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             turn_valid_q  /* verilator public_flat_rd */;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] turn_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             turn_valid_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             owner_contends;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             owner_head;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             next_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TURN_W-1:0] next_input;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_turn_output
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_turn_class
      logic [TURN_W-1:0] search_from;
      logic [NUM_PORTS-1:0] next_onehot;
      logic unused_onehot;

      // Search from one past the owner. Past the last input the search finds no request at or
      // above the pointer and wraps to input 0.
      assign search_from   = turn_q[j][c] + 1'b1;
      assign unused_onehot = ^next_onehot;

      emb_rr_arbiter #(
          .WIDTH(NUM_PORTS)
      ) u_search (
          .request_i     (contenders[j][c]),
          .pointer_i     (search_from),
          .grant_valid_o (next_valid[j][c]),
          .grant_index_o (next_input[j][c]),
          .grant_onehot_o(next_onehot)
      );
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owner_contends[j][c] = turn_valid_q[j][c] && contenders[j][c][turn_q[j][c]];
        owner_head[j][c] = head_bank_i[turn_q[j][c]][j][c];
        if (owner_contends[j][c]) begin
          turn_d[j][c]       = turn_q[j][c];
          turn_valid_d[j][c] = 1'b1;
        end else if (next_valid[j][c]) begin
          turn_d[j][c]       = next_input[j][c];
          turn_valid_d[j][c] = 1'b1;
        end else begin
          turn_d[j][c]       = turn_q[j][c];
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

  // Classes whose owner contends with its committed head in each bank
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] waiting;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          waiting[j][e][c] = owner_contends[j][c] && (owner_head[j][c] == e[0]);
        end
      end
    end
  end

  // Pool turn per output and bank
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CLASS_W-1:0] pool_turn_q  /* verilator public_flat_rd */;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]              pool_valid_q  /* verilator public_flat_rd */;

  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CLASS_W-1:0] pool_turn_d;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]              pool_valid_d;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]              pool_holds;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]              pool_next_valid;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CLASS_W-1:0] pool_next_class;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_pool_output
    for (genvar e = 0; e < NUM_BANKS; e++) begin : g_pool_bank
      logic [CLASS_W-1:0] search_from;
      logic [NUM_CLASSES-1:0] next_onehot;
      logic unused_onehot;

      assign search_from   = pool_turn_q[j][e] + 1'b1;
      assign unused_onehot = ^next_onehot;

      emb_rr_arbiter #(
          .WIDTH(NUM_CLASSES)
      ) u_search (
          .request_i     (waiting[j][e]),
          .pointer_i     (search_from),
          .grant_valid_o (pool_next_valid[j][e]),
          .grant_index_o (pool_next_class[j][e]),
          .grant_onehot_o(next_onehot)
      );
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        pool_holds[j][e] = pool_valid_q[j][e] && waiting[j][e][pool_turn_q[j][e]];
        if (pool_holds[j][e]) begin
          pool_turn_d[j][e]  = pool_turn_q[j][e];
          pool_valid_d[j][e] = 1'b1;
        end else if (pool_next_valid[j][e]) begin
          pool_turn_d[j][e]  = pool_next_class[j][e];
          pool_valid_d[j][e] = 1'b1;
        end else begin
          pool_turn_d[j][e]  = pool_turn_q[j][e];
          pool_valid_d[j][e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_turn_q  <= '0;
      pool_valid_q <= '0;
    end else begin
      pool_turn_q  <= pool_turn_d;
      pool_valid_q <= pool_valid_d;
    end
  end

  // Room for the pool turn: the check of class k of the pool turn with one more credit of class
  // c in use. For another class a credit of c raises the pool's use only when c is at or above
  // its reserve, and class k needs the pool only when it is at or above its own. For class k
  // itself it is the check for room for two.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  pool_class_room;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  pool_class_within_reserve;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take_owner;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] pool_open;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] class_open;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] turn_open;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] owner_take;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        pool_class_room[j][e] = can_take[j][e][pool_turn_q[j][e]];
        pool_class_within_reserve[j][e] = within_reserve[j][e][pool_turn_q[j][e]];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (pool_turn_q[j][e] == CLASS_W'(c)) begin
            can_take_owner[j][e][c] = can_take_two[j][e][c];
          end else begin
            can_take_owner[j][e][c] = bank_room_two[j][e] && (pool_class_within_reserve[j][e] ||
                (within_reserve[j][e][c] ? pool_room[j][e] : pool_room_two[j][e]));
          end

          // Pool turn clear, of this class, without room for its class, or room left after
          pool_open[j][e][c] = !pool_valid_q[j][e] || (pool_turn_q[j][e] == CLASS_W'(c)) ||
              !pool_class_room[j][e] || can_take_owner[j][e][c];

          // Class turn clear, its owner's head in the other bank, or room for two
          class_open[j][e][c] = !turn_valid_q[j][c] || (owner_head[j][c] != e[0]) ||
              can_take_two[j][e][c];

          // Open to every unicast reader, and to the owner of the class turn alone
          turn_open[j][e][c] = can_take[j][e][c] && pool_open[j][e][c] && class_open[j][e][c];
          owner_take[j][e][c] = can_take[j][e][c] && pool_open[j][e][c];
        end
      end
    end
  end

  // Register the check once per reader. Credits are taken only in phase 0, so the value of the
  // cycle before already holds the previous issue's takes and can only hide a credit returned
  // since. Each copy drives one reader alone, and keep stops synthesis from merging copies with
  // equal inputs.
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] reader_check;

    if (reader < NUM_PORTS) begin : g_unicast
      logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] owner_here;

      always_comb begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            owner_here[j][c] = (turn_q[j][c] == TURN_W'(reader));
            for (int e = 0; e < NUM_BANKS; e++) begin
              reader_check[j][e][c] = turn_open[j][e][c] || (owner_take[j][e][c] && owner_here[j][c]);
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

  // Subtract the returns of the cycle from the counts in use
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used_returned;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][   CREDIT_W-1:0]               total_returned;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          used_returned[j][e][c] = used[j][e][c] - CREDIT_W'(give_back[j][e][c]);
        end
        total_returned[j][e] = total[j][e] - CREDIT_W'(give_back_all[j][e]);
      end
    end
  end

  // Apply issues and returns of the cycle together: the base takes the count after returns and
  // the take flops the issue of the cycle. An output flush returns every credit of its output
  // at once, in the cycle it counts the cells it held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_base_q  <= '0;
      taken_q      <= '0;
      total_base_q <= '0;
      bank_taken_q <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (reset_i[j]) begin
          used_base_q[j]  <= '0;
          taken_q[j]      <= '0;
          total_base_q[j] <= '0;
          bank_taken_q[j] <= '0;
        end else begin
          used_base_q[j]  <= used_returned[j];
          taken_q[j]      <= take[j];
          total_base_q[j] <= total_returned[j];
          bank_taken_q[j] <= take_any[j];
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
          used_sum[j][e] = used_sum[j][e] + SUM_W'(used[j][e][c]);
          if (CREDIT_W'(give_back[j][e][c]) > used[j][e][c]) begin
            return_fault = 1'b1;
          end
          if ((32'(used[j][e][c]) + 32'(take[j][e][c])) > EGRESS_BANK_CELLS) begin
            limit_fault = 1'b1;
          end
          if (reset_i[j] && (take[j][e][c] || (give_back[j][e][c] != '0))) begin
            reset_fault = 1'b1;
          end
          if (32'(used[j][e][c]) > EGRESS_BANK_CELLS) begin
            count_fault = 1'b1;
          end
        end
        if ((used_sum[j][e] != SUM_W'(total[j][e])) || (32'(total[j][e]) > EGRESS_BANK_CELLS)) begin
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
  // Credit rule of the interface specification, written apart from the checks above: class k
  // can take a credit with one more credit of class extra in use, none for NUM_CLASSES
  localparam int unsigned RULE_W = SUM_W + 1;

  function automatic logic credit_rule(input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] counts,
                                       input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] reserve,
                                       input int unsigned k, input int unsigned extra);
    logic [RULE_W-1:0] in_use      [NUM_CLASSES];
    logic [RULE_W-1:0] sum_used;
    logic [RULE_W-1:0] reserve_sum;
    logic [RULE_W-1:0] pool_used;
    logic [RULE_W-1:0] pool;
    sum_used    = '0;
    reserve_sum = '0;
    pool_used   = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      in_use[c]   = RULE_W'(counts[c]) + ((c == extra) ? RULE_W'(1) : RULE_W'(0));
      sum_used    = sum_used + in_use[c];
      reserve_sum = reserve_sum + RULE_W'(reserve[c]);
      if (in_use[c] > RULE_W'(reserve[c])) begin
        pool_used = pool_used + in_use[c] - RULE_W'(reserve[c]);
      end
    end
    pool = (reserve_sum < RULE_W'(EGRESS_BANK_CELLS)) ? RULE_W'(EGRESS_BANK_CELLS) - reserve_sum :
        '0;
    return (sum_used < RULE_W'(EGRESS_BANK_CELLS)) &&
        ((in_use[k] < RULE_W'(reserve[k])) || (pool_used < pool));
  endfunction

  // Room for one, for two and for the class of the pool turn from the rule, against the checks
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] rule_one;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] rule_two;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] rule_owner;

  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      for (int unsigned e = 0; e < NUM_BANKS; e++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          rule_one[j][e][c]   = credit_rule(used[j][e], reserve_i, c, NUM_CLASSES);
          rule_two[j][e][c]   = credit_rule(used[j][e], reserve_i, c, c);
          rule_owner[j][e][c] = credit_rule(used[j][e], reserve_i, 32'(pool_turn_q[j][e]), c);
        end
      end
    end
  end

  `EMB_ASSERT(
      a_checks_follow_rule,
      (can_take == rule_one) && (can_take_two == rule_two) && (can_take_owner == rule_owner))

  // Head bank of each owner, picked apart from the design's select
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_of_owner;

  always_comb begin
    head_of_owner = '0;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          if (32'(turn_q[j][c]) == i) begin
            head_of_owner[j][c] = head_bank_i[i][j][c];
          end
        end
      end
    end
  end

  // Keep the checks, both turns and the owners' head banks of the cycle before, which every
  // reader's copy was made from
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] room_one_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] room_two_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] room_owner_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TURN_W-1:0] turn_seen_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  turn_seen_valid_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  head_seen_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                  contended_seen_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][    CLASS_W-1:0] pool_seen_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]                  pool_seen_valid_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]                  waited_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_one_q        <= '1;
      room_two_q        <= '1;
      room_owner_q      <= '1;
      turn_seen_q       <= '0;
      turn_seen_valid_q <= '0;
      head_seen_q       <= '0;
      contended_seen_q  <= '0;
      pool_seen_q       <= '0;
      pool_seen_valid_q <= '0;
      waited_seen_q     <= '0;
    end else begin
      room_one_q        <= rule_one;
      room_two_q        <= rule_two;
      room_owner_q      <= rule_owner;
      turn_seen_q       <= turn_q;
      turn_seen_valid_q <= turn_valid_q;
      head_seen_q       <= head_of_owner;
      contended_seen_q  <= owner_contends;
      pool_seen_q       <= pool_turn_q;
      pool_seen_valid_q <= pool_valid_q;
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          waited_seen_q[j][e] <= pool_valid_q[j][e] && waiting[j][e][pool_turn_q[j][e]];
        end
      end
    end
  end

  // A unicast reader sees room for one where both turns let it: the class turn is clear, names
  // the reader, has its owner's head in the other bank or leaves room for two, and the pool
  // turn is clear, names the class, has no room for its class or leaves room for it after the
  // take. The multicast reader sees room for one. Room for two opens every unicast reader.
  logic form_fault;
  logic two_open_fault;

  always_comb begin
    form_fault = 1'b0;
    two_open_fault = 1'b0;
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (reader >= NUM_PORTS) begin
              if (can_take_o[reader][j][e][c] != room_one_q[j][e][c]) begin
                form_fault = 1'b1;
              end
            end else begin
              if (can_take_o[reader][j][e][c] != (room_one_q[j][e][c] &&
                  (!turn_seen_valid_q[j][c] || (32'(turn_seen_q[j][c]) == reader) ||
                   (head_seen_q[j][c] != e[0]) || room_two_q[j][e][c]) &&
                  (!pool_seen_valid_q[j][e] || (pool_seen_q[j][e] == CLASS_W'(c)) ||
                   !room_one_q[j][e][pool_seen_q[j][e]] || room_owner_q[j][e][c]))) begin
                form_fault = 1'b1;
              end
              if (room_two_q[j][e][c] && !can_take_o[reader][j][e][c]) begin
                two_open_fault = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  `EMB_ASSERT(a_reader_forms, !form_fault)
  `EMB_ASSERT(a_room_two_opens, !two_open_fault)

  // Every take had room for one, and each unicast take or copy read its own reader's copy. A
  // unicast take by an input other than the owner of its class, in the owner's head bank, had
  // room for two. A unicast take of another class than that of the pool turn, in a bank where
  // the pool turn's class had room, left room for it.
  logic take_fault;
  logic class_take_fault;
  logic pool_take_fault;

  always_comb begin
    take_fault = 1'b0;
    class_take_fault = 1'b0;
    pool_take_fault = 1'b0;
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
                (32'(turn_seen_q[j][c]) != i) && (head_seen_q[j][c] == e[0]) &&
                !room_two_q[j][e][c]) begin
              class_take_fault = 1'b1;
            end
            if (take_source[j][e][c][i] && pool_seen_valid_q[j][e] &&
                (pool_seen_q[j][e] != CLASS_W'(c)) && room_one_q[j][e][pool_seen_q[j][e]] &&
                !room_owner_q[j][e][c]) begin
              pool_take_fault = 1'b1;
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
  `EMB_ASSERT(a_class_turn_take, !class_take_fault)
  `EMB_ASSERT(a_pool_turn_take, !pool_take_fault)

  // Each class turn holds while its owner contends and a valid one names a contender. Each pool
  // turn holds while its class waits in its bank and a valid one names a waiting class.
  logic hold_fault;
  logic owner_fault;
  logic pool_hold_fault;
  logic pool_class_fault;

  always_comb begin
    hold_fault       = 1'b0;
    owner_fault      = 1'b0;
    pool_hold_fault  = 1'b0;
    pool_class_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (contended_seen_q[j][c] && (!turn_valid_q[j][c] || (turn_q[j][c] != turn_seen_q[j][c])))
        begin
          hold_fault = 1'b1;
        end
        if (turn_valid_d[j][c] && !contenders[j][c][turn_d[j][c]]) begin
          owner_fault = 1'b1;
        end
      end
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (waited_seen_q[j][e] && (!pool_valid_q[j][e] || (pool_turn_q[j][e] != pool_seen_q[j][e])))
        begin
          pool_hold_fault = 1'b1;
        end
        if (pool_valid_d[j][e] && !waiting[j][e][pool_turn_d[j][e]]) begin
          pool_class_fault = 1'b1;
        end
      end
    end
  end

  `EMB_ASSERT(a_turn_holds, !hold_fault)
  `EMB_ASSERT(a_turn_owner_contends, !owner_fault)
  `EMB_ASSERT(a_pool_turn_holds, !pool_hold_fault)
  `EMB_ASSERT(a_pool_turn_class_waits, !pool_class_fault)

  // A turn passes only to the first candidate after its holder in order, the holder itself
  // last, and with no candidate it clears and keeps its holder
  logic pass_fault;
  logic pool_pass_fault;

  // Steps from one past a holder to a candidate, around an order of a given size
  function automatic int unsigned order_distance(
      input int unsigned holder, input int unsigned candidate, input int unsigned size);
    return (candidate > holder) ? candidate - holder - 1 : candidate + size - holder - 1;
  endfunction

  always_comb begin
    pass_fault = 1'b0;
    pool_pass_fault = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!(turn_valid_q[j][c] && contenders[j][c][turn_q[j][c]])) begin
          if (contenders[j][c] == '0) begin
            if (turn_valid_d[j][c] || (turn_d[j][c] != turn_q[j][c])) begin
              pass_fault = 1'b1;
            end
          end else begin
            if (!turn_valid_d[j][c] || !contenders[j][c][turn_d[j][c]]) begin
              pass_fault = 1'b1;
            end
            for (int unsigned i = 0; i < NUM_PORTS; i++) begin
              if (contenders[j][c][i] && (order_distance(
                      32'(turn_q[j][c]), i, NUM_PORTS
                  ) < order_distance(
                      32'(turn_q[j][c]), 32'(turn_d[j][c]), NUM_PORTS
                  ))) begin
                pass_fault = 1'b1;
              end
            end
          end
        end
      end
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (!(pool_valid_q[j][e] && waiting[j][e][pool_turn_q[j][e]])) begin
          if (waiting[j][e] == '0) begin
            if (pool_valid_d[j][e] || (pool_turn_d[j][e] != pool_turn_q[j][e])) begin
              pool_pass_fault = 1'b1;
            end
          end else begin
            if (!pool_valid_d[j][e] || !waiting[j][e][pool_turn_d[j][e]]) begin
              pool_pass_fault = 1'b1;
            end
            for (int unsigned k = 0; k < NUM_CLASSES; k++) begin
              if (waiting[j][e][k] && (order_distance(
                      32'(pool_turn_q[j][e]), k, NUM_CLASSES
                  ) < order_distance(
                      32'(pool_turn_q[j][e]), 32'(pool_turn_d[j][e]), NUM_CLASSES
                  ))) begin
                pool_pass_fault = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  `EMB_ASSERT(a_turn_first_in_order, !pass_fault)
  `EMB_ASSERT(a_pool_turn_first_in_order, !pool_pass_fault)
`endif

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
