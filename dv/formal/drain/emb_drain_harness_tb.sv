// Random run of the drain proof harnesses

module emb_drain_harness_tb
  import emb_pkg::*;
;

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned VOQ_CELLS = 4;
  localparam int unsigned RECORD_W = $clog2(VOQ_CELLS);
  localparam int unsigned CYCLES = 1000000;
  localparam int unsigned REPORT_EVERY = 250000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Draw a bit that is 1 with the given chance in thousandths
  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // Owed copies harness and its choices
  logic                               alloc;
  logic                               alloc_mcast;
  logic [MAX_PORTS-1:0]               alloc_dest;
  logic                               link;
  logic                               release_cell;
  logic                               issue_valid;
  logic [ RECORD_W-1:0]               issue_slot;
  logic [NUM_PORTS-1:0]               issue_dest;
  logic [MAX_PORTS-1:0]               idle_dest;
  logic [NUM_BANKS-1:0]               free;
  logic [NUM_BANKS-1:0][RECORD_W-1:0] free_slot;
  logic                               flush_reset;

  emb_owed_copies_formal #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS)
  ) u_owed (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_i      (alloc),
      .alloc_mcast_i(alloc_mcast),
      .alloc_dest_i (alloc_dest),
      .link_i       (link),
      .release_i    (release_cell),
      .issue_valid_i(issue_valid),
      .issue_slot_i (issue_slot),
      .issue_dest_i (issue_dest),
      .idle_dest_i  (idle_dest),
      .free_i       (free),
      .free_slot_i  (free_slot),
      .flush_reset_i(flush_reset)
  );

  // Drain status harness and its choices
  logic        [NUM_PORTS-1:0]                port_disable;
  logic        [NUM_PORTS-1:0]                stopped;
  logic        [NUM_PORTS-1:0]                occ_empty;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] holds;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] owed;
  logic        [NUM_PORTS-1:0]                queue_empty;
  logic        [NUM_PORTS-1:0]                transmit_idle;
  logic                                       step;
  xfer_t       [NUM_PORTS-1:0]                xfer;
  mcast_xfer_t [NUM_PORTS-1:0]                mcast_xfer;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] copy_dest;
  logic                                       write;
  logic        [          2:0]                write_index;
  logic        [         31:0]                wdata;
  logic        [         31:0]                wmask;

  emb_drain_status_formal #(
      .NUM_PORTS(NUM_PORTS)
  ) u_status (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_disable_i (port_disable),
      .stopped_i      (stopped),
      .occ_empty_i    (occ_empty),
      .holds_i        (holds),
      .owed_i         (owed),
      .queue_empty_i  (queue_empty),
      .transmit_idle_i(transmit_idle),
      .issue_valid_i  (step),
      .xfer_i         (xfer),
      .mcast_xfer_i   (mcast_xfer),
      .copy_dest_i    (copy_dest),
      .write_i        (write),
      .write_index_i  (write_index),
      .wdata_i        (wdata),
      .wmask_i        (wmask)
  );

  // Draw the choices of both harnesses between clock edges
  logic [NUM_PORTS-1:0] busy = '0;
  logic [NUM_PORTS-1:0] settled_in = '0;
  logic [NUM_PORTS-1:0] settled_out = '0;
  int unsigned cycle = 0;

  task automatic draw();
    int unsigned target;
    alloc = chance(350);
    alloc_mcast = chance(600);
    alloc_dest = MAX_PORTS'($urandom);
    link = chance(400);
    release_cell = chance(100);
    issue_valid = chance(300);
    issue_slot = RECORD_W'($urandom);
    issue_dest = NUM_PORTS'($urandom);
    idle_dest = MAX_PORTS'($urandom);
    free = {chance(300), chance(300)};
    free_slot = {RECORD_W'($urandom), RECORD_W'($urandom)};
    flush_reset = chance(5);

    // Ports change their disable rarely and are busy in spells, so that drains finish. A
    // drained port is enabled again sooner.
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (chance((settled_in[port] && settled_out[port]) ? 60 : 4)) begin
        port_disable[port] = !port_disable[port];
      end
      if (chance(10)) begin
        busy[port] = !busy[port];
      end
      stopped[port] = !busy[port] || chance(100);
      occ_empty[port] = !busy[port] || chance(100);
      queue_empty[port] = !busy[port] || chance(100);
      transmit_idle[port] = !busy[port] || chance(100);
    end
    for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
        holds[input_port][output_port] = busy[output_port] && chance(300);
        owed[input_port][output_port]  = busy[output_port] && chance(300);
      end
    end
    step = (cycle % SLOT_CYCLES) == 0;
    for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
      xfer[input_port] = xfer_t'({$urandom, $urandom});
      mcast_xfer[input_port] = mcast_xfer_t'({$urandom, $urandom, $urandom});
      target = $urandom % NUM_PORTS;
      xfer[input_port].output_port = PORT_W'(target);
      if (!busy[input_port] || !busy[target]) begin
        xfer[input_port].count = '0;
      end
      copy_dest[input_port] = busy[input_port] ? (NUM_PORTS'($urandom) & busy) : '0;
    end

    // Keep the conditions of a port that met them after a+2, as a disabled port does
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (settled_in[port]) begin
        stopped[port] = 1'b1;
        occ_empty[port] = 1'b1;
        xfer[port].count = '0;
        copy_dest[port] = '0;
      end
      if (settled_out[port]) begin
        queue_empty[port]   = 1'b1;
        transmit_idle[port] = 1'b1;
        for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
          holds[input_port][port] = 1'b0;
          owed[input_port][port] = 1'b0;
          copy_dest[input_port][port] = 1'b0;
          if (32'(xfer[input_port].output_port) == port) begin
            xfer[input_port].count = '0;
          end
        end
      end
    end
    write = chance(20);
    write_index = 3'($urandom % 2);
    wdata = $urandom;
    wmask = $urandom;
    if (cycle == 4) begin
      write = 1'b1;
      write_index = 3'd1;
      wdata = 32'h1FF;
      wmask = '1;
    end
    rst_n = (cycle >= 2) && (($urandom % 50000) != 0);
  endtask

  // Count the events that show the run reached the cases of the proofs
  int unsigned owed_releases = 0;
  int unsigned owed_flushes = 0;
  int unsigned owed_full = 0;
  int unsigned in_sets = 0;
  int unsigned out_sets = 0;
  int unsigned status_sets = 0;
  int unsigned enable_at_edge = 0;
  logic status_before = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    status_before <= u_status.status_word[IRQ_PORT_DRAINED];
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      settled_in[port] <= rst_n && port_disable[port] && (settled_in[port]
          || ((32'(u_status.run[port]) >= 2) && u_status.in_cond[port]));
      settled_out[port] <= rst_n && port_disable[port] && (settled_out[port]
          || ((32'(u_status.run[port]) >= 2) && u_status.out_cond[port]));
    end
    if (rst_n) begin
      owed_releases <= owed_releases + 32'(u_owed.release_owed);
      owed_flushes <= owed_flushes + 32'(u_owed.flush_owed);
      owed_full <= owed_full + 32'(u_owed.owed[0] == 3'(VOQ_CELLS));
      in_sets <= in_sets + 32'($countones(u_status.in_read & ~u_status.in_read_q));
      out_sets <= out_sets + 32'($countones(u_status.out_read & ~u_status.out_read_q));
      status_sets <= status_sets + 32'(u_status.status_word[IRQ_PORT_DRAINED] && !status_before);
      enable_at_edge <= enable_at_edge + 32'($countones(
          u_status.in_drained
          & u_status.out_drained & ~u_status.port_disable_i & u_status.disable_q
          & ~(u_status.in_read_q & u_status.out_read_q)
      ));
    end
  end

  // Report the run and fail when a case was never reached
  initial begin
    $display("drain harnesses: %0d cycles", CYCLES);
    port_disable = '0;
    while (cycle < CYCLES) begin
      @(negedge clk);
      draw();
      @(posedge clk);
      if ((cycle % REPORT_EVERY) == 0) begin
        $display("drain harnesses: cycle %0d, owed releases %0d, owed flushes %0d, full counts %0d",
                 cycle, owed_releases, owed_flushes, owed_full);
        $display(
            "drain harnesses: cycle %0d, input bits set %0d, output bits set %0d, PORT_DRAINED %0d",
            cycle, in_sets, out_sets, status_sets);
      end
    end
    if ((owed_releases == 0) || (owed_flushes == 0) || (owed_full == 0) || (in_sets == 0)
        || (out_sets == 0) || (status_sets == 0) || (enable_at_edge == 0)) begin
      $fatal(1, "drain harnesses: a case was never reached (enable at the edge %0d)",
             enable_at_edge);
    end
    $display("drain harnesses: passed, enable at the setting edge %0d times", enable_at_edge);
    $finish;
  end

endmodule
