// Credit and pool turn harness around the credit unit

module emb_formal_credit_turn
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                            clk_i,
    input logic        [NUM_CLASSES-1:0][   CREDIT_W-1:0]                  reserve_i,
    input xfer_t       [  NUM_PORTS-1:0]                                   grant_i,
    input mcast_xfer_t [  NUM_PORTS-1:0]                                   mcast_issue_i,
    input credit_ret_t [  NUM_PORTS-1:0]                                   credit_i,
    input credit_ret_t [  NUM_PORTS-1:0][  NUM_BANKS-1:0]                  drop_credit_i,
    input logic        [  NUM_PORTS-1:0]                                   reset_i,
    input logic        [  NUM_PORTS-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] promoted_i,
    input logic        [  NUM_PORTS-1:0][  NUM_PORTS-1:0][NUM_CLASSES-1:0] head_bank_i,
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input logic        [  NUM_PORTS-1:0]                                   held_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned NUM_READERS = NUM_PORTS + 1;
  localparam int unsigned MCAST_READER = NUM_PORTS;
  localparam int unsigned EGRESS_CELLS = 128;
  localparam int unsigned BANK_CELLS = EGRESS_CELLS / 2;
  localparam int unsigned RULE_W = CREDIT_W + 3;

  // Hold reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The credit unit, with cancelled transfers left out: they return credits as the other
  // returns do, and the properties depend on returns only through counts that fall
  logic [NUM_READERS-1:0][NUM_PORTS-1:0][NUM_BANKS-1:0][NUM_CLASSES-1:0] can_take;

  emb_rb_credit #(
      .NUM_PORTS   (NUM_PORTS),
      .EGRESS_CELLS(EGRESS_CELLS),
      .NUM_READERS (NUM_READERS)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .reserve_i    (reserve_i),
      .grant_i      (grant_i),
      .mcast_issue_i(mcast_issue_i),
      .credit_i     (credit_i),
      .drop_credit_i(drop_credit_i),
      .cancel_i     ('0),
      .reset_i      (reset_i),
      .promoted_i   (promoted_i),
      .head_bank_i  (head_bank_i),
      .pause_i      (pause_i),
      .held_i       (held_i),
      .can_take_o   (can_take)
  );

  // Credit rule of one class from the bank total, the claim on the bank and the class's own
  // use. The claim is every reserve plus the credits used over it, so pool_used < pool reads
  // claim < bank. It is summed one term per class, because the solver does not finish when it
  // must match the difference form against the unit's sum.
  function automatic logic credit_room(
      input logic [RULE_W-1:0] total, input logic [RULE_W-1:0] claim,
      input logic [RULE_W-1:0] in_use, input logic [CREDIT_W-1:0] reserve);
    return (total < RULE_W'(BANK_CELLS)) &&
        ((in_use < RULE_W'(reserve)) || (claim < RULE_W'(BANK_CELLS)));
  endfunction

  // Claim of the reserves and of the credits used over them
  function automatic logic [RULE_W-1:0] bank_claim(
      input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] used,
      input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] reserve);
    logic [RULE_W-1:0] claim;
    claim = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      claim = claim + RULE_W'(reserve[c]) + ((used[c] > reserve[c]) ?
          RULE_W'(used[c] - reserve[c]) : '0);
    end
    return claim;
  endfunction

  // First index after from that is set in request, around the order and from itself last
  function automatic int unsigned first_after(input logic [31:0] request, input int unsigned from,
                                              input int unsigned size);
    int unsigned found;
    logic        seen;
    found = from;
    seen  = 1'b0;
    for (int unsigned step = 1; step <= size; step++) begin
      if (!seen && request[(from+step)%size]) begin
        found = (from + step) % size;
        seen  = 1'b1;
      end
    end
    return found;
  endfunction

  // Watched output, chosen by the solver and never changed. Each output keeps its own
  // counters and turns, so one free output stands for all.
  logic [IDX_W-1:0] target_q;

  always_ff @(posedge clk_i) begin
    target_q <= target_q;
  end

  // Decode the takes at the watched output per input and bank
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]             unicast_take;
  logic [NUM_PORTS-1:0]                              copy_take;
  logic [NUM_BANKS-1:0][NUM_CLASSES-1:0]             take_count;
  logic [NUM_BANKS-1:0][NUM_CLASSES-1:0][RULE_W-1:0] give_back;
  logic                                              take_now;

  always_comb begin
    take_now   = 1'b0;
    take_count = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        unicast_take[i][e] = (grant_i[i].output_port == PORT_W'(target_q)) &&
            (((grant_i[i].count != 2'd0) && (grant_i[i].head_bank == e[0])) ||
             ((grant_i[i].count == 2'd2) && (grant_i[i].head_bank != e[0])));
        if (unicast_take[i][e]) begin
          take_count[e][grant_i[i].cls] = 1'b1;
        end
      end
      copy_take[i] = mcast_issue_i[i].dest[target_q];
      if (copy_take[i]) begin
        take_count[mcast_issue_i[i].head_bank][mcast_issue_i[i].cls] = 1'b1;
      end
      take_now = take_now || (grant_i[i].count != 2'd0) || (mcast_issue_i[i].dest != '0);
    end
    for (int e = 0; e < NUM_BANKS; e++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        give_back[e][c] = RULE_W'(credit_i[target_q].valid && (credit_i[target_q].bank == e[0]) &&
            (credit_i[target_q].cls == CLASS_W'(c))) +
            RULE_W'(drop_credit_i[target_q][e].valid && (drop_credit_i[target_q][e].cls ==
            CLASS_W'(c)));
      end
    end
  end

  // Credits in use at the watched output per class and per bank, counted here from takes and
  // returns
  logic [NUM_BANKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] used_q;
  logic [NUM_BANKS-1:0][   CREDIT_W-1:0]               total_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= '0;
      total_q <= '0;
    end else begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (reset_i[target_q]) begin
          used_q[e]  <= '0;
          total_q[e] <= '0;
        end else begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            used_q[e][c] <= CREDIT_W'(RULE_W'(used_q[e][c]) + RULE_W'(take_count[e][c]) -
                give_back[e][c]);
          end
          total_q[e] <= CREDIT_W'(RULE_W'(total_q[e]) + RULE_W'(take_count[e] != '0) -
              give_back[e][0] - give_back[e][1] - give_back[e][2] - give_back[e][3]);
        end
      end
    end
  end

  // Credits are taken by the issue step of phase 0 only. Allow takes in any cycle that follows
  // one without, which covers that and keeps the registered check one take behind at most.
  logic took_q;

  always_ff @(posedge clk_i) begin
    took_q <= take_now;
  end

  // Issues form a valid matching and read their own reader's copy, as the slices and the
  // multicast scheduler assert. Returns never exceed the credits in use, drop returns name
  // their own bank, and an output flush resets its credits in a cycle with no issue or return
  // there.
  always_comb begin
    if (took_q) begin
      assume (!take_now);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      assume (grant_i[i].count != 2'd3);
      assume ((grant_i[i].count == 2'd0) || (32'(grant_i[i].output_port) < NUM_PORTS));
      assume (mcast_issue_i[i].dest[MAX_PORTS-1:NUM_PORTS] == '0);
      for (int k = 0; k < NUM_PORTS; k++) begin
        if ((k != i) && (grant_i[i].count != 2'd0) && (grant_i[k].count != 2'd0)) begin
          assume (grant_i[i].output_port != grant_i[k].output_port);
        end
      end
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (unicast_take[i][e]) begin
          assume (can_take[i][target_q][e][grant_i[i].cls]);
        end
      end
      if (copy_take[i]) begin
        assume (can_take[MCAST_READER][target_q][mcast_issue_i[i].head_bank][mcast_issue_i[i].cls]);
        for (int k = 0; k < NUM_PORTS; k++) begin
          assume (unicast_take[k] == '0);
          if (k != i) begin
            assume (!copy_take[k]);
          end
        end
      end
    end
    for (int e = 0; e < NUM_BANKS; e++) begin
      assume (!drop_credit_i[target_q][e].valid || (drop_credit_i[target_q][e].bank == e[0]));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        assume (give_back[e][c] <= RULE_W'(used_q[e][c]));
      end
      assume ((give_back[e][0] + give_back[e][1] + give_back[e][2] + give_back[e][3]) <=
              RULE_W'(total_q[e]));
    end
    if (reset_i[target_q]) begin
      assume (take_count == '0);
      assume (give_back == '0);
    end
  end

  // Check the unit's counters against the counts kept here
  logic counts_fault;

  always_comb begin
    counts_fault = 1'b0;
    for (int e = 0; e < NUM_BANKS; e++) begin
      if ((u_credit.used[target_q][e] != used_q[e]) ||
          (u_credit.total[target_q][e] != total_q[e]) ||
          (32'(total_q[e]) > BANK_CELLS)) begin
        counts_fault = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_counts_follow_takes : assert (!counts_fault);
    end
  end

  // Read the turns of the watched output
  logic [NUM_CLASSES-1:0][  IDX_W-1:0] owner;
  logic [NUM_CLASSES-1:0]              owner_valid;
  logic [NUM_CLASSES-1:0]              owner_bank;
  logic [  NUM_BANKS-1:0][CLASS_W-1:0] pool_class;
  logic [  NUM_BANKS-1:0]              pool_valid;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner[c]       = IDX_W'(u_credit.turn_q[target_q][c]);
      owner_valid[c] = u_credit.turn_valid_q[target_q][c];
      owner_bank[c]  = head_bank_i[owner[c]][target_q][c];
    end
    for (int e = 0; e < NUM_BANKS; e++) begin
      pool_class[e] = u_credit.pool_turn_q[target_q][e];
      pool_valid[e] = u_credit.pool_valid_q[target_q][e];
    end
  end

  // Room for one (CT), for two (CT2) and for the pool turn's class after a take (CTO), and
  // what each kind of reader may take from them
  logic [  NUM_BANKS-1:0][     RULE_W-1:0]                  claim;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0][     RULE_W-1:0] claim_plus;
  logic [  NUM_BANKS-1:0][     RULE_W-1:0]                  total_plus;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0]                  room_one;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0]                  room_two;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0]                  room_pool;
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] class_lets;
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] pool_lets;
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] form;

  // One more credit of class c adds one to the total, and one to the claim when class c is at
  // or over its reserve
  always_comb begin
    for (int e = 0; e < NUM_BANKS; e++) begin
      claim[e]      = bank_claim(used_q[e], reserve_i);
      total_plus[e] = RULE_W'(total_q[e]) + 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        claim_plus[e][c] = claim[e] + RULE_W'(used_q[e][c] >= reserve_i[c]);
        room_one[e][c] =
            credit_room(RULE_W'(total_q[e]), claim[e], RULE_W'(used_q[e][c]), reserve_i[c]);
        room_two[e][c] = credit_room(total_plus[e], claim_plus[e][c], RULE_W'(used_q[e][c]) + 1'b1,
                                     reserve_i[c]);
        room_pool[e][c] = credit_room(
          total_plus[e],
          claim_plus[e][c],
          RULE_W'(used_q[e][pool_class[e]]) + RULE_W'(pool_class[e] == CLASS_W'(c)),
          reserve_i[pool_class[e]]
        );
      end
    end
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          class_lets[reader][e][c] = !owner_valid[c] || (32'(owner[c]) == reader) ||
              (owner_bank[c] != e[0]) || room_two[e][c];
          pool_lets[reader][e][c] = !pool_valid[e] || (pool_class[e] == CLASS_W'(c)) ||
              !room_one[e][pool_class[e]] || room_pool[e][c];
          if (reader == MCAST_READER) begin
            form[reader][e][c] = room_one[e][c];
          end else begin
            form[reader][e][c] = room_one[e][c] && class_lets[reader][e][c] &&
                pool_lets[reader][e][c];
          end
        end
      end
    end
  end

  // Keep the forms, the rooms, the turns and the reserves of the cycle before, from which every
  // reader's copy was made. In the first cycle out of reset every check is high.
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] form_q;
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] class_lets_q;
  logic [NUM_READERS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] pool_lets_q;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0]                  room_one_q;
  logic [  NUM_BANKS-1:0][NUM_CLASSES-1:0]                  room_two_q;
  logic [NUM_CLASSES-1:0][      IDX_W-1:0]                  owner_q;
  logic [NUM_CLASSES-1:0]                                   owner_valid_q;
  logic [NUM_CLASSES-1:0]                                   owner_bank_q;
  logic [  NUM_BANKS-1:0][    CLASS_W-1:0]                  pool_class_q;
  logic [  NUM_BANKS-1:0]                                   pool_valid_q;
  logic [NUM_CLASSES-1:0][   CREDIT_W-1:0]                  reserve_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      form_q       <= '1;
      class_lets_q <= '1;
      pool_lets_q  <= '1;
      room_one_q   <= '1;
      room_two_q   <= '1;
    end else begin
      form_q       <= form;
      class_lets_q <= class_lets;
      pool_lets_q  <= pool_lets;
      room_one_q   <= room_one;
      room_two_q   <= room_two;
    end
  end

  always_ff @(posedge clk_i) begin
    owner_q       <= owner;
    owner_valid_q <= owner_valid;
    owner_bank_q  <= owner_bank;
    pool_class_q  <= pool_class;
    pool_valid_q  <= pool_valid;
    reserve_q     <= reserve_i;
  end

  // Every reader's copy of the watched output follows its specified form
  logic form_fault;

  always_comb begin
    form_fault = 1'b0;
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (can_take[reader][target_q] != form_q[reader]) begin
        form_fault = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_reader_forms : assert (!form_fault);
    end
  end

  // Queues that contend for the class turn of each output, and classes that wait in each bank
  logic [NUM_CLASSES-1:0]                                   funded;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][  NUM_PORTS-1:0] contends;
  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  owner_contends;
  logic [  NUM_PORTS-1:0][  NUM_BANKS-1:0][NUM_CLASSES-1:0] waits;
  logic [     RULE_W-1:0]                                   reserve_sum;

  always_comb begin
    reserve_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reserve_sum = reserve_sum + RULE_W'(reserve_i[c]);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      funded[c] = (reserve_i[c] != '0) || (reserve_sum < RULE_W'(BANK_CELLS));
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          contends[j][c][i] = promoted_i[i][j][c] && !pause_i[j][c] && !held_i[i] && funded[c];
        end
        owner_contends[j][c] = u_credit.turn_valid_q[j][c] && contends[j][c][u_credit.turn_q[j][c]];
        for (int e = 0; e < NUM_BANKS; e++) begin
          waits[j][e][c] = owner_contends[j][c] &&
              (head_bank_i[u_credit.turn_q[j][c]][j][c] == e[0]);
        end
      end
    end
  end

  // Expected next turns of every output from the contenders and waiting classes of the cycle
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              class_hold_due_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              class_pass_due_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]              class_clear_due_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][  IDX_W-1:0] class_turn_seen_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][  IDX_W-1:0] class_turn_next_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]              pool_hold_due_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]              pool_pass_due_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0]              pool_clear_due_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][CLASS_W-1:0] pool_turn_seen_q;
  logic [NUM_PORTS-1:0][  NUM_BANKS-1:0][CLASS_W-1:0] pool_turn_next_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      class_hold_due_q  <= '0;
      class_pass_due_q  <= '0;
      class_clear_due_q <= '0;
      pool_hold_due_q   <= '0;
      pool_pass_due_q   <= '0;
      pool_clear_due_q  <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          class_hold_due_q[j][c]  <= owner_contends[j][c];
          class_pass_due_q[j][c]  <= !owner_contends[j][c] && (contends[j][c] != '0);
          class_clear_due_q[j][c] <= (contends[j][c] == '0);
        end
        for (int e = 0; e < NUM_BANKS; e++) begin
          pool_hold_due_q[j][e] <= u_credit.pool_valid_q[j][e] &&
              waits[j][e][u_credit.pool_turn_q[j][e]];
          pool_pass_due_q[j][e] <= !(u_credit.pool_valid_q[j][e] &&
              waits[j][e][u_credit.pool_turn_q[j][e]]) && (waits[j][e] != '0);
          pool_clear_due_q[j][e] <= (waits[j][e] == '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_turn_seen_q[j][c] <= IDX_W'(u_credit.turn_q[j][c]);
        class_turn_next_q[j][c] <= IDX_W'(first_after(
            32'(contends[j][c]), 32'(u_credit.turn_q[j][c]), NUM_PORTS
        ));
      end
      for (int e = 0; e < NUM_BANKS; e++) begin
        pool_turn_seen_q[j][e] <= u_credit.pool_turn_q[j][e];
        pool_turn_next_q[j][e] <= CLASS_W'(first_after(
            32'(waits[j][e]), 32'(u_credit.pool_turn_q[j][e]), NUM_CLASSES
        ));
      end
    end
  end

  // Compare the turns with the expected ones
  logic class_hold_fault;
  logic class_pass_fault;
  logic class_clear_fault;
  logic pool_hold_fault;
  logic pool_pass_fault;
  logic pool_clear_fault;

  always_comb begin
    class_hold_fault  = 1'b0;
    class_pass_fault  = 1'b0;
    class_clear_fault = 1'b0;
    pool_hold_fault   = 1'b0;
    pool_pass_fault   = 1'b0;
    pool_clear_fault  = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (class_hold_due_q[j][c] && (!u_credit.turn_valid_q[j][c] ||
            (IDX_W'(u_credit.turn_q[j][c]) != class_turn_seen_q[j][c]))) begin
          class_hold_fault = 1'b1;
        end
        if (class_pass_due_q[j][c] && (!u_credit.turn_valid_q[j][c] ||
            (IDX_W'(u_credit.turn_q[j][c]) != class_turn_next_q[j][c]))) begin
          class_pass_fault = 1'b1;
        end
        if (class_clear_due_q[j][c] && (u_credit.turn_valid_q[j][c] ||
            (IDX_W'(u_credit.turn_q[j][c]) != class_turn_seen_q[j][c]))) begin
          class_clear_fault = 1'b1;
        end
      end
      for (int e = 0; e < NUM_BANKS; e++) begin
        if (pool_hold_due_q[j][e] && (!u_credit.pool_valid_q[j][e] ||
            (u_credit.pool_turn_q[j][e] != pool_turn_seen_q[j][e]))) begin
          pool_hold_fault = 1'b1;
        end
        if (pool_pass_due_q[j][e] && (!u_credit.pool_valid_q[j][e] ||
            (u_credit.pool_turn_q[j][e] != pool_turn_next_q[j][e]))) begin
          pool_pass_fault = 1'b1;
        end
        if (pool_clear_due_q[j][e] && (u_credit.pool_valid_q[j][e] ||
            (u_credit.pool_turn_q[j][e] != pool_turn_seen_q[j][e]))) begin
          pool_clear_fault = 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_class_turn_holds : assert (!class_hold_fault);
      a_class_turn_passes_first : assert (!class_pass_fault);
      a_class_turn_clears : assert (!class_clear_fault);
      a_pool_turn_holds : assert (!pool_hold_fault);
      a_pool_turn_passes_first : assert (!pool_pass_fault);
      a_pool_turn_clears : assert (!pool_clear_fault);
    end
  end

  // Every turn leaves reset clear, at input 0 and class 0
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_turns_reset :
      assert (!fresh_q || ((u_credit.turn_q == '0) && (u_credit.turn_valid_q == '0) &&
                           (u_credit.pool_turn_q == '0) && (u_credit.pool_valid_q == '0)));
    end
  end

  // Watch unicast takes of the cycle, judged on the turns and rooms that their copies came
  // from: a take of class c by another input in the owner's head bank, and a take of another
  // class than the pool turn's where that class had room
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] class_watch;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pool_watch;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pool_blind_take;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] other_bank_take;
  logic [NUM_PORTS-1:0]                owner_last_take;
  logic                                reserve_steady;

  assign reserve_steady = (reserve_i == reserve_q);

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      owner_last_take[i] = 1'b0;
      for (int e = 0; e < NUM_BANKS; e++) begin
        class_watch[i][e] = unicast_take[i][e] && owner_valid_q[grant_i[i].cls] &&
            (owner_q[grant_i[i].cls] != IDX_W'(i)) && (owner_bank_q[grant_i[i].cls] == e[0]);
        other_bank_take[i][e] = unicast_take[i][e] && owner_valid_q[grant_i[i].cls] &&
            (owner_q[grant_i[i].cls] != IDX_W'(i)) && (owner_bank_q[grant_i[i].cls] != e[0]) &&
            !room_two_q[e][grant_i[i].cls];
        pool_watch[i][e] = unicast_take[i][e] && pool_valid_q[e] &&
            (pool_class_q[e] != grant_i[i].cls) && room_one_q[e][pool_class_q[e]];
        pool_blind_take[i][e] = unicast_take[i][e] && pool_valid_q[e] &&
            (pool_class_q[e] != grant_i[i].cls) && !room_one_q[e][pool_class_q[e]];
        owner_last_take[i] = owner_last_take[i] || (unicast_take[i][e] &&
            owner_valid_q[grant_i[i].cls] && (owner_q[grant_i[i].cls] == IDX_W'(i)) &&
            (owner_bank_q[grant_i[i].cls] == e[0]) && !room_two_q[e][grant_i[i].cls]);
      end
    end
  end

  // Follow each watched take to the counts that hold it, one cycle on. Only takes with no
  // return or output credit reset in the bank in their cycle or the one before are followed,
  // so the counts after the take are those its check saw plus the take. A return only frees a
  // credit, and a sum that falls by several terms at once is out of the solver's reach.
  logic [NUM_BANKS-1:0] quiet;
  logic [NUM_BANKS-1:0] quiet_q;

  always_comb begin
    for (int e = 0; e < NUM_BANKS; e++) begin
      quiet[e] = (give_back[e] == '0) && !reset_i[target_q];
    end
  end

  always_ff @(posedge clk_i) begin
    quiet_q <= quiet;
  end

  logic [NUM_BANKS-1:0]              class_watch_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] class_watch_class_q;
  logic [NUM_BANKS-1:0]              pool_watch_q;
  logic [NUM_BANKS-1:0][CLASS_W-1:0] pool_watch_class_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      class_watch_q       <= '0;
      class_watch_class_q <= '0;
      pool_watch_q        <= '0;
      pool_watch_class_q  <= '0;
    end else begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        class_watch_q[e]      <= 1'b0;
        pool_watch_q[e]       <= 1'b0;
        pool_watch_class_q[e] <= pool_class_q[e];
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (class_watch[i][e] && reserve_steady && quiet[e] && quiet_q[e]) begin
            class_watch_q[e]       <= 1'b1;
            class_watch_class_q[e] <= grant_i[i].cls;
          end
          if (pool_watch[i][e] && reserve_steady && quiet[e] && quiet_q[e]) begin
            pool_watch_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // The owner's class keeps room for a credit in its head bank after another input's take, and
  // the pool turn's class keeps room in its bank after another class's take
  logic class_room_fault;
  logic pool_room_fault;

  always_comb begin
    class_room_fault = 1'b0;
    pool_room_fault  = 1'b0;
    for (int e = 0; e < NUM_BANKS; e++) begin
      if (class_watch_q[e] && reserve_steady && !credit_room(
              RULE_W'(total_q[e]),
              claim[e],
              RULE_W'(used_q[e][class_watch_class_q[e]]),
              reserve_i[class_watch_class_q[e]]
          )) begin
        class_room_fault = 1'b1;
      end
      if (pool_watch_q[e] && reserve_steady && !credit_room(
              RULE_W'(total_q[e]),
              claim[e],
              RULE_W'(used_q[e][pool_watch_class_q[e]]),
              reserve_i[pool_watch_class_q[e]]
          )) begin
        pool_room_fault = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_owner_keeps_room : assert (!class_room_fault);
      a_pool_class_keeps_room : assert (!pool_room_fault);
    end
  end

  // Reasons a class turn of the watched output passes, and the passes seen
  logic [NUM_CLASSES-1:0] owner_took;
  logic [NUM_CLASSES-1:0] owner_took_q;
  logic [NUM_CLASSES-1:0] owner_promoted_q;
  logic [NUM_CLASSES-1:0] owner_paused_q;
  logic [NUM_CLASSES-1:0] owner_held_q;
  logic [NUM_CLASSES-1:0] owner_funded_q;
  logic [NUM_CLASSES-1:0] owner_took_before_q;
  logic [NUM_CLASSES-1:0] class_passed;
  logic [NUM_CLASSES-1:0] class_left;
  logic [  NUM_BANKS-1:0] pool_passed;
  logic                   pool_blocks_take;
  logic                   class_held_against;
  logic                   pool_held_against;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_took[c] = 1'b0;
      for (int e = 0; e < NUM_BANKS; e++) begin
        owner_took[c] = owner_took[c] || (unicast_take[owner[c]][e] &&
            (grant_i[owner[c]].cls == CLASS_W'(c)));
      end
      class_passed[c] = owner_valid_q[c] && owner_valid[c] && (owner[c] != owner_q[c]);
      class_left[c]   = owner_valid_q[c] && (!owner_valid[c] || (owner[c] != owner_q[c]));
    end
    class_held_against = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        class_held_against = class_held_against || (owner_contends[target_q][c] &&
            contends[target_q][c][i] && (owner[c] != IDX_W'(i)));
      end
    end
    pool_held_against = 1'b0;
    for (int e = 0; e < NUM_BANKS; e++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pool_held_against = pool_held_against || (pool_valid[e] &&
            waits[target_q][e][pool_class[e]] && waits[target_q][e][c] &&
            (pool_class[e] != CLASS_W'(c)));
      end
    end
    pool_blocks_take = 1'b0;
    for (int e = 0; e < NUM_BANKS; e++) begin
      pool_passed[e] = pool_valid_q[e] && pool_valid[e] && (pool_class[e] != pool_class_q[e]);
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          pool_blocks_take = pool_blocks_take || (promoted_i[i][target_q][c] &&
              (head_bank_i[i][target_q][c] == e[0]) && can_take[MCAST_READER][target_q][e][c] &&
              class_lets_q[i][e][c] && !pool_lets_q[i][e][c] && !can_take[i][target_q][e][c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_took_q[c]        <= owner_took[c];
      owner_took_before_q[c] <= owner_took_q[c];
      owner_promoted_q[c]    <= promoted_i[owner[c]][target_q][c];
      owner_paused_q[c]      <= pause_i[target_q][c];
      owner_held_q[c]        <= held_i[owner[c]];
      owner_funded_q[c]      <= funded[c];
    end
  end

  // Reach each turn held against another contender, a class turn passed from an owner that was
  // issued or held by multicast and left by one that was paused or left unfunded, a pool turn
  // passed between classes, and the takes that the turns shape. A pause or a reserve change
  // stops every queue of the class at once, so there the turn clears rather than passing.
  always @(posedge clk_i) begin
    if (rst_n) begin
      c_class_pass_issued : cover ((class_passed & owner_took_before_q & ~owner_promoted_q) != '0);
      c_class_leave_paused :
      cover ((class_left & owner_promoted_q & owner_paused_q & ~owner_held_q) != '0);
      c_class_pass_held :
      cover ((class_passed & owner_promoted_q & ~owner_paused_q & owner_held_q) != '0);
      c_class_leave_unfunded :
      cover ((class_left & owner_promoted_q & ~owner_paused_q & ~owner_held_q &
              ~owner_funded_q) != '0);
      c_class_turn_held : cover (class_held_against);
      c_pool_turn_held : cover (pool_held_against);
      c_pool_pass : cover (pool_passed != '0);
      c_take_blocked_by_pool : cover (pool_blocks_take);
      c_take_beside_starved_pool_class : cover (pool_blind_take != '0);
      c_take_other_bank_last_credit : cover (other_bank_take != '0);
      c_take_in_owner_bank : cover (class_watch_q != '0);
      c_take_beside_pool_class : cover (pool_watch_q != '0);
      c_owner_takes_last : cover (owner_last_take != '0);
    end
  end

endmodule
