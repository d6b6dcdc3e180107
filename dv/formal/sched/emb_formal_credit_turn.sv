// Credit turn harness around the credit unit

module emb_formal_credit_turn
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                  clk_i,
    input logic        [NUM_CLASSES-1:0][ CREDIT_W-1:0]          reserve_i,
    input xfer_t       [  NUM_PORTS-1:0]                         grant_i,
    input mcast_xfer_t [  NUM_PORTS-1:0]                         mcast_issue_i,
    input credit_ret_t [  NUM_PORTS-1:0]                         credit_i,
    input credit_ret_t [  NUM_PORTS-1:0][NUM_BANKS-1:0]          drop_credit_i,
    input logic        [  NUM_PORTS-1:0]                         reset_i,
    input logic        [  NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] promoted_i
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
          assume (CREDIT_W'(u_credit.give_back[j][e][c]) <= u_credit.used_q[j][e][c]);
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
        if ((32'(u_credit.total_q[j][e]) != (32'(u_credit.used_q[j][e][0]) +
            32'(u_credit.used_q[j][e][1]) + 32'(u_credit.used_q[j][e][2]) +
            32'(u_credit.used_q[j][e][3]))) ||
            (32'(u_credit.total_q[j][e]) > EGRESS_CELLS / 2)) begin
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

  // The watched bank and class of output 0 are chosen by the solver and never change
  logic [  IDX_W-1:0] target_output_q;
  logic               target_bank_q;
  logic [CLASS_W-1:0] target_cls_q;

  assign target_output_q = IDX_W'(WATCHED);

  always_ff @(posedge clk_i) begin
    target_bank_q <= target_bank_q;
    target_cls_q  <= target_cls_q;
  end

  // Keep the turn and the reserves of the cycle before
  logic [ IDX_W-1:0]                     owner_seen_q;
  logic                                  owner_seen_valid_q;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0]  reserve_seen_q;

  always_ff @(posedge clk_i) begin
    owner_seen_q       <= u_credit.turn_q[target_output_q][target_cls_q];
    owner_seen_valid_q <= u_credit.turn_valid_q[target_output_q][target_cls_q];
    reserve_seen_q     <= reserve_i;
  end

  // A take at the watched counter by a unicast input other than the valid owner that the
  // readers' copies were made from, with room for one there and the reserves unchanged since
  // the check was made
  logic                 check_one;
  logic [NUM_PORTS-1:0] other_take;
  logic                 owner_take;
  logic                 reserve_steady;
  logic                 watch_start;

  assign check_one = can_take[MCAST_READER][target_output_q][target_bank_q][target_cls_q];
  assign reserve_steady = (reserve_i == reserve_seen_q);

  always_comb begin
    owner_take = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      other_take[i] = unicast_takes[i][target_output_q][target_bank_q] &&
          (grant_i[i].cls == target_cls_q) && owner_seen_valid_q && (owner_seen_q != IDX_W'(i));
      owner_take = owner_take || (unicast_takes[i][target_output_q][target_bank_q] &&
          (grant_i[i].cls == target_cls_q) && owner_seen_valid_q && (owner_seen_q == IDX_W'(i)));
    end
  end

  assign watch_start = check_one && (other_take != '0) && reserve_steady;

  // Follow the take until the first check that counts it, two cycles on
  logic watch_first_q;
  logic watch_second_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_first_q  <= 1'b0;
      watch_second_q <= 1'b0;
    end else begin
      watch_first_q  <= watch_start;
      watch_second_q <= watch_first_q && reserve_steady;
    end
  end

  // The owner keeps room for one after the take of another input
  always @(posedge clk_i) begin
    if (rst_n) begin
      a_owner_keeps_credit_first : assert (!watch_first_q || check_one);
      a_owner_keeps_credit_second : assert (!watch_second_q || check_one);
    end
  end

  // The turn passes only from an owner whose promoted bit is clear
  logic hold_due_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hold_due_q <= 1'b0;
    end else begin
      hold_due_q <= u_credit.turn_valid_q[target_output_q][target_cls_q] &&
          promoted_i[u_credit.turn_q[target_output_q][target_cls_q]][target_output_q][target_cls_q];
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      a_turn_passes_when_clear : assert (!hold_due_q ||
          (u_credit.turn_valid_q[target_output_q][target_cls_q] &&
           (u_credit.turn_q[target_output_q][target_cls_q] == owner_seen_q)));
    end
  end

  // Reach a take by another input beside a waiting owner, the owner taking the last credit of
  // a bank, a turn held while another input is promoted, and a turn passed between inputs
  logic room_two;
  logic other_promoted;
  logic passed;

  // A reader other than the valid owner sees room for two alone
  assign room_two = can_take[IDX_W'(owner_seen_q + 1'b1)][target_output_q][target_bank_q]
      [target_cls_q];

  always_comb begin
    other_promoted = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (IDX_W'(i) != u_credit.turn_q[target_output_q][target_cls_q]) begin
        other_promoted = other_promoted || promoted_i[i][target_output_q][target_cls_q];
      end
    end
  end

  assign passed = owner_seen_valid_q && u_credit.turn_valid_q[target_output_q][target_cls_q] &&
      (u_credit.turn_q[target_output_q][target_cls_q] != owner_seen_q);

  always @(posedge clk_i) begin
    if (rst_n) begin
      c_other_take : cover (watch_start);
      c_owner_takes_last : cover (owner_take && !room_two);
      c_turn_held : cover (hold_due_q && other_promoted);
      c_turn_passed : cover (passed);
    end
  end

endmodule
