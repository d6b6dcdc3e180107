// Credit turn harness around the credit unit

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
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                  pause_i,
    input logic        [  NUM_PORTS-1:0]                                   held_i
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned NUM_READERS = NUM_PORTS + 1;
  localparam int unsigned MCAST_READER = NUM_PORTS;
  localparam int unsigned EGRESS_CELLS = 128;
  localparam int unsigned WATCHED = 0;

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
      .pause_i      (pause_i),
      .held_i       (held_i),
      .can_take_o   (can_take)
  );

  // Decode the takes of every unicast input and multicast copy per output and bank
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_BANKS-1:0] unicast_takes;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                copy_takes;
  logic                                               take_now;

  always_comb begin
    take_now = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          unicast_takes[i][j][e] = (grant_i[i].output_port == PORT_W'(j)) &&
              (((grant_i[i].count != 2'd0) && (grant_i[i].head_bank == e[0])) ||
               ((grant_i[i].count == 2'd2) && (grant_i[i].head_bank != e[0])));
        end
        copy_takes[i][j] = mcast_issue_i[i].dest[j];
      end
      take_now = take_now || (grant_i[i].count != 2'd0) || (mcast_issue_i[i].dest != '0);
    end
  end

  // Credits are taken by the issue step of phase 0 only. Allow takes in any cycle that follows
  // one without, which covers that and keeps the registered check one take behind at most.
  logic took_q;

  always_ff @(posedge clk_i) begin
    took_q <= take_now;
  end

  // Issues form a valid matching and read their own reader's check, as the slices and the
  // multicast scheduler assert. The unit keeps no state shared between outputs, and every
  // output sees the same environment, so output 0 stands for all and only it is constrained.
  always_comb begin
    if (took_q) begin
      assume (!take_now);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      assume (grant_i[i].count != 2'd3);
      assume ((grant_i[i].count == 2'd0) || (32'(grant_i[i].output_port) < NUM_PORTS));
      assume (mcast_issue_i[i].dest[MAX_PORTS-1:NUM_PORTS] == '0);
      for (int j = WATCHED; j <= WATCHED; j++) begin
        for (int e = 0; e < NUM_BANKS; e++) begin
          if (unicast_takes[i][j][e]) begin
            assume (can_take[i][j][e][grant_i[i].cls]);
          end
        end
        if (copy_takes[i][j]) begin
          assume (can_take[MCAST_READER][j][mcast_issue_i[i].head_bank][mcast_issue_i[i].cls]);
          for (int k = 0; k < NUM_PORTS; k++) begin
            assume ((grant_i[k].count == 2'd0) || (grant_i[k].output_port != PORT_W'(j)));
            if (k != i) begin
              assume (!copy_takes[k][j]);
            end
          end
        end
      end
      for (int k = 0; k < NUM_PORTS; k++) begin
        if ((k != i) && (grant_i[i].count != 2'd0) && (grant_i[k].count != 2'd0)) begin
          assume (grant_i[i].output_port != grant_i[k].output_port);
        end
      end
    end
  end

  // Returns never exceed the credits in use, drop returns name their own bank, and an output
  // flush resets its credits in a cycle with no issue or return there
  always_comb begin
    for (int j = WATCHED; j <= WATCHED; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        assume (!drop_credit_i[j][e].valid || (drop_credit_i[j][e].bank == e[0]));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          assume (CREDIT_W'(u_credit.give_back[j][e][c]) <= u_credit.used[j][e][c]);
        end
      end
      if (reset_i[j]) begin
        assume (!credit_i[j].valid);
        for (int e = 0; e < NUM_BANKS; e++) begin
          assume (!drop_credit_i[j][e].valid);
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          assume (!copy_takes[i][j]);
          assume ((grant_i[i].count == 2'd0) || (grant_i[i].output_port != PORT_W'(j)));
        end
      end
    end
  end

  // Restate the counter invariants, which the unit asserts only in simulation, so induction
  // starts from consistent counters: each bank total is the sum of its classes and stays
  // within the bank
  logic counts_ok;

  always_comb begin
    counts_ok = 1'b1;
    for (int j = WATCHED; j <= WATCHED; j++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        if ((32'(u_credit.total[j][e]) != (32'(u_credit.used[j][e][0]) +
            32'(u_credit.used[j][e][1]) + 32'(u_credit.used[j][e][2]) +
            32'(u_credit.used[j][e][3]))) ||
            (32'(u_credit.total[j][e]) > EGRESS_CELLS / 2)) begin
          counts_ok = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_counts_consistent : assert (counts_ok);
    end
  end

  // The watched bank of output 0 is chosen by the solver and never changes
  logic [IDX_W-1:0] target_output_q;
  logic             target_bank_q;

  assign target_output_q = IDX_W'(WATCHED);

  always_ff @(posedge clk_i) begin
    target_bank_q <= target_bank_q;
  end

  // Keep the turn and the reserves of the cycle before
  logic [      IDX_W-1:0]               owner_seen_q;
  logic [    CLASS_W-1:0]               owner_class_seen_q;
  logic                                 owner_seen_valid_q;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] reserve_seen_q;

  always_ff @(posedge clk_i) begin
    owner_seen_q       <= u_credit.turn_q[target_output_q];
    owner_class_seen_q <= u_credit.turn_class_q[target_output_q];
    owner_seen_valid_q <= u_credit.turn_valid_q[target_output_q];
    reserve_seen_q     <= reserve_i;
  end

  // A take at the watched bank by a unicast queue, of any class, other than the valid owner that
  // the readers' copies were made from, with room for one of the owner's class there and the
  // reserves unchanged since the check was made
  logic                 owner_room;
  logic [NUM_PORTS-1:0] other_take;
  logic [NUM_PORTS-1:0] other_class_take;
  logic                 owner_take;
  logic                 reserve_steady;
  logic                 watch_start;

  assign owner_room = can_take[MCAST_READER][target_output_q][target_bank_q][owner_class_seen_q];
  assign reserve_steady = (reserve_i == reserve_seen_q);

  always_comb begin
    owner_take = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      other_take[i] = unicast_takes[i][target_output_q][target_bank_q] && owner_seen_valid_q &&
          ((owner_seen_q != IDX_W'(i)) || (grant_i[i].cls != owner_class_seen_q));
      other_class_take[i] = other_take[i] && (grant_i[i].cls != owner_class_seen_q);
      owner_take = owner_take || (unicast_takes[i][target_output_q][target_bank_q] &&
          owner_seen_valid_q && (owner_seen_q == IDX_W'(i)) &&
          (grant_i[i].cls == owner_class_seen_q));
    end
  end

  assign watch_start = owner_room && (other_take != '0) && reserve_steady;

  // Follow the take until the first check that counts it, two cycles on
  logic               watch_first_q;
  logic               watch_second_q;
  logic [CLASS_W-1:0] watch_class_q;
  logic [CLASS_W-1:0] watch_class_second_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_first_q        <= 1'b0;
      watch_second_q       <= 1'b0;
      watch_class_q        <= '0;
      watch_class_second_q <= '0;
    end else begin
      watch_first_q        <= watch_start;
      watch_second_q       <= watch_first_q && reserve_steady;
      watch_class_q        <= owner_class_seen_q;
      watch_class_second_q <= watch_class_q;
    end
  end

  // The owner's class keeps room for one after the take of another queue of any class
  always @(posedge clk_i) begin
    if (rst_n) begin
      a_owner_keeps_credit_first :
      assert (!watch_first_q ||
              can_take[MCAST_READER][target_output_q][target_bank_q][watch_class_q]);
      a_owner_keeps_credit_second :
      assert (!watch_second_q ||
              can_take[MCAST_READER][target_output_q][target_bank_q][watch_class_second_q]);
    end
  end

  // A queue contends while promoted, with its class open at the output and given a reserve or
  // a shared pool, and its input not held by multicast
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] contends;
  logic [NUM_CLASSES-1:0]                funded;
  logic                                  owner_promoted;
  logic                                  owner_contends;
  logic                                  other_contends;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      funded[c] = (reserve_i[c] != '0) || ((32'(reserve_i[0]) + 32'(reserve_i[1]) +
          32'(reserve_i[2]) + 32'(reserve_i[3])) < EGRESS_CELLS / 2);
    end
    other_contends = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        contends[i][c] = promoted_i[i][target_output_q][c] && !pause_i[target_output_q][c] &&
            !held_i[i] && funded[c];
        if ((IDX_W'(i) != u_credit.turn_q[target_output_q]) ||
            (CLASS_W'(c) != u_credit.turn_class_q[target_output_q])) begin
          other_contends = other_contends || contends[i][c];
        end
      end
    end
    owner_promoted = promoted_i[u_credit.turn_q[target_output_q]][target_output_q]
        [u_credit.turn_class_q[target_output_q]];
    owner_contends = u_credit.turn_valid_q[target_output_q] &&
        contends[u_credit.turn_q[target_output_q]][u_credit.turn_class_q[target_output_q]];
  end

  // The turn passes only from an owner that no longer contends, and it does pass from one while
  // another queue contends
  logic hold_due_q;
  logic pass_due_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hold_due_q <= 1'b0;
      pass_due_q <= 1'b0;
    end else begin
      hold_due_q <= owner_contends;
      pass_due_q <= u_credit.turn_valid_q[target_output_q] && !owner_contends && other_contends;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_turn_passes_when_clear :
      assert (!hold_due_q ||
              (u_credit.turn_valid_q[target_output_q] &&
               (u_credit.turn_q[target_output_q] == owner_seen_q) &&
               (u_credit.turn_class_q[target_output_q] == owner_class_seen_q)));
      a_turn_leaves_idle_owner :
      assert (!pass_due_q ||
              (u_credit.turn_valid_q[target_output_q] &&
               ((u_credit.turn_q[target_output_q] != owner_seen_q) ||
                (u_credit.turn_class_q[target_output_q] != owner_class_seen_q))));
    end
  end

  // Reach takes by other queues of the owner's class and of another beside a waiting owner, a
  // take by another class where the owner's class has no room and no room would be left, the
  // owner taking the last credit of a bank, a turn held while another queue contends, and a
  // turn passed from an owner that was issued or flushed, paused, held by multicast, or left
  // with no reserve and no pool
  logic room_other_reader;
  logic room_owner_reader;
  logic passed;
  logic owner_seen_promoted_q;
  logic owner_seen_paused_q;
  logic owner_seen_held_q;
  logic owner_seen_funded_q;

  // A reader other than the valid owner's input is bound by the turn in every class
  assign room_other_reader = can_take[IDX_W'(owner_seen_q + 1'b1)][target_output_q][target_bank_q]
      [owner_class_seen_q];
  assign room_owner_reader = can_take[owner_seen_q][target_output_q][target_bank_q]
      [owner_class_seen_q];

  always_ff @(posedge clk_i) begin
    owner_seen_promoted_q <= owner_promoted;
    owner_seen_paused_q <= pause_i[target_output_q][u_credit.turn_class_q[target_output_q]];
    owner_seen_held_q <= held_i[u_credit.turn_q[target_output_q]];
    owner_seen_funded_q <= funded[u_credit.turn_class_q[target_output_q]];
  end

  // A take of another class where the owner's class has no room, and would have none left
  // after the take, from the rule of the interface specification on the counters and reserves
  // of the cycle before
  localparam int unsigned RULE_W = CREDIT_W + 3;

  function automatic logic owner_rule(input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] used,
                                      input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] reserve,
                                      input logic [CLASS_W-1:0] owner_class,
                                      input logic [CLASS_W-1:0] extra);
    logic [RULE_W-1:0] in_use      [NUM_CLASSES];
    logic [RULE_W-1:0] total;
    logic [RULE_W-1:0] reserve_sum;
    logic [RULE_W-1:0] pool_used;
    logic [RULE_W-1:0] pool;
    total       = '0;
    reserve_sum = '0;
    pool_used   = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      in_use[c]   = RULE_W'(used[c]) + ((CLASS_W'(c) == extra) ? RULE_W'(1) : RULE_W'(0));
      total       = total + in_use[c];
      reserve_sum = reserve_sum + RULE_W'(reserve[c]);
      if (in_use[c] > RULE_W'(reserve[c])) begin
        pool_used = pool_used + in_use[c] - RULE_W'(reserve[c]);
      end
    end
    pool = (reserve_sum < RULE_W'(EGRESS_CELLS / 2)) ? RULE_W'(EGRESS_CELLS / 2) - reserve_sum : '0;
    return (total < RULE_W'(EGRESS_CELLS / 2)) &&
        ((in_use[owner_class] < RULE_W'(reserve[owner_class])) || (pool_used < pool));
  endfunction

  logic [NUM_CLASSES-1:0] room_owner_q;
  logic [  NUM_PORTS-1:0] other_class_blind;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      room_owner_q[c] <= owner_rule(
          u_credit.used[target_output_q][target_bank_q],
          reserve_i,
          u_credit.turn_class_q[target_output_q],
          CLASS_W'(c)
      );
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      other_class_blind[i] = other_class_take[i] && !owner_room && !room_owner_q[grant_i[i].cls];
    end
  end

  assign passed = owner_seen_valid_q && u_credit.turn_valid_q[target_output_q] &&
      ((u_credit.turn_q[target_output_q] != owner_seen_q) ||
       (u_credit.turn_class_q[target_output_q] != owner_class_seen_q));

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_other_take : cover (watch_start && ((other_take & ~other_class_take) != '0));
      c_other_class_take : cover (watch_start && (other_class_take != '0));
      c_other_class_take_no_owner_room : cover (other_class_blind != '0);
      c_owner_takes_last : cover (owner_take && room_owner_reader && !room_other_reader);
      c_turn_held : cover (hold_due_q && other_contends);
      c_turn_passed_issued : cover (passed && !owner_seen_promoted_q);
      c_turn_passed_paused :
      cover (passed && owner_seen_promoted_q && owner_seen_paused_q && !owner_seen_held_q);
      c_turn_passed_held :
      cover (passed && owner_seen_promoted_q && !owner_seen_paused_q && owner_seen_held_q);
      c_turn_passed_unfunded :
      cover (passed && owner_seen_promoted_q && !owner_seen_paused_q && !owner_seen_held_q &&
             !owner_seen_funded_q);
    end
  end

endmodule
