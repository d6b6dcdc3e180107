// VOQ input buffer

`include "emb_assert.svh"

module emb_voq_buffer
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [PHASE_W-1:0] phase_i,
    input logic [ SLOT_W-1:0] slot_i,
    input cfg_t               cfg_i,

    // Admission and allocation
    input  logic                 alloc_req_i,
    input  logic                 alloc_mcast_i,
    input  logic [MAX_PORTS-1:0] alloc_dest_i,
    input  logic [   PORT_W-1:0] alloc_output_i,
    input  logic [  CLASS_W-1:0] alloc_cls_i,
    output logic                 alloc_ok_o,
    output logic                 alloc_bank_o,
    output logic [   CELL_W-1:0] alloc_addr_o,

    // Release of a cell dropped after allocation
    input logic               release_i,
    input logic               release_mcast_i,
    input logic               release_bank_i,
    input logic [ CELL_W-1:0] release_addr_i,
    input logic [ PORT_W-1:0] release_output_i,
    input logic [CLASS_W-1:0] release_cls_i,

    // Row writes
    input logic                 row_valid_i,
    input logic                 row_bank_i,
    input logic [   CELL_W-1:0] row_addr_i,
    input logic [ROW_IDX_W-1:0] row_index_i,
    input logic                 row_last_i,
    input logic                 row_mcast_i,
    input logic [   PORT_W-1:0] row_output_i,
    input logic [  CLASS_W-1:0] row_cls_i,

    // Row writes of the next cycle and the next state of the row
    input logic                 row_valid_next_i,
    input logic                 row_alloc_next_i,
    input logic [ROW_IDX_W-1:0] row_index_next_i,
    input logic                 row_load_i,
    input logic [    ROW_W-1:0] row_data_next_i,

    // Enqueue notice, head stamps and the multicast window
    output enq_notice_t                                     enq_o,
    output head_stamp_t                                     head_stamp_o,
    output mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] mcast_window_o,

    // Pop
    input  logic [   PORT_W-1:0]             match_output_i,
    input  logic                             pop_valid_i,
    input  logic                             pop_mcast_i,
    input  logic                             pop_last_i,
    input  logic [   PORT_W-1:0]             pop_output_i,
    input  logic [  CLASS_W-1:0]             pop_cls_i,
    input  logic [          1:0]             pop_count_i,
    input  logic                             pop_head_bank_i,
    output logic [NUM_BANKS-1:0][CELL_W-1:0] pop_addr_o,

    // Row reads
    input  logic [NUM_BANKS-1:0]                 rd_valid_i,
    input  logic [NUM_BANKS-1:0]                 rd_valid_next_i,
    input  logic [NUM_BANKS-1:0][    CELL_W-1:0] rd_addr_i,
    input  logic [NUM_BANKS-1:0][ ROW_IDX_W-1:0] rd_index_i,
    input  logic [NUM_BANKS-1:0]                 rd_last_i,
    input  logic [NUM_BANKS-1:0][   CLASS_W-1:0] rd_cls_i,
    output logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data_o,

    // Ingress pause
    output logic [NUM_CLASSES-1:0] ingress_xoff_o,

    // Queue memory checks and the input flush
    output ecc_report_t  queue_report_o,
    output logic         flush_o,
    output logic         flush_start_o,
    output flush_count_t flush_count_o,

    // Outputs with a linked or pending unicast cell, registered
    output logic [NUM_PORTS-1:0] holds_unicast_o
);

  localparam int unsigned OUTPUT_W = $clog2(NUM_PORTS);
  localparam int unsigned FREE_W = $clog2(BANK_CELLS + 1);
  localparam int unsigned LINKED_W = $clog2(VOQ_CELLS + 1);
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS_PER_CELL - 1);
  localparam int unsigned LINK_W = CELL_W + AGE_W;
  localparam int unsigned LINK_CODE_W = ecc_code_width(LINK_W, ECC_EN);
  localparam int unsigned FANOUT_CODE_W = ecc_code_width(NUM_PORTS, ECC_EN);
  localparam int unsigned CHECK_SOURCES = 3 * NUM_BANKS;
  localparam int unsigned LINK_CHECK_W = secded_check_bits(LINK_W);
  localparam int unsigned FREE_CHECK_W = secded_check_bits(CELL_W);

  if (VOQ_CELLS > (1 << OCC_W) - 1 || (NUM_PORTS & (NUM_PORTS - 1)) != 0) begin : g_bad_size
    $fatal(1, "emb_voq_buffer: VOQ_CELLS must fit OCC_W and NUM_PORTS must be a power of two");
  end

  // Allocation and occupancy
  logic                                         alloc_bank;
  logic                                         alloc_take;
  logic [    NUM_BANKS-1:0][        FREE_W-1:0] free_count;
  logic [  NUM_CLASSES-1:0][         OCC_W-1:0] occ;

  // Link step
  logic [        AGE_W-1:0]                     link_stamp;
  logic                                         row_to_head;
  logic [       CELL_W-1:0]                     row_tail;
  logic                                         link_apply;
  logic                                         link_mcast;
  logic                                         link_bank;
  logic [       CELL_W-1:0]                     link_addr;
  logic [     OUTPUT_W-1:0]                     link_output;
  logic [      CLASS_W-1:0]                     link_cls;
  logic                                         link_to_head;
  logic [       CELL_W-1:0]                     link_tail;
  logic [    NUM_BANKS-1:0]                     link_we;
  logic [  LINK_CODE_W-1:0]                     link_wcode;

  // Pop and the multicast window
  logic                                         pop_mcast;
  logic [  NUM_CLASSES-1:0][      LINKED_W-1:0] mcast_linked;
  logic [    NUM_BANKS-1:0]                     refill_link_read;
  logic [    NUM_BANKS-1:0]                     refill_link_used;
  logic [    NUM_BANKS-1:0][        CELL_W-1:0] link_next;

  // Rows of the next cycle and the cells that reads free
  logic                                         row_write_next;
  logic                                         row_bank_next;
  logic [       CELL_W-1:0]                     row_addr_next;
  logic [    NUM_BANKS-1:0]                     read_free;

  // Flush
  logic                                         flush_reset;
  logic                                         flush_next;

  // Checks of the queue memories, in the cycle the word returns
  logic [CHECK_SOURCES-1:0]                     check_corrected;
  logic [CHECK_SOURCES-1:0]                     check_uncorrectable;
  logic [CHECK_SOURCES-1:0][    ECC_ADDR_W-1:0] check_addr;
  logic [CHECK_SOURCES-1:0][ECC_SYNDROME_W-1:0] check_syndrome;
  logic [    NUM_BANKS-1:0][        CELL_W-1:0] link_check_addr;
  logic [    NUM_BANKS-1:0][  LINK_CHECK_W-1:0] link_check_syndrome;
  logic [    NUM_BANKS-1:0][        CELL_W-1:0] free_check_addr;
  logic [    NUM_BANKS-1:0][  FREE_CHECK_W-1:0] free_check_syndrome;

  // Stamp the cell with the slot of its enqueue notice
  assign link_stamp = slot_i[AGE_W-1:0];

  // Admission, class occupancy and pause
  emb_voq_occupancy #(
      .VOQ_CELLS(VOQ_CELLS)
  ) u_occupancy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .alloc_req_i   (alloc_req_i),
      .alloc_cls_i   (alloc_cls_i),
      .alloc_bank_i  (alloc_bank),
      .free_count_i  (free_count),
      .flush_i       (flush_o),
      .alloc_ok_o    (alloc_ok_o),
      .alloc_take_o  (alloc_take),
      .release_i     (release_i),
      .release_cls_i (release_cls_i),
      .read_free_i   (read_free),
      .rd_cls_i      (rd_cls_i),
      .flush_reset_i (flush_reset),
      .ingress_xoff_o(ingress_xoff_o),
      .occ_o         (occ)
  );

  assign alloc_bank_o = alloc_bank;

  // Queue descriptors, the link memories and the pop
  emb_voq_queues #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS),
      .MCAST_EN (MCAST_EN),
      .ECC_EN   (ECC_EN)
  ) u_queues (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stamp_i              (link_stamp),
      .alloc_mcast_i        (alloc_mcast_i),
      .alloc_output_i       (alloc_output_i[OUTPUT_W-1:0]),
      .alloc_cls_i          (alloc_cls_i),
      .alloc_bank_o         (alloc_bank),
      .alloc_req_i          (alloc_req_i),
      .alloc_take_i         (alloc_take),
      .alloc_addr_i         (alloc_addr_o),
      .release_i            (release_i),
      .release_mcast_i      (release_mcast_i),
      .release_bank_i       (release_bank_i),
      .release_output_i     (release_output_i[OUTPUT_W-1:0]),
      .release_cls_i        (release_cls_i),
      .row_mcast_i          (row_mcast_i),
      .row_output_i         (row_output_i[OUTPUT_W-1:0]),
      .row_cls_i            (row_cls_i),
      .row_bank_i           (row_bank_i),
      .row_to_head_o        (row_to_head),
      .row_tail_o           (row_tail),
      .link_apply_i         (link_apply),
      .link_mcast_i         (link_mcast),
      .link_bank_i          (link_bank),
      .link_addr_i          (link_addr),
      .link_output_i        (link_output),
      .link_cls_i           (link_cls),
      .link_to_head_i       (link_to_head),
      .link_tail_i          (link_tail),
      .link_we_i            (link_we),
      .link_wcode_i         (link_wcode),
      .match_output_i       (match_output_i),
      .pop_valid_i          (pop_valid_i),
      .pop_mcast_i          (pop_mcast_i),
      .pop_last_i           (pop_last_i),
      .pop_output_i         (pop_output_i),
      .pop_cls_i            (pop_cls_i),
      .pop_count_i          (pop_count_i),
      .pop_head_bank_i      (pop_head_bank_i),
      .pop_addr_o           (pop_addr_o),
      .pop_mcast_o          (pop_mcast),
      .head_stamp_o         (head_stamp_o),
      .mcast_linked_o       (mcast_linked),
      .refill_link_read_i   (refill_link_read),
      .refill_link_used_i   (refill_link_used),
      .link_next_o          (link_next),
      .check_corrected_o    (check_corrected[0+:NUM_BANKS]),
      .check_uncorrectable_o(check_uncorrectable[0+:NUM_BANKS]),
      .check_addr_o         (link_check_addr),
      .check_syndrome_o     (link_check_syndrome),
      .flush_i              (flush_o),
      .flush_reset_i        (flush_reset),
      .free_count_i         (free_count),
      .read_free_i          (read_free),
      .holds_unicast_o      (holds_unicast_o)
  );

  // Register the last row for linking
  emb_voq_link_step #(
      .NUM_PORTS(NUM_PORTS),
      .VOQ_CELLS(VOQ_CELLS),
      .MCAST_EN (MCAST_EN),
      .ECC_EN   (ECC_EN)
  ) u_link_step (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stamp_i       (link_stamp),
      .row_valid_i   (row_valid_i),
      .row_last_i    (row_last_i),
      .row_bank_i    (row_bank_i),
      .row_addr_i    (row_addr_i),
      .row_mcast_i   (row_mcast_i),
      .row_output_i  (row_output_i),
      .row_cls_i     (row_cls_i),
      .row_to_head_i (row_to_head),
      .row_tail_i    (row_tail),
      .flush_i       (flush_o),
      .flush_next_i  (flush_next),
      .flush_reset_i (flush_reset),
      .link_apply_o  (link_apply),
      .link_mcast_o  (link_mcast),
      .link_bank_o   (link_bank),
      .link_addr_o   (link_addr),
      .link_output_o (link_output),
      .link_cls_o    (link_cls),
      .link_to_head_o(link_to_head),
      .link_tail_o   (link_tail),
      .link_we_o     (link_we),
      .link_wcode_o  (link_wcode),
      .enq_o         (enq_o)
  );

  // Cell banks with the registers in front of them, and the free lists
  emb_voq_banks #(
      .VOQ_CELLS(VOQ_CELLS),
      .ECC_EN   (ECC_EN)
  ) u_banks (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .free_count_o         (free_count),
      .alloc_take_i         (alloc_take),
      .alloc_bank_i         (alloc_bank),
      .alloc_addr_o         (alloc_addr_o),
      .release_i            (release_i),
      .release_bank_i       (release_bank_i),
      .release_addr_i       (release_addr_i),
      .row_valid_i          (row_valid_i),
      .row_bank_i           (row_bank_i),
      .row_addr_i           (row_addr_i),
      .row_index_i          (row_index_i),
      .row_valid_next_i     (row_valid_next_i),
      .row_alloc_next_i     (row_alloc_next_i),
      .row_index_next_i     (row_index_next_i),
      .row_load_i           (row_load_i),
      .row_data_next_i      (row_data_next_i),
      .row_write_next_o     (row_write_next),
      .row_bank_next_o      (row_bank_next),
      .row_addr_next_o      (row_addr_next),
      .rd_valid_i           (rd_valid_i),
      .rd_valid_next_i      (rd_valid_next_i),
      .rd_addr_i            (rd_addr_i),
      .rd_index_i           (rd_index_i),
      .rd_last_i            (rd_last_i),
      .rd_data_o            (rd_data_o),
      .read_free_o          (read_free),
      .flush_reset_i        (flush_reset),
      .check_corrected_o    (check_corrected[NUM_BANKS+:NUM_BANKS]),
      .check_uncorrectable_o(check_uncorrectable[NUM_BANKS+:NUM_BANKS]),
      .check_addr_o         (free_check_addr),
      .check_syndrome_o     (free_check_syndrome)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check_source
    assign check_addr[bank] = ECC_ADDR_W'(link_check_addr[bank]);
    assign check_syndrome[bank] = ECC_SYNDROME_W'(link_check_syndrome[bank]);
    assign check_addr[NUM_BANKS+bank] = ECC_ADDR_W'(free_check_addr[bank]);
    assign check_syndrome[NUM_BANKS+bank] = ECC_SYNDROME_W'(free_check_syndrome[bank]);
  end

  // Multicast window, with the fanout RAMs kept here beside the other memories
  if (MCAST_EN) begin : g_mcast
    localparam int unsigned FANOUT_CHECK_W = secded_check_bits(NUM_PORTS);

    logic [NUM_BANKS-1:0] fanout_we;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_waddr;
    logic [FANOUT_CODE_W-1:0] fanout_wcode;
    logic [NUM_BANKS-1:0] fanout_re;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_raddr;
    logic [NUM_BANKS-1:0][FANOUT_CODE_W-1:0] fanout_rcode;
    logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_check_addr;
    logic [NUM_BANKS-1:0][FANOUT_CHECK_W-1:0] fanout_check_syndrome;

    emb_voq_mcast_window #(
        .NUM_PORTS(NUM_PORTS),
        .VOQ_CELLS(VOQ_CELLS),
        .ECC_EN   (ECC_EN)
    ) u_window (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .odd_cycle_i          (phase_i[0]),
        .alloc_i              (alloc_take && alloc_mcast_i),
        .alloc_bank_i         (alloc_bank),
        .alloc_addr_i         (alloc_addr_o),
        .alloc_dest_i         (alloc_dest_i),
        .last_row_i           (row_valid_i && row_last_i && row_mcast_i),
        .last_row_bank_i      (row_bank_i),
        .last_row_addr_i      (row_addr_i),
        .last_row_next_i      (row_write_next && (row_index_next_i == LAST_ROW) && row_mcast_i),
        .last_row_next_bank_i (row_bank_next),
        .last_row_next_addr_i (row_addr_next),
        .link_i               (link_apply && link_mcast),
        .link_bank_i          (link_bank),
        .link_cls_i           (link_cls),
        .pop_i                (pop_mcast),
        .pop_last_i           (pop_last_i),
        .pop_cls_i            (pop_cls_i),
        .pop_count_i          (pop_count_i),
        .pop_head_bank_i      (pop_head_bank_i),
        .linked_i             (mcast_linked),
        .refill_link_read_o   (refill_link_read),
        .refill_link_used_o   (refill_link_used),
        .link_next_i          (link_next),
        .fanout_we_o          (fanout_we),
        .fanout_waddr_o       (fanout_waddr),
        .fanout_wcode_o       (fanout_wcode),
        .fanout_re_o          (fanout_re),
        .fanout_raddr_o       (fanout_raddr),
        .fanout_rcode_i       (fanout_rcode),
        .flush_reset_i        (flush_reset),
        .window_o             (mcast_window_o),
        .check_corrected_o    (check_corrected[2*NUM_BANKS+:NUM_BANKS]),
        .check_uncorrectable_o(check_uncorrectable[2*NUM_BANKS+:NUM_BANKS]),
        .check_addr_o         (fanout_check_addr),
        .check_syndrome_o     (fanout_check_syndrome)
    );

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign check_addr[2*NUM_BANKS+bank] = ECC_ADDR_W'(fanout_check_addr[bank]);
      assign check_syndrome[2*NUM_BANKS+bank] = ECC_SYNDROME_W'(fanout_check_syndrome[bank]);

      emb_rf_1r1w #(
          .WORDS(BANK_CELLS),
          .WIDTH(FANOUT_CODE_W)
      ) u_fanout (
          .clk_i  (clk_i),
          .we_i   (fanout_we[bank]),
          .waddr_i(fanout_waddr[bank]),
          .wdata_i(fanout_wcode),
          .re_i   (fanout_re[bank]),
          .raddr_i(fanout_raddr[bank]),
          .rdata_o(fanout_rcode[bank])
      );
    end
  end else begin : g_no_mcast
    // Multicast inputs stay low in a build without multicast
    logic unused_mcast;

    assign unused_mcast = ^{alloc_mcast_i, alloc_dest_i, release_mcast_i, row_mcast_i,
                            pop_mcast_i, pop_last_i, pop_mcast, mcast_linked, link_next,
                            link_mcast, row_write_next, row_bank_next, row_addr_next,
                            row_index_next_i};
    assign refill_link_read = '0;
    assign refill_link_used = '0;
    assign mcast_window_o = '0;
    assign check_corrected[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_uncorrectable[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_addr[2*NUM_BANKS+:NUM_BANKS] = '0;
    assign check_syndrome[2*NUM_BANKS+:NUM_BANKS] = '0;

    `EMB_ASSERT(a_no_mcast, !alloc_req_i || !alloc_mcast_i)
  end

  if (NUM_PORTS < MAX_PORTS) begin : g_dest_unused
    // Destination bits beyond the built ports are always zero
    logic unused_dest;

    assign unused_dest = ^alloc_dest_i[MAX_PORTS-1:NUM_PORTS];
  end

  // Queue memory report and flush sequence
  emb_voq_flush #(
      .ECC_EN(ECC_EN)
  ) u_flush (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .check_corrected_i    (check_corrected),
      .check_uncorrectable_i(check_uncorrectable),
      .check_addr_i         (check_addr),
      .check_syndrome_i     (check_syndrome),
      .queue_report_o       (queue_report_o),
      .flush_o              (flush_o),
      .flush_start_o        (flush_start_o),
      .flush_reset_o        (flush_reset),
      .flush_next_o         (flush_next)
  );

  // Cells held at the reset are counted as flush drops
  assign flush_count_o = '{valid: flush_reset, count: occ};

  // The upper slot bits are not used here
  logic unused_slot;
  assign unused_slot = ^slot_i[SLOT_W-1:AGE_W];

  // Timing contract
  `EMB_ASSERT(a_row_even_cycle, row_valid_i |-> !phase_i[0])
  `EMB_ASSERT(a_read_odd_cycle, (rd_valid_i != '0) |-> phase_i[0])
  `EMB_ASSERT(a_pop_phase, pop_valid_i |-> phase_i == PHASE_W'(1'b1))
  `EMB_ASSERT(a_pop_count, pop_valid_i |-> (pop_count_i == 2'd1) || (pop_count_i == 2'd2))
  `EMB_ASSERT(a_alloc_output, alloc_req_i |-> 32'(alloc_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_release_output, release_i |-> 32'(release_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_row_output, (row_valid_i && row_last_i) |-> 32'(row_output_i) < NUM_PORTS)
  `EMB_ASSERT(a_pop_output, pop_valid_i |-> 32'(pop_output_i) < NUM_PORTS)

  // Flush handshakes. A release in D belongs to a cell that ended before D,
  // and rows of such a cell are written by D+1.
  `EMB_ASSERT(a_flush_no_alloc, alloc_req_i |-> !flush_o)
  `EMB_ASSERT(a_flush_no_enq, enq_o.valid |-> !flush_o)
  `EMB_ASSERT(a_flush_no_stamp, head_stamp_o.valid |-> !flush_o)
  `EMB_ASSERT(a_flush_release_first, release_i |-> !flush_o || flush_start_o)
  `EMB_ASSERT(a_flush_rows_early, row_valid_i |-> !flush_o || flush_start_o || $past(flush_start_o))
  `EMB_ASSERT(a_flush_no_late_read, (rd_valid_i != '0) |-> !flush_reset)
  `EMB_ASSERT(a_flush_count_once, flush_count_o.valid |=> !flush_o)

`ifndef SYNTHESIS
  // Cell reads in progress, from row 0 to row 3
  logic [NUM_BANKS-1:0] reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (rd_valid_i[bank]) begin
          reading_q[bank] <= (rd_index_i[bank] != ROW_IDX_W'(ROWS_PER_CELL - 1));
        end
      end
    end
  end

  // The flush counts the cells held only once every started read has ended
  `EMB_ASSERT(a_flush_count_after_reads, flush_count_o.valid |-> (reading_q == '0))
`endif

endmodule
