// Embrun-CIOQ top level

`include "emb_assert.svh"

module emb_cioq
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter int unsigned EGRESS_CELLS = 128,
    parameter bit MCAST_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress
    input  logic [NUM_PORTS-1:0]                  s_axis_tvalid_i,
    output logic [NUM_PORTS-1:0]                  s_axis_tready_o,
    input  logic [NUM_PORTS-1:0][     BEAT_W-1:0] s_axis_tdata_i,
    input  logic [NUM_PORTS-1:0]                  s_axis_tlast_i,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] ingress_xoff_o,

    // Egress
    output logic [NUM_PORTS-1:0]                  m_axis_tvalid_o,
    input  logic [NUM_PORTS-1:0]                  m_axis_tready_i,
    output logic [NUM_PORTS-1:0][     BEAT_W-1:0] m_axis_tdata_o,
    output logic [NUM_PORTS-1:0]                  m_axis_tlast_o,
    output logic [NUM_PORTS-1:0]                  m_axis_tuser_o,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_xoff_i,

    // Crossbar plane fenced from reset on, quasi-static
    input logic [1:0] plane_fence_i,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Interrupts
    output logic irq_o,
    output logic irq_fatal_o
);

  // Supported sizes
  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS || (NUM_PORTS & (NUM_PORTS - 1)) != 0) begin : g_bad_ports
    $fatal(1, "emb_cioq: NUM_PORTS must be a power of two from 2 to %0d", MAX_PORTS);
  end

  logic rst_n;
  logic [NUM_PORTS:0] ready;
  logic [PHASE_W-1:0] phase_q;
  logic [SLOT_W-1:0] slot_q;
  logic [PORT_W-1:0] slot_diag_q;
  logic issue_enable_q;
  logic issue;
  slot_time_t slot_timer;
  slot_time_t [NUM_PORTS-1:0] ingress_time;
  slot_time_t [NUM_PORTS-1:0] voq_time;
  slot_time_t [NUM_PORTS-1:0] dequeue_time;
  slot_time_t [NUM_PORTS-1:0] egress_buffer_time;
  slot_time_t [NUM_PORTS-1:0] egress_sched_time;
  slot_time_t [NUM_PORTS-1:0] slice_time;
  slot_time_t [1:0] engine_time;
  slot_time_t mcast_time;
  cfg_t cfg;
  cfg_t cfg_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_q;

  // Input side
  logic [NUM_PORTS-1:0] alloc_req;
  logic [NUM_PORTS-1:0] alloc_mcast;
  logic [NUM_PORTS-1:0][MAX_PORTS-1:0] alloc_dest;
  logic [NUM_PORTS-1:0][PORT_W-1:0] alloc_output;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] alloc_cls;
  logic [NUM_PORTS-1:0] alloc_ok;
  logic [NUM_PORTS-1:0] alloc_bank;
  logic [NUM_PORTS-1:0][CELL_W-1:0] alloc_addr;
  logic [NUM_PORTS-1:0] release_req;
  logic [NUM_PORTS-1:0] release_mcast;
  logic [NUM_PORTS-1:0] release_bank;
  logic [NUM_PORTS-1:0][CELL_W-1:0] release_addr;
  logic [NUM_PORTS-1:0][PORT_W-1:0] release_output;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] release_cls;
  logic [NUM_PORTS-1:0] row_valid;
  logic [NUM_PORTS-1:0] row_bank;
  logic [NUM_PORTS-1:0][CELL_W-1:0] row_addr;
  logic [NUM_PORTS-1:0][ROW_IDX_W-1:0] row_index;
  logic [NUM_PORTS-1:0] row_last;
  logic [NUM_PORTS-1:0] row_mcast;
  logic [NUM_PORTS-1:0][PORT_W-1:0] row_output;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] row_cls;
  logic [NUM_PORTS-1:0] row_valid_next;
  logic [NUM_PORTS-1:0] row_alloc_next;
  logic [NUM_PORTS-1:0][ROW_IDX_W-1:0] row_index_next;
  logic [NUM_PORTS-1:0] row_load;
  logic [NUM_PORTS-1:0][ROW_W-1:0] row_data_next;
  drop_count_t [NUM_PORTS-1:0] drop_count;
  drop_event_t [NUM_PORTS-1:0] drop_event;
  copy_drop_t [NUM_PORTS-1:0] copy_drop;
  logic [NUM_PORTS-1:0] port_disable;
  logic [NUM_PORTS-1:0] port_discard;
  logic [NUM_PORTS-1:0] port_discarding;
  logic [NUM_PORTS-1:0] ingress_idle;
  logic [MAX_PORTS-1:0] output_disable;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] occupancy_xoff;
  enq_notice_t [NUM_PORTS-1:0] enq;
  head_stamp_t [NUM_PORTS-1:0] head_stamp;
  mcast_cell_t [NUM_PORTS-1:0][NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window;
  logic [NUM_PORTS-1:0] pop_valid;
  logic [NUM_PORTS-1:0] pop_mcast;
  logic [NUM_PORTS-1:0] pop_last;
  logic [NUM_PORTS-1:0][PORT_W-1:0] pop_output;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] pop_cls;
  logic [NUM_PORTS-1:0][1:0] pop_count;
  logic [NUM_PORTS-1:0] pop_head_bank;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CELL_W-1:0] pop_addr;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] rd_valid;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] rd_valid_next;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CELL_W-1:0] rd_addr;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][ROW_IDX_W-1:0] rd_index;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] rd_last;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CLASS_W-1:0] rd_cls;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data;
  plane_beat_t [NUM_PORTS-1:0][NUM_PLANES-1:0] plane;

  // Input error path
  ecc_report_t [NUM_PORTS-1:0] in_data_report;
  ecc_report_t [NUM_PORTS-1:0] in_queue_report;
  logic [NUM_PORTS-1:0] flush;
  logic [NUM_PORTS-1:0] flush_begin;
  flush_count_t [NUM_PORTS-1:0] flush_count;
  credit_cancel_t [NUM_PORTS-1:0][NUM_BANKS-1:0] cancel;

  // Scheduler
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2;
  logic [1:0][NUM_PORTS-1:0] engine_match_valid;
  logic [1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_match_output;
  logic [1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_match_output_next;
  logic [1:0][NUM_PORTS-1:0] engine_work_valid;
  logic [1:0][NUM_PORTS-1:0][PORT_W-1:0] engine_work_output;
  logic [NUM_PORTS-1:0] match_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] match_output;
  logic [NUM_PORTS-1:0][PORT_W-1:0] match_output_next;
  xfer_t [NUM_PORTS-1:0] xfer;
  logic xfer_valid;
  logic [NUM_PORTS-1:0] xfer_valid_input;
  logic [NUM_PORTS-1:0] issue_keep;
  logic [NUM_PORTS-1:0] mcast_taken_input;
  logic [NUM_PORTS-1:0] mcast_taken_output;
  mcast_xfer_t [NUM_PORTS-1:0] mcast_xfer;

  // Output side
  egress_beat_t [NUM_PORTS-1:0][NUM_PLANES-1:0] egress_beat;
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0] fenced_beat;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_queue_valid;
  logic [NUM_PORTS-1:0] egress_start;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] egress_start_cls;
  logic [NUM_PORTS-1:0] tx_row_valid;
  logic [NUM_PORTS-1:0][ROW_W-1:0] tx_row_data;
  logic [NUM_PORTS-1:0] tx_row_last;
  logic [NUM_PORTS-1:0] tx_row_bank;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] tx_row_cls;
  credit_ret_t [NUM_PORTS-1:0] credit_ret;
  credit_ret_t [NUM_PORTS-1:0] transmit;

  // Output error path
  logic [NUM_PORTS-1:0] tx_row_error;
  credit_ret_t [NUM_PORTS-1:0][NUM_BANKS-1:0] drop_credit;
  ecc_report_t [NUM_PORTS-1:0] out_data_report;
  ecc_report_t [NUM_PORTS-1:0] out_queue_report;
  logic [NUM_PORTS-1:0] output_flush;
  logic [NUM_PORTS-1:0] output_flush_next;
  logic [NUM_PORTS-1:0] output_flush_begin;
  flush_count_t [NUM_PORTS-1:0] output_flush_count;
  logic [NUM_PORTS-1:0] output_credit_reset;
  logic [NUM_PORTS-1:0] queue_empty;
  logic [NUM_PORTS-1:0] transmit_idle;

  // Statistics access
  logic stats_req;
  logic [PORT_W-1:0] stats_port;
  logic [STAT_INDEX_W-1:0] stats_index;
  logic stats_high;
  logic [31:0] stats_rdata;
  logic stats_ack;

  // Observation points for the testbench
  logic issue_valid  /* verilator public_flat_rd */;
  xfer_t [NUM_PORTS-1:0] issue_xfer  /* verilator public_flat_rd */;
  mcast_xfer_t [NUM_PORTS-1:0] issue_mcast  /* verilator public_flat_rd */;
  logic [NUM_PORTS-1:0] flush_start  /* verilator public_flat_rd */;
  logic [NUM_PORTS-1:0] output_flush_start  /* verilator public_flat_rd */;
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0] plane_valid  /* verilator public_flat_rd */;

  // One ready copy per ingress port and one for the APB
  emb_reset_sync #(
      .READY_COPIES(NUM_PORTS + 1)
  ) u_reset_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_n),
      .ready_o(ready)
  );

  // Slot timer, with the slot number modulo the port count for the top-band diagonal
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      slot_q <= '0;
      slot_diag_q <= '0;
      issue_enable_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        slot_q <= slot_q + 1'b1;
        slot_diag_q <= (slot_diag_q == PORT_W'(NUM_PORTS - 1)) ? '0 : slot_diag_q + 1'b1;
        if (slot_q == SLOT_W'(1)) begin
          issue_enable_q <= 1'b1;
        end
      end
    end
  end

  assign issue = issue_enable_q && (phase_q == '0);

  assign slot_timer.phase = phase_q;
  assign slot_timer.slot = slot_q;
  assign slot_timer.slot_diag = slot_diag_q;
  assign slot_timer.issue = issue;

  // Give every unit its own copy of the slot timer. The timer itself serves only the control
  // block and the request builder's issue register, because its fan-out to every bank address
  // select of the core cannot meet the clock at 32 ports.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_time
    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_ingress_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(ingress_time[port])
    );

    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_voq_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(voq_time[port])
    );

    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_dequeue_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(dequeue_time[port])
    );

    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_egress_buffer_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(egress_buffer_time[port])
    );

    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_egress_sched_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(egress_sched_time[port])
    );

    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_slice_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(slice_time[port])
    );
  end

  for (genvar engine = 0; engine < 2; engine++) begin : g_engine_time
    emb_slot_copy #(
        .NUM_PORTS(NUM_PORTS)
    ) u_engine_time (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .time_o(engine_time[engine])
    );
  end

  emb_slot_copy #(
      .NUM_PORTS(NUM_PORTS)
  ) u_mcast_time (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .time_o(mcast_time)
  );

  // A port discards while it is disabled with its discard bit set
  assign port_discarding = port_disable & port_discard;

  // Downstream pause, registered once for every user. A discarding output ignores it, in the
  // same cycles as its egress buffer drops what it holds.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        pause_q[port] <= egress_xoff_i[port] & ~{NUM_CLASSES{port_discarding[port]}};
      end
    end
  end

  // Drain status
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] owes;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] holds_unicast;
  logic [NUM_PORTS-1:0] input_empty;
  logic [NUM_PORTS-1:0] in_drained;
  logic [NUM_PORTS-1:0] out_drained;
  logic [NUM_PORTS-1:0] drained_edge;

  emb_ctrl #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS),
      .MCAST_EN (MCAST_EN),
      .STATS_EN (STATS_EN),
      .ECC_EN   (ECC_EN)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ready_i           (ready[NUM_PORTS]),
      .phase_i           (phase_q),
      .slot_i            (slot_q),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .drop_count_i      (drop_count),
      .in_data_report_i  (in_data_report),
      .in_queue_report_i (in_queue_report),
      .out_data_report_i (out_data_report),
      .out_queue_report_i(out_queue_report),
      .flush_start_i     (flush_begin),
      .out_flush_start_i (output_flush_begin),
      .drop_event_i      (drop_event),
      .plane_fence_i     (plane_fence_i),
      .fenced_beat_i     (fenced_beat),
      .stats_req_o       (stats_req),
      .stats_port_o      (stats_port),
      .stats_index_o     (stats_index),
      .stats_high_o      (stats_high),
      .stats_rdata_i     (stats_rdata),
      .stats_ack_i       (stats_ack),
      .port_disable_o    (port_disable),
      .port_discard_o    (port_discard),
      .in_drained_i      (in_drained),
      .out_drained_i     (out_drained),
      .drained_edge_i    (drained_edge),
      .cfg_o             (cfg),
      .cfg_next_o        (cfg_next),
      .irq_o             (irq_o),
      .irq_fatal_o       (irq_fatal_o)
  );

  // Every input masks the outputs that are disabled
  assign output_disable = MAX_PORTS'(port_disable);

  // Input ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_input
    emb_ingress_port #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .MCAST_EN (MCAST_EN)
    ) u_ingress (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .ready_i         (ready[port]),
        .phase_i         (ingress_time[port].phase),
        .s_axis_tvalid_i (s_axis_tvalid_i[port]),
        .s_axis_tready_o (s_axis_tready_o[port]),
        .s_axis_tdata_i  (s_axis_tdata_i[port]),
        .s_axis_tlast_i  (s_axis_tlast_i[port]),
        .input_disable_i (port_disable[port]),
        .input_discard_i (port_discard[port]),
        .output_disable_i(output_disable),
        .xoff_i          (occupancy_xoff[port]),
        .ingress_xoff_o  (ingress_xoff_o[port]),
        .alloc_req_o     (alloc_req[port]),
        .alloc_mcast_o   (alloc_mcast[port]),
        .alloc_dest_o    (alloc_dest[port]),
        .alloc_output_o  (alloc_output[port]),
        .alloc_cls_o     (alloc_cls[port]),
        .alloc_ok_i      (alloc_ok[port]),
        .alloc_bank_i    (alloc_bank[port]),
        .alloc_addr_i    (alloc_addr[port]),
        .release_o       (release_req[port]),
        .release_mcast_o (release_mcast[port]),
        .release_bank_o  (release_bank[port]),
        .release_addr_o  (release_addr[port]),
        .release_output_o(release_output[port]),
        .release_cls_o   (release_cls[port]),
        .row_valid_o     (row_valid[port]),
        .row_bank_o      (row_bank[port]),
        .row_addr_o      (row_addr[port]),
        .row_index_o     (row_index[port]),
        .row_last_o      (row_last[port]),
        .row_mcast_o     (row_mcast[port]),
        .row_output_o    (row_output[port]),
        .row_cls_o       (row_cls[port]),
        .row_valid_next_o(row_valid_next[port]),
        .row_alloc_next_o(row_alloc_next[port]),
        .row_index_next_o(row_index_next[port]),
        .row_load_o      (row_load[port]),
        .row_data_next_o (row_data_next[port]),
        .flush_i         (flush[port]),
        .flush_count_i   (flush_count[port]),
        .drop_count_o    (drop_count[port]),
        .drop_event_o    (drop_event[port]),
        .copy_drop_o     (copy_drop[port]),
        .idle_o          (ingress_idle[port])
    );

    emb_voq_buffer #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .MCAST_EN (MCAST_EN),
        .ECC_EN   (ECC_EN)
    ) u_voq (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .phase_i         (voq_time[port].phase),
        .slot_i          (voq_time[port].slot),
        .cfg_i           (cfg),
        .alloc_req_i     (alloc_req[port]),
        .alloc_mcast_i   (alloc_mcast[port]),
        .alloc_dest_i    (alloc_dest[port]),
        .alloc_output_i  (alloc_output[port]),
        .alloc_cls_i     (alloc_cls[port]),
        .alloc_ok_o      (alloc_ok[port]),
        .alloc_bank_o    (alloc_bank[port]),
        .alloc_addr_o    (alloc_addr[port]),
        .release_i       (release_req[port]),
        .release_mcast_i (release_mcast[port]),
        .release_bank_i  (release_bank[port]),
        .release_addr_i  (release_addr[port]),
        .release_output_i(release_output[port]),
        .release_cls_i   (release_cls[port]),
        .row_valid_i     (row_valid[port]),
        .row_bank_i      (row_bank[port]),
        .row_addr_i      (row_addr[port]),
        .row_index_i     (row_index[port]),
        .row_last_i      (row_last[port]),
        .row_mcast_i     (row_mcast[port]),
        .row_output_i    (row_output[port]),
        .row_cls_i       (row_cls[port]),
        .row_valid_next_i(row_valid_next[port]),
        .row_alloc_next_i(row_alloc_next[port]),
        .row_index_next_i(row_index_next[port]),
        .row_load_i      (row_load[port]),
        .row_data_next_i (row_data_next[port]),
        .enq_o           (enq[port]),
        .head_stamp_o    (head_stamp[port]),
        .mcast_window_o  (mcast_window[port]),
        .match_output_i  (match_output[port]),
        .pop_valid_i     (pop_valid[port]),
        .pop_mcast_i     (pop_mcast[port]),
        .pop_last_i      (pop_last[port]),
        .pop_output_i    (pop_output[port]),
        .pop_cls_i       (pop_cls[port]),
        .pop_count_i     (pop_count[port]),
        .pop_head_bank_i (pop_head_bank[port]),
        .pop_addr_o      (pop_addr[port]),
        .rd_valid_i      (rd_valid[port]),
        .rd_valid_next_i (rd_valid_next[port]),
        .rd_addr_i       (rd_addr[port]),
        .rd_index_i      (rd_index[port]),
        .rd_last_i       (rd_last[port]),
        .rd_cls_i        (rd_cls[port]),
        .rd_data_o       (rd_data[port]),
        .ingress_xoff_o  (occupancy_xoff[port]),
        .queue_report_o  (in_queue_report[port]),
        .flush_o         (flush[port]),
        .flush_start_o   (flush_begin[port]),
        .flush_count_o   (flush_count[port]),
        .holds_unicast_o (holds_unicast[port])
    );

    // Owed copies and held cells, kept beside the buffer from its interface signals
    emb_input_drain #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .MCAST_EN (MCAST_EN)
    ) u_input_drain (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .alloc_i        (alloc_req[port] && alloc_ok[port]),
        .alloc_mcast_i  (alloc_mcast[port]),
        .alloc_dest_i   (alloc_dest[port]),
        .release_i      (release_req[port]),
        .release_mcast_i(release_mcast[port]),
        .free_i         (rd_valid[port] & rd_last[port]),
        .issue_valid_i  (xfer_valid),
        .copy_dest_i    (mcast_xfer[port].dest),
        .flush_reset_i  (flush_count[port].valid),
        .owes_o         (owes[port]),
        .empty_o        (input_empty[port])
    );

    emb_dequeue_seq #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .ECC_EN   (ECC_EN)
    ) u_dequeue (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .phase_i        (dequeue_time[port].phase),
        .xfer_valid_i   (xfer_valid_input[port]),
        .xfer_i         (xfer[port]),
        .mcast_xfer_i   (mcast_xfer[port]),
        .flush_i        (flush[port]),
        .cancel_o       (cancel[port]),
        .pop_valid_o    (pop_valid[port]),
        .pop_mcast_o    (pop_mcast[port]),
        .pop_last_o     (pop_last[port]),
        .pop_output_o   (pop_output[port]),
        .pop_cls_o      (pop_cls[port]),
        .pop_count_o    (pop_count[port]),
        .pop_head_bank_o(pop_head_bank[port]),
        .pop_addr_i     (pop_addr[port]),
        .rd_valid_o     (rd_valid[port]),
        .rd_valid_next_o(rd_valid_next[port]),
        .rd_addr_o      (rd_addr[port]),
        .rd_index_o     (rd_index[port]),
        .rd_last_o      (rd_last[port]),
        .rd_cls_o       (rd_cls[port]),
        .rd_data_i      (rd_data[port]),
        .data_report_o  (in_data_report[port]),
        .plane_o        (plane[port])
    );
  end

  // Scheduler
  emb_request_builder #(
      .NUM_PORTS   (NUM_PORTS),
      .VOQ_CELLS   (VOQ_CELLS),
      .EGRESS_CELLS(EGRESS_CELLS),
      .MCAST_EN    (MCAST_EN)
  ) u_request_builder (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .phase_i             (phase_q),
      .slice_time_i        (slice_time),
      .mcast_time_i        (mcast_time),
      .cfg_i               (cfg),
      .cfg_next_i          (cfg_next),
      .enq_i               (enq),
      .head_stamp_i        (head_stamp),
      .mcast_window_i      (mcast_window),
      .credit_i            (credit_ret),
      .drop_credit_i       (drop_credit),
      .cancel_i            (cancel),
      .flush_i             (flush),
      .fence_i             (output_flush),
      .fence_next_i        (output_flush_next),
      .credit_reset_i      (output_credit_reset),
      .pause_i             (pause_q),
      .req_band_o          (req_band),
      .req_band2_o         (req_band2),
      .issue_i             (issue),
      .match_valid_i       (match_valid),
      .match_output_i      (match_output),
      .match_output_next_i (match_output_next),
      .xfer_o              (xfer),
      .xfer_valid_o        (xfer_valid),
      .xfer_valid_input_o  (xfer_valid_input),
      .keep_o              (issue_keep),
      .mcast_taken_input_o (mcast_taken_input),
      .mcast_taken_output_o(mcast_taken_output),
      .mcast_xfer_o        (mcast_xfer)
  );

  // Each engine also watches the other's matching, which its snapshot misses
  for (genvar engine = 0; engine < 2; engine++) begin : g_engine
    emb_match_engine #(
        .NUM_PORTS(NUM_PORTS),
        .ENGINE_ID(engine)
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .phase_i             (engine_time[engine].phase),
        .slot_parity_i       (engine_time[engine].slot[0]),
        .slot_diag_i         (engine_time[engine].slot_diag),
        .cfg_i               (cfg),
        .req_band_i          (req_band),
        .req_band2_i         (req_band2),
        .mcast_taken_input_i (mcast_taken_input),
        .mcast_taken_output_i(mcast_taken_output),
        .issued_valid_i      (xfer_valid),
        .issued_xfer_i       (xfer),
        .issued_keep_i       (issue_keep),
        .other_work_valid_i  (engine_work_valid[1-engine]),
        .other_work_output_i (engine_work_output[1-engine]),
        .other_match_valid_i (engine_match_valid[1-engine]),
        .other_match_output_i(engine_match_output[1-engine]),
        .work_valid_o        (engine_work_valid[engine]),
        .work_output_o       (engine_work_output[engine]),
        .match_valid_o       (engine_match_valid[engine]),
        .match_output_o      (engine_match_output[engine]),
        .match_output_next_o (engine_match_output_next[engine])
    );
  end

  // Select engine A in even slots and engine B in odd slots, per input on its slice's copy
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_match_select
    assign match_valid[port]  = engine_match_valid[slice_time[port].slot[0]][port];
    assign match_output[port] = engine_match_output[slice_time[port].slot[0]][port];
  end

  // Hand each slice in phase 7 the result that the next phase 0 issues, from the engine whose
  // run ends there
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_match_next_select
    assign match_output_next[port] = engine_match_output_next[!slice_time[port].slot[0]][port];
  end

  emb_crossbar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_crossbar (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .plane_i (plane),
      .egress_o(egress_beat)
  );

  // Output ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    emb_egress_buffer #(
        .EGRESS_CELLS(EGRESS_CELLS),
        .ECC_EN      (ECC_EN)
    ) u_egress_buffer (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .phase_i       (egress_buffer_time[port].phase),
        .issue_i       (egress_buffer_time[port].issue),
        .plane_fence_i (cfg.plane_fence),
        .discard_i     (port_discarding[port]),
        .beat_i        (egress_beat[port]),
        .fenced_beat_o (fenced_beat[port]),
        .queue_valid_o (egress_queue_valid[port]),
        .start_i       (egress_start[port]),
        .start_cls_i   (egress_start_cls[port]),
        .tx_row_valid_o(tx_row_valid[port]),
        .tx_row_data_o (tx_row_data[port]),
        .tx_row_last_o (tx_row_last[port]),
        .tx_row_bank_o (tx_row_bank[port]),
        .tx_row_cls_o  (tx_row_cls[port]),
        .tx_row_error_o(tx_row_error[port]),
        .drop_credit_o (drop_credit[port]),
        .data_report_o (out_data_report[port]),
        .queue_report_o(out_queue_report[port]),
        .flush_o       (output_flush[port]),
        .flush_next_o  (output_flush_next[port]),
        .flush_start_o (output_flush_begin[port]),
        .flush_count_o (output_flush_count[port]),
        .queue_empty_o (queue_empty[port])
    );

    // Return every credit of the output as its flush counts the cells it held
    assign output_credit_reset[port] = output_flush_count[port].valid;

    emb_egress_sched u_egress_sched (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .phase_i        (egress_sched_time[port].phase),
        .cfg_i          (cfg),
        .pause_i        (pause_q[port]),
        .queue_valid_i  (egress_queue_valid[port]),
        .start_o        (egress_start[port]),
        .start_cls_o    (egress_start_cls[port]),
        .tx_row_valid_i (tx_row_valid[port]),
        .tx_row_data_i  (tx_row_data[port]),
        .tx_row_last_i  (tx_row_last[port]),
        .tx_row_bank_i  (tx_row_bank[port]),
        .tx_row_cls_i   (tx_row_cls[port]),
        .tx_row_error_i (tx_row_error[port]),
        .m_axis_tvalid_o(m_axis_tvalid_o[port]),
        .m_axis_tready_i(m_axis_tready_i[port]),
        .m_axis_tdata_o (m_axis_tdata_o[port]),
        .m_axis_tlast_o (m_axis_tlast_o[port]),
        .m_axis_tuser_o (m_axis_tuser_o[port]),
        .flush_start_i  (output_flush_begin[port]),
        .credit_o       (credit_ret[port]),
        .transmit_o     (transmit[port]),
        .transmit_idle_o(transmit_idle[port])
    );
  end

  // Drained bits of the disabled ports
  emb_port_drain #(
      .NUM_PORTS(NUM_PORTS)
  ) u_port_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_disable_i (port_disable),
      .xfer_valid_i   (xfer_valid),
      .xfer_i         (xfer),
      .mcast_xfer_i   (mcast_xfer),
      .owes_i         (owes),
      .holds_unicast_i(holds_unicast),
      .input_empty_i  (input_empty),
      .ingress_idle_i (ingress_idle),
      .queue_empty_i  (queue_empty),
      .transmit_idle_i(transmit_idle),
      .in_drained_o   (in_drained),
      .out_drained_o  (out_drained),
      .drained_edge_o (drained_edge)
  );

  // Statistics
  if (STATS_EN) begin : g_stats
    emb_stats #(
        .NUM_PORTS(NUM_PORTS)
    ) u_stats (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .drop_event_i      (drop_event),
        .enq_i             (enq),
        .flush_count_i     (flush_count),
        .in_data_report_i  (in_data_report),
        .in_queue_report_i (in_queue_report),
        .copy_drop_i       (copy_drop),
        .transmit_i        (transmit),
        .drop_credit_i     (drop_credit),
        .out_flush_count_i (output_flush_count),
        .out_data_report_i (out_data_report),
        .out_queue_report_i(out_queue_report),
        .req_i             (stats_req),
        .port_i            (stats_port),
        .index_i           (stats_index),
        .high_i            (stats_high),
        .rdata_o           (stats_rdata),
        .ack_o             (stats_ack)
    );
  end else begin : g_no_stats
    // The register block maps no counter without statistics, so it never asks
    logic unused_stats;
    assign unused_stats = ^{stats_req, stats_port, stats_index, stats_high, flush_count,
                            transmit, output_flush_count, copy_drop};
    assign stats_rdata = '0;
    assign stats_ack = 1'b0;
  end

  // Issued matching as the testbench sees it
  assign issue_valid = xfer_valid;
  assign issue_xfer = xfer;
  assign issue_mcast = mcast_xfer;
  assign flush_start = flush_begin;
  assign output_flush_start = output_flush_begin;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_plane_valid
    for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
      assign plane_valid[port][p] = plane[port][p].valid;
    end
  end


  // The diagonal counter follows the slot number
  `EMB_ASSERT(a_slot_diag, int'(slot_diag_q) == int'(slot_q) % int'(NUM_PORTS), clk_i, rst_n)

  // Compare every copy with the slot timer
  localparam int unsigned NUM_COPIES = 6 * NUM_PORTS + 3;

  slot_time_t [NUM_COPIES-1:0] copies;

  assign copies = {
    ingress_time,
    voq_time,
    dequeue_time,
    egress_buffer_time,
    egress_sched_time,
    slice_time,
    engine_time,
    mcast_time
  };

  `EMB_ASSERT(a_slot_copies, copies == {NUM_COPIES{slot_timer}}, clk_i, rst_n)

endmodule
