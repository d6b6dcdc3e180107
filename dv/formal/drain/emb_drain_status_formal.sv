// Drain status proof harness around the drain unit and the interrupt status

`include "emb_assert.svh"

module emb_drain_status_formal
  import emb_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 4,
    localparam int unsigned INDEX_W   = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // PORT_DISABLE as it holds in the cycle
    input logic [NUM_PORTS-1:0] port_disable_i,

    // Conditions of Drain status as they hold in the cycle: input stopped and occupancy 0 per
    // input, unicast cells held and copies owed per input and output, and per output no
    // queued cell and every started beat 7 accepted
    input logic [NUM_PORTS-1:0]                stopped_i,
    input logic [NUM_PORTS-1:0]                occ_empty_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] holds_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] owed_i,
    input logic [NUM_PORTS-1:0]                queue_empty_i,
    input logic [NUM_PORTS-1:0]                transmit_idle_i,

    // Issue step of the cycle
    input logic                                       issue_valid_i,
    input xfer_t       [NUM_PORTS-1:0]                xfer_i,
    input mcast_xfer_t [NUM_PORTS-1:0]                mcast_xfer_i,
    input logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] copy_dest_i,

    // Register writes to the interrupt block
    input logic               write_i,
    input logic [INDEX_W-1:0] write_index_i,
    input logic [       31:0] wdata_i,
    input logic [       31:0] wmask_i
);

  // Timing of Drain status: a condition cycle m counts from a+2 on, an issue keeps its ports
  // busy in cycles y to y+19, and a bit is set at the end of m+2, so it reads 1 from m+3
  localparam int unsigned FIRST_M = 2;
  localparam int unsigned ISSUE_WINDOW = 20;
  localparam int unsigned READ_LAG = 3;
  localparam int unsigned RUN_MAX = FIRST_M + READ_LAG + 2;
  localparam int unsigned RUN_W = $clog2(RUN_MAX + 1);
  localparam int unsigned ISSUE_AGE_W = $clog2(ISSUE_WINDOW + 1);
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = INDEX_W'(0);

`ifdef FORMAL
  // Start in reset. A later reset may come in any cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // Decode the issue step, with the bitmaps of built ports only
  mcast_xfer_t [NUM_PORTS-1:0] mcast_xfer;
  logic        [NUM_PORTS-1:0] in_issue;
  logic        [NUM_PORTS-1:0] out_issue;

  always_comb begin
    in_issue  = '0;
    out_issue = '0;
    for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
      mcast_xfer[input_port] = mcast_xfer_i[input_port];
      if (issue_valid_i) begin
        mcast_xfer[input_port].dest = MAX_PORTS'(copy_dest_i[input_port]);
        if ((xfer_i[input_port].count != '0) || (copy_dest_i[input_port] != '0)) begin
          in_issue[input_port] = 1'b1;
        end
        for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
          if (((xfer_i[input_port].count != '0)
              && (32'(xfer_i[input_port].output_port) == output_port))
              || copy_dest_i[input_port][output_port]) begin
            out_issue[output_port] = 1'b1;
          end
        end
      end
    end
  end

  // Give the unit its inputs as the neighbours do: the issue in the cycle after the step, and
  // every condition from a register, so that cycle m+1 shows cycle m
  logic                                       xfer_valid_q;
  xfer_t       [NUM_PORTS-1:0]                xfer_q;
  mcast_xfer_t [NUM_PORTS-1:0]                mcast_xfer_q;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] owes_q;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] holds_q;
  logic        [NUM_PORTS-1:0]                input_empty_q;
  logic        [NUM_PORTS-1:0]                ingress_idle_q;
  logic        [NUM_PORTS-1:0]                queue_empty_q;
  logic        [NUM_PORTS-1:0]                transmit_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_valid_q <= 1'b0;
      xfer_q <= '0;
      mcast_xfer_q <= '0;
      owes_q <= '0;
      holds_q <= '0;
      input_empty_q <= '0;
      ingress_idle_q <= '0;
      queue_empty_q <= '0;
      transmit_idle_q <= '0;
    end else begin
      xfer_valid_q <= issue_valid_i;
      xfer_q <= xfer_i;
      mcast_xfer_q <= mcast_xfer;
      owes_q <= owed_i;
      holds_q <= holds_i;
      input_empty_q <= occ_empty_i;
      ingress_idle_q <= stopped_i;
      queue_empty_q <= queue_empty_i;
      transmit_idle_q <= transmit_idle_i;
    end
  end

  // Units under proof, with the control block's read mask and interrupt event
  logic [NUM_PORTS-1:0] in_drained;
  logic [NUM_PORTS-1:0] out_drained;
  logic [NUM_PORTS-1:0] drained_edge;
  logic [         31:0] status_word;
  logic                 irq;
  logic                 writable;
  logic                 irq_fatal;

  emb_port_drain #(
      .NUM_PORTS(NUM_PORTS)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_disable_i (port_disable_i),
      .xfer_valid_i   (xfer_valid_q),
      .xfer_i         (xfer_q),
      .mcast_xfer_i   (mcast_xfer_q),
      .owes_i         (owes_q),
      .holds_unicast_i(holds_q),
      .input_empty_i  (input_empty_q),
      .ingress_idle_i (ingress_idle_q),
      .queue_empty_i  (queue_empty_q),
      .transmit_idle_i(transmit_idle_q),
      .in_drained_o   (in_drained),
      .out_drained_o  (out_drained),
      .drained_edge_o (drained_edge)
  );

  emb_err_log #(
      .NUM_PORTS(NUM_PORTS),
      .ECC_EN   (1'b0),
      .INDEX_W  (INDEX_W)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .index_i           (INDEX_IRQ_STATUS),
      .rdata_o           (status_word),
      .writable_o        (writable),
      .write_i           (write_i),
      .write_index_i     (write_index_i),
      .wdata_i           (wdata_i),
      .wmask_i           (wmask_i),
      .in_data_report_i  ('0),
      .in_queue_report_i ('0),
      .out_data_report_i ('0),
      .out_queue_report_i('0),
      .flush_start_i     ('0),
      .out_flush_start_i ('0),
      .drop_event_i      ('0),
      .fenced_beat_i     ('0),
      .plane_drained_i   (1'b0),
      .port_drained_i    (|(drained_edge & port_disable_i)),
      .irq_o             (irq),
      .irq_fatal_o       (irq_fatal)
  );

  // Count the cycles of the current disable, from a+1, and the cycles since the last issue
  // of each port, from y
  logic [NUM_PORTS-1:0][      RUN_W-1:0] run_q;
  logic [NUM_PORTS-1:0][      RUN_W-1:0] run;
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] in_age_q;
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] in_age;
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] out_age_q;
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] out_age;
  logic [NUM_PORTS-1:0]                  counts;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      run[port] = '0;
      if (port_disable_i[port]) begin
        run[port] = (32'(run_q[port]) < RUN_MAX) ? run_q[port] + 1'b1 : run_q[port];
      end
      in_age[port] = (32'(in_age_q[port]) < ISSUE_WINDOW) ? in_age_q[port] + 1'b1 : in_age_q[port];
      if (in_issue[port]) begin
        in_age[port] = '0;
      end
      out_age[port] = (32'(out_age_q[port]) < ISSUE_WINDOW) ? out_age_q[port] + 1'b1
          : out_age_q[port];
      if (out_issue[port]) begin
        out_age[port] = '0;
      end
      counts[port] = (32'(run[port]) >= FIRST_M + READ_LAG);
    end
  end

  // Form the conditions of each cycle m and keep them until m+3
  logic [NUM_PORTS-1:0]                in_cond;
  logic [NUM_PORTS-1:0]                out_cond;
  logic [ READ_LAG-1:0][NUM_PORTS-1:0] in_cond_q;
  logic [ READ_LAG-1:0][NUM_PORTS-1:0] out_cond_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic held;
      held = 1'b0;
      for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
        held |= holds_i[input_port][port] || owed_i[input_port][port];
      end
      in_cond[port] = stopped_i[port] && occ_empty_i[port] && (32'(in_age[port]) >= ISSUE_WINDOW);
      out_cond[port] = !held && queue_empty_i[port] && transmit_idle_i[port]
          && (32'(out_age[port]) >= ISSUE_WINDOW);
    end
  end

  // The bits as the specification sets them, and the interrupt status they give
  logic [NUM_PORTS-1:0] in_expect;
  logic [NUM_PORTS-1:0] out_expect;
  logic [NUM_PORTS-1:0] in_expect_q;
  logic [NUM_PORTS-1:0] out_expect_q;
  logic [NUM_PORTS-1:0] both_expect;
  logic [NUM_PORTS-1:0] both_expect_q;
  logic                 status_expect_q;
  logic                 status_clear;

  assign in_expect = port_disable_i & (in_expect_q | (counts & in_cond_q[READ_LAG-1]));
  assign out_expect = port_disable_i & (out_expect_q | (counts & out_cond_q[READ_LAG-1]));
  assign both_expect = in_expect & out_expect;
  assign both_expect_q = in_expect_q & out_expect_q;
  assign status_clear = write_i && (write_index_i == INDEX_IRQ_STATUS)
      && wdata_i[IRQ_PORT_DRAINED] && wmask_i[IRQ_PORT_DRAINED];

  // The bits as software reads them, and those of the cycle before
  logic [NUM_PORTS-1:0] in_read;
  logic [NUM_PORTS-1:0] out_read;
  logic [NUM_PORTS-1:0] in_read_q;
  logic [NUM_PORTS-1:0] out_read_q;
  logic [NUM_PORTS-1:0] disable_q;

  assign in_read  = in_drained & port_disable_i;
  assign out_read = out_drained & port_disable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      in_age_q <= {NUM_PORTS{ISSUE_AGE_W'(ISSUE_WINDOW)}};
      out_age_q <= {NUM_PORTS{ISSUE_AGE_W'(ISSUE_WINDOW)}};
      in_cond_q <= '0;
      out_cond_q <= '0;
      in_expect_q <= '0;
      out_expect_q <= '0;
      status_expect_q <= 1'b0;
      in_read_q <= '0;
      out_read_q <= '0;
      disable_q <= '0;
    end else begin
      run_q <= run;
      in_age_q <= in_age;
      out_age_q <= out_age;
      in_cond_q <= {in_cond_q[READ_LAG-2:0], in_cond};
      out_cond_q <= {out_cond_q[READ_LAG-2:0], out_cond};
      in_expect_q <= in_expect;
      out_expect_q <= out_expect;
      status_expect_q <= (status_expect_q && !status_clear)
          || ((both_expect & ~both_expect_q) != '0);
      in_read_q <= in_read;
      out_read_q <= out_read;
      disable_q <= port_disable_i;
    end
  end

  // Keep the ages of two cycles before, which the unit's countdowns follow
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] in_age_2_q;
  logic [NUM_PORTS-1:0][ISSUE_AGE_W-1:0] out_age_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_age_2_q  <= {NUM_PORTS{ISSUE_AGE_W'(ISSUE_WINDOW)}};
      out_age_2_q <= {NUM_PORTS{ISSUE_AGE_W'(ISSUE_WINDOW)}};
    end else begin
      in_age_2_q  <= in_age_q;
      out_age_2_q <= out_age_q;
    end
  end

  // An issue in y shows in the unit's issued bit in y+2 and leaves its countdown at
  // y+22-n in cycle n, which is 20 less the age of two cycles before
  logic [NUM_PORTS-1:0] in_flight_lemma;
  logic [NUM_PORTS-1:0] out_flight_lemma;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      in_flight_lemma[port] = (u_drain.in_issued_q[port] == (in_age_2_q[port] == '0))
          && ((in_age_2_q[port] == '0)
          || (32'(u_drain.in_flight_q[port]) + 32'(in_age_2_q[port]) == ISSUE_WINDOW))
          && (32'(u_drain.in_flight_q[port]) < ISSUE_WINDOW)
          && (32'(in_age_q[port]) <= ISSUE_WINDOW);
      out_flight_lemma[port] = (u_drain.out_issued_q[port] == (out_age_2_q[port] == '0))
          && ((out_age_2_q[port] == '0)
          || (32'(u_drain.out_flight_q[port]) + 32'(out_age_2_q[port]) == ISSUE_WINDOW))
          && (32'(u_drain.out_flight_q[port]) < ISSUE_WINDOW)
          && (32'(out_age_q[port]) <= ISSUE_WINDOW);
    end
  end

  logic [NUM_PORTS-1:0] in_ready;
  logic [NUM_PORTS-1:0] out_ready;

  assign in_ready  = counts & in_cond_q[READ_LAG-1];
  assign out_ready = counts & out_cond_q[READ_LAG-1];

`ifdef FORMAL
  // Lemmas for the induction: the countdowns follow the issue ages
  a_in_flight: assert property (@(posedge clk_i) !rst_ni || (in_flight_lemma == '1));
  a_out_flight: assert property (@(posedge clk_i) !rst_ni || (out_flight_lemma == '1));

  // Each bit reads as Drain status sets and clears it
  a_in_exact: assert property (@(posedge clk_i) !rst_ni || (in_read == in_expect));
  a_out_exact: assert property (@(posedge clk_i) !rst_ni || (out_read == out_expect));

  // The registers hold a bit only after a disabled cycle, so an enable clears them at its edge
  a_in_needs_disable: assert property (@(posedge clk_i)
      !rst_ni || ((in_drained & ~disable_q) == '0));
  a_out_needs_disable: assert property (@(posedge clk_i)
      !rst_ni || ((out_drained & ~disable_q) == '0));

  // A bit stays set while the port stays disabled
  a_in_sticky: assert property (@(posedge clk_i)
      !rst_ni || ((in_read_q & port_disable_i & ~in_read) == '0));
  a_out_sticky: assert property (@(posedge clk_i)
      !rst_ni || ((out_read_q & port_disable_i & ~out_read) == '0));

  // A bit rises only after every condition held in a cycle m >= a+2, three cycles before
  a_in_rise: assert property (@(posedge clk_i)
      !rst_ni || ((in_read & ~in_read_q & ~in_ready) == '0));
  a_out_rise: assert property (@(posedge clk_i)
      !rst_ni || ((out_read & ~out_read_q & ~out_ready) == '0));

  // Conditions that held in such a cycle m set the bit by the end of m+2
  a_in_bound: assert property (@(posedge clk_i)
      !rst_ni || ((port_disable_i & in_ready & ~in_read) == '0));
  a_out_bound: assert property (@(posedge clk_i)
      !rst_ni || ((port_disable_i & out_ready & ~out_read) == '0));

  // The event per port, and IRQ_STATUS.PORT_DRAINED set one cycle after the second bit
  a_edge: assert property (@(posedge clk_i)
      !rst_ni || ((drained_edge & port_disable_i) == (both_expect & ~both_expect_q)));
  a_status: assert property (@(posedge clk_i)
      !rst_ni || (status_word[IRQ_PORT_DRAINED] == status_expect_q));
`else
  `EMB_ASSERT(a_in_flight, in_flight_lemma == '1)
  `EMB_ASSERT(a_out_flight, out_flight_lemma == '1)
  `EMB_ASSERT(a_in_exact, in_read == in_expect)
  `EMB_ASSERT(a_out_exact, out_read == out_expect)
  `EMB_ASSERT(a_in_needs_disable, (in_drained & ~$past(port_disable_i)) == '0)
  `EMB_ASSERT(a_out_needs_disable, (out_drained & ~$past(port_disable_i)) == '0)
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_sva
    `EMB_ASSERT(a_in_sticky, in_read[port] |=> in_read[port] || !port_disable_i[port])
    `EMB_ASSERT(a_out_sticky, out_read[port] |=> out_read[port] || !port_disable_i[port])
    `EMB_ASSERT(a_in_rise, $rose(in_read[port]) |-> in_ready[port])
    `EMB_ASSERT(a_out_rise, $rose(out_read[port]) |-> out_ready[port])
    `EMB_ASSERT(a_in_bound, port_disable_i[port] && in_ready[port] |-> in_read[port])
    `EMB_ASSERT(a_out_bound, port_disable_i[port] && out_ready[port] |-> out_read[port])
    `EMB_ASSERT(
        a_edge,
        drained_edge[port] && port_disable_i[port] |-> $rose(in_expect[port] && out_expect[port]))
    `EMB_ASSERT(a_edge_taken, $rose(in_expect[port] && out_expect[port]) |-> drained_edge[port])
  end
  `EMB_ASSERT(a_status, |(both_expect & ~both_expect_q) |=> status_word[IRQ_PORT_DRAINED])
  `EMB_ASSERT(a_status_held,
              status_word[IRQ_PORT_DRAINED] && !status_clear |=> status_word[IRQ_PORT_DRAINED])
  `EMB_ASSERT(a_status_rise, $rose(status_word[IRQ_PORT_DRAINED]) |-> $past
                             (|(both_expect & ~both_expect_q)))
`endif

`ifdef IDLE_CHECK
  // Idle port 0: disabled once and for good, stopped from a+2, and nothing held, owed,
  // queued or issued for it; PORT_DRAINED is enabled by a write after reset and nothing
  // else is written
  always_comb begin
    if (started_q) begin
      assume (rst_ni);
      assume (!(disable_q[0] && !port_disable_i[0]));
      assume (port_disable_i[NUM_PORTS-1:1] == '0);
      assume (!(32'(run[0]) >= FIRST_M) || stopped_i[0]);
      assume (occ_empty_i[0] && queue_empty_i[0] && transmit_idle_i[0]);
      for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
        assume (!holds_i[input_port][0] && !owed_i[input_port][0]);
      end
      assume (!in_issue[0] && !out_issue[0]);
      assume (!write_i || ((write_index_i == INDEX_W'(1)) && wdata_i[IRQ_PORT_DRAINED]
          && wmask_i[IRQ_PORT_DRAINED]));
    end
  end

  logic enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else if (write_i) begin
      enabled_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && (run[0] != '0)) begin
      assume (enabled_q);
    end
  end

  // Both bits from a+5 (set at the end of a+4), PORT_DRAINED from a+6 and irq_o from a+7
  a_idle_bits: assert property (@(posedge clk_i)
      !rst_ni || ((in_read[0] && out_read[0]) == (32'(run[0]) >= 5)));
  a_idle_status: assert property (@(posedge clk_i)
      !rst_ni || (status_word[IRQ_PORT_DRAINED] == (32'(run[0]) >= 6)));
  a_idle_irq: assert property (@(posedge clk_i) !rst_ni || (irq == (32'(run[0]) >= 7)));
  c_idle_irq: cover property (@(posedge clk_i) rst_ni && irq);
`endif

`ifdef FORMAL
`ifndef IDLE_CHECK
  // Reach each bit set right after an issue's last busy cycle, the interrupt, a drain ended
  // by an enable at either edge after the second bit, and a second drain of one port
  logic [NUM_PORTS-1:0]                drained_before_q;
  logic [NUM_PORTS-1:0]                edge_taken_q;
  logic [NUM_PORTS-1:0]                in_window_end;
  logic [NUM_PORTS-1:0]                out_window_end;
  logic [ READ_LAG-1:0][NUM_PORTS-1:0] in_window_end_q;
  logic [ READ_LAG-1:0][NUM_PORTS-1:0] out_window_end_q;

  // The issue window of a port ends in m when its last issue was in m-20
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      in_window_end[port] = (32'(in_age[port]) == ISSUE_WINDOW)
          && (32'(in_age_q[port]) == ISSUE_WINDOW - 1);
      out_window_end[port] = (32'(out_age[port]) == ISSUE_WINDOW)
          && (32'(out_age_q[port]) == ISSUE_WINDOW - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_before_q <= '0;
      edge_taken_q <= '0;
      in_window_end_q <= '0;
      out_window_end_q <= '0;
    end else begin
      drained_before_q <= drained_before_q | (in_read & out_read);
      edge_taken_q <= drained_edge & port_disable_i;
      in_window_end_q <= {in_window_end_q[READ_LAG-2:0], in_window_end};
      out_window_end_q <= {out_window_end_q[READ_LAG-2:0], out_window_end};
    end
  end

  c_in_after_issue: cover property (@(posedge clk_i)
      rst_ni && in_read[1] && !in_read_q[1] && in_window_end_q[READ_LAG-1][1]);
  c_out_after_issue: cover property (@(posedge clk_i)
      rst_ni && out_read[2] && !out_read_q[2] && out_window_end_q[READ_LAG-1][2]);
  c_status: cover property (@(posedge clk_i) rst_ni && status_word[IRQ_PORT_DRAINED]);
  c_enable_at_edge: cover property (@(posedge clk_i)
      rst_ni && in_drained[0] && out_drained[0] && !port_disable_i[0] && disable_q[0]
      && !(in_read_q[0] && out_read_q[0]));
  c_enable_after_edge: cover property (@(posedge clk_i)
      rst_ni && edge_taken_q[0] && !port_disable_i[0] && status_word[IRQ_PORT_DRAINED]);
  c_second_drain: cover property (@(posedge clk_i)
      rst_ni && drained_before_q[3] && in_read[3] && out_read[3] && !in_read_q[3]);
`endif
`endif

endmodule
