// VOQ multicast window

`include "emb_assert.svh"

module emb_voq_mcast_window
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned CELL_W = $clog2(VOQ_CELLS / 2),
    localparam int unsigned LINKED_W = $clog2(VOQ_CELLS + 1),
    localparam int unsigned FANOUT_CODE_W = ecc_code_width(NUM_PORTS, ECC_EN),
    localparam int unsigned CHECK_W = secded_check_bits(NUM_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic odd_cycle_i,

    // Multicast allocation, last row of this cycle and of the next, and link
    input logic                 alloc_i,
    input logic                 alloc_bank_i,
    input logic [   CELL_W-1:0] alloc_addr_i,
    input logic [MAX_PORTS-1:0] alloc_dest_i,
    input logic                 last_row_i,
    input logic                 last_row_bank_i,
    input logic [   CELL_W-1:0] last_row_addr_i,
    input logic                 last_row_next_i,
    input logic                 last_row_next_bank_i,
    input logic [   CELL_W-1:0] last_row_next_addr_i,
    input logic                 link_i,
    input logic                 link_bank_i,
    input logic [  CLASS_W-1:0] link_cls_i,

    // Multicast pop and the linked count of each multicast queue
    input logic                                 pop_i,
    input logic                                 pop_last_i,
    input logic [    CLASS_W-1:0]               pop_cls_i,
    input logic [            1:0]               pop_count_i,
    input logic                                 pop_head_bank_i,
    input logic [NUM_CLASSES-1:0][LINKED_W-1:0] linked_i,

    // Link memory read port, shared with the unicast pop
    output logic [NUM_BANKS-1:0]             refill_link_read_o,
    output logic [NUM_BANKS-1:0]             refill_link_used_o,
    input  logic [NUM_BANKS-1:0][CELL_W-1:0] link_next_i,

    // Fanout RAMs
    output logic [    NUM_BANKS-1:0]                    fanout_we_o,
    output logic [    NUM_BANKS-1:0][       CELL_W-1:0] fanout_waddr_o,
    output logic [FANOUT_CODE_W-1:0]                    fanout_wcode_o,
    output logic [    NUM_BANKS-1:0]                    fanout_re_o,
    output logic [    NUM_BANKS-1:0][       CELL_W-1:0] fanout_raddr_o,
    input  logic [    NUM_BANKS-1:0][FANOUT_CODE_W-1:0] fanout_rcode_i,

    // Back to the reset state at the end of the cycle
    input logic flush_reset_i,

    // Window and the fanout checks of this cycle
    output mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] window_o,
    output logic        [  NUM_BANKS-1:0]                   check_corrected_o,
    output logic        [  NUM_BANKS-1:0]                   check_uncorrectable_o,
    output logic        [  NUM_BANKS-1:0][      CELL_W-1:0] check_addr_o,
    output logic        [  NUM_BANKS-1:0][     CHECK_W-1:0] check_syndrome_o
);

  localparam logic [LINKED_W-1:0] WINDOW_CELLS = LINKED_W'(MCAST_WINDOW);
  localparam int unsigned LAST_ENTRY = MCAST_WINDOW - 1;
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((64'd1 << NUM_PORTS) - 64'd1);

  mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] window_q;
  mcast_cell_t [NUM_CLASSES-1:0][MCAST_WINDOW-1:0] window_d;
  logic [NUM_BANKS-1:0] fanout_we;
  logic [NUM_BANKS-1:0] fanout_we_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_waddr_q;
  logic [FANOUT_CODE_W-1:0] fanout_wcode;
  logic [FANOUT_CODE_W-1:0] fanout_wcode_q;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] fanout_rdata;
  logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_raddr_q;
  logic [NUM_BANKS-1:0] fanout_link_used;
  logic [NUM_BANKS-1:0] fanout_used;
  logic [LINKED_W-1:0] pop_linked;
  logic refill_start;

  // Refill pipeline, one pop per slot
  logic refill_link_q;
  logic refill_read_q;
  logic refill_fill_q;
  logic refill_bank_q;
  logic [CLASS_W-1:0] refill_cls_q;
  logic [CELL_W-1:0] refill_addr_q;

  // Refill entry 2 with the fourth cell when the head leaves. It is the
  // second cell of the other sublist, so its address is the link entry of
  // that sublist's head. The unicast pop never uses that read port in a
  // multicast slot, and the fanout read waits for an odd cycle because the
  // even ones belong to linking cells.
  assign pop_linked   = linked_i[pop_cls_i];
  assign refill_start = pop_i && pop_last_i && (pop_linked > WINDOW_CELLS);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam bit BANK_SEL = (bank != 0);

    assign refill_link_read_o[bank] = refill_start && (pop_head_bank_i != BANK_SEL);

    // Write the bitmap in the cycle after allocation
    assign fanout_we[bank] = alloc_i && (alloc_bank_i == BANK_SEL);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fanout_raddr_q[bank] <= '0;
      end else if (fanout_re_o[bank]) begin
        fanout_raddr_q[bank] <= fanout_raddr_o[bank];
      end
    end

    assign refill_link_used_o[bank] = refill_link_q && (refill_bank_q == BANK_SEL);

    // Check the bitmap of a cell that enters the window or refills it
    assign fanout_used[bank] = fanout_link_used[bank] ||
        (refill_fill_q && (refill_bank_q == BANK_SEL));
    assign check_addr_o[bank] = fanout_raddr_q[bank];

    logic corrected;
    logic uncorrectable;

    emb_secded_dec #(
        .DATA_W(NUM_PORTS),
        .ECC_EN(ECC_EN)
    ) u_dec (
        .code_i         (fanout_rcode_i[bank]),
        .data_o         (fanout_rdata[bank]),
        .syndrome_o     (check_syndrome_o[bank]),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    assign check_corrected_o[bank] = fanout_used[bank] && corrected;
    assign check_uncorrectable_o[bank] = fanout_used[bank] && uncorrectable;
  end

  emb_secded_enc #(
      .DATA_W(NUM_PORTS),
      .ECC_EN(ECC_EN)
  ) u_enc (
      .data_i(alloc_dest_i[NUM_PORTS-1:0]),
      .code_o(fanout_wcode)
  );

  // Keep the write off the admission path. The bitmap is first read at the cell's last row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fanout_we_q <= '0;
    end else if (flush_reset_i) begin
      fanout_we_q <= '0;
    end else begin
      fanout_we_q <= fanout_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fanout_we != '0) begin
      fanout_wcode_q <= fanout_wcode;
    end
  end

  // Keep one address register per bank. Each drives the lane mask of its own
  // macros, and a shared one loads twice as many macro pins.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_write_address
    always_ff @(posedge clk_i) begin
      if (fanout_we[bank]) begin
        fanout_waddr_q[bank] <= alloc_addr_i;
      end
    end
  end

  assign fanout_we_o = fanout_we_q;
  assign fanout_waddr_o = fanout_waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_link_q <= 1'b0;
      refill_read_q <= 1'b0;
      refill_fill_q <= 1'b0;
      refill_bank_q <= 1'b0;
      refill_cls_q  <= '0;
      refill_addr_q <= '0;
    end else if (flush_reset_i) begin
      refill_link_q <= 1'b0;
      refill_read_q <= 1'b0;
      refill_fill_q <= 1'b0;
    end else begin
      refill_link_q <= refill_start;
      refill_read_q <= refill_link_q;
      refill_fill_q <= refill_read_q;
      if (refill_start) begin
        refill_bank_q <= !pop_head_bank_i;
        refill_cls_q  <= pop_cls_i;
      end
      if (refill_link_q) begin
        refill_addr_q <= link_next_i[refill_bank_q];
      end
    end
  end

  // Shift out a leaving head, then place a linking cell among the oldest
  // three. The fanout read of the linking cell was made with its last row.
  always_comb begin
    window_d = window_q;
    fanout_link_used = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      logic [LINKED_W-1:0] remaining;

      remaining = linked_i[cls];
      if (pop_i && pop_last_i && (pop_cls_i == CLASS_W'(cls))) begin
        for (int unsigned entry = 0; entry < LAST_ENTRY; entry++) begin
          window_d[cls][entry] = window_q[cls][entry+1];
        end
        window_d[cls][LAST_ENTRY] = '0;
        remaining = remaining - 1'b1;
      end
      for (int unsigned entry = 0; entry < MCAST_WINDOW; entry++) begin
        if (link_i && (link_cls_i == CLASS_W'(cls)) && (remaining == LINKED_W'(entry))) begin
          fanout_link_used[link_bank_i] = 1'b1;
          window_d[cls][entry] = '{
              valid: 1'b1,
              bank: link_bank_i,
              dest: MAX_PORTS'(fanout_rdata[link_bank_i])
          };
        end
      end
      if (refill_fill_q && (refill_cls_q == CLASS_W'(cls))) begin
        window_d[cls][LAST_ENTRY] = '{
            valid: 1'b1,
            bank: refill_bank_q,
            dest: MAX_PORTS'(fanout_rdata[refill_bank_q])
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (flush_reset_i) begin
      window_q <= '0;
    end else begin
      window_q <= window_d;
    end
  end

  assign window_o = window_q;

  // Register the fanout read port from the last row and the refill of the next cycle
  logic refill_read_next;
  logic refill_bank_next;
  logic [CELL_W-1:0] refill_addr_next;
  logic [NUM_BANKS-1:0] fanout_re_next;
  logic [NUM_BANKS-1:0] fanout_re_q;
  logic [NUM_BANKS-1:0][CELL_W-1:0] fanout_read_addr_q;

  assign refill_read_next = refill_link_q && !flush_reset_i;
  assign refill_bank_next = (refill_start && !flush_reset_i) ? !pop_head_bank_i : refill_bank_q;
  assign refill_addr_next = (refill_link_q && !flush_reset_i) ? link_next_i[refill_bank_q] :
      refill_addr_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_port
    localparam bit BANK_SEL = (bank != 0);

    assign fanout_re_next[bank] = (last_row_next_i && (last_row_next_bank_i == BANK_SEL)) ||
        (refill_read_next && (refill_bank_next == BANK_SEL));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fanout_re_q[bank] <= 1'b0;
      end else begin
        fanout_re_q[bank] <= fanout_re_next[bank];
      end
    end

    // Load each bank's address only for its own reads, so that the two
    // registers stay apart, one beside each bank's macros
    always_ff @(posedge clk_i) begin
      if (fanout_re_next[bank]) begin
        fanout_read_addr_q[bank] <= refill_read_next ? refill_addr_next : last_row_next_addr_i;
      end
    end

    // The read port holds what the last row and the refill of this cycle ask for
    `EMB_ASSERT(a_fanout_re_ahead,
                fanout_re_q[bank] == ((last_row_i && (last_row_bank_i == BANK_SEL)) ||
                                      (refill_read_q && (refill_bank_q == BANK_SEL))))
    `EMB_ASSERT(a_fanout_raddr_ahead,
                fanout_re_q[bank] |->
                fanout_read_addr_q[bank] == (refill_read_q ? refill_addr_q : last_row_addr_i))
  end

  assign fanout_re_o = fanout_re_q;
  assign fanout_raddr_o = fanout_read_addr_q;
  assign fanout_wcode_o = fanout_wcode_q;

  // Multicast pops and the window
  `EMB_ASSERT(a_mcast_pop_has_cell, pop_i |-> pop_linked != '0)
  `EMB_ASSERT(
      a_mcast_pop_window_head,
      pop_i |-> window_q[pop_cls_i][0].valid && (window_q[pop_cls_i][0].bank == pop_head_bank_i))
  `EMB_ASSERT(a_mcast_pop_single, pop_i |-> pop_count_i == 2'd1)
  `EMB_ASSERT(a_mcast_one_refill, pop_i |-> !refill_link_q && !refill_read_q && !refill_fill_q)
  `EMB_ASSERT(a_mcast_refill_odd, refill_read_q |-> odd_cycle_i)
  `EMB_ASSERT(a_mcast_dest_known,
              alloc_i |-> (alloc_dest_i != '0) && ((alloc_dest_i & ~PORT_MASK) == '0))

`ifndef SYNTHESIS
  // The write data is the code of the bitmap registered with the write, as the
  // encoder behind the bitmap register gave it
  logic [NUM_PORTS-1:0] fanout_wdata_q;
  logic [FANOUT_CODE_W-1:0] fanout_wdata_code;

  always_ff @(posedge clk_i) begin
    if (fanout_we != '0) begin
      fanout_wdata_q <= alloc_dest_i[NUM_PORTS-1:0];
    end
  end

  emb_secded_enc #(
      .DATA_W(NUM_PORTS),
      .ECC_EN(ECC_EN)
  ) u_check_enc (
      .data_i(fanout_wdata_q),
      .code_o(fanout_wdata_code)
  );

  `EMB_ASSERT(a_fanout_code_ahead, (fanout_we_q != '0) |-> fanout_wcode_q == fanout_wdata_code)

  // Window holds the oldest cells, apart from entry 2 during a refill
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_check
    logic [LINKED_W-1:0] shown;
    logic refilling;

    always_comb begin
      shown = '0;
      for (int unsigned entry = 0; entry < MCAST_WINDOW; entry++) begin
        shown = shown + LINKED_W'(window_q[cls][entry].valid);
      end
    end

    assign refilling = (refill_link_q || refill_read_q || refill_fill_q) &&
        (refill_cls_q == CLASS_W'(cls));

    `EMB_ASSERT(
        a_window_count,
        refilling || (shown == ((linked_i[cls] < WINDOW_CELLS) ? linked_i[cls] : WINDOW_CELLS)))
    `EMB_ASSERT(a_window_packed, !window_q[cls][0].valid |-> !window_q[cls][1].valid)
    `EMB_ASSERT(a_window_banks,
                window_q[cls][1].valid |-> window_q[cls][1].bank != window_q[cls][0].bank)
  end
`endif

endmodule
