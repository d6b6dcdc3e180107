// Egress link and free list checks

`include "emb_assert.svh"

module emb_egress_link_check
  import emb_pkg::*;
#(
    parameter int unsigned EGRESS_CELLS = 128,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = EGRESS_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned INDEX_W = CELL_W + 1,
    localparam int unsigned LINK_CODE_W = ecc_code_width(INDEX_W, ECC_EN),
    localparam int unsigned FREE_SYNDROME_W = secded_check_bits(CELL_W)
) (
    input logic clk_i,
    input logic rst_ni,

    // Link entry of every class head, and the pop that may use one
    input  logic [NUM_CLASSES-1:0][LINK_CODE_W-1:0] head_code_i,
    output logic [NUM_CLASSES-1:0][    INDEX_W-1:0] next_head_o,
    input  logic                                    pop_link_used_i,
    input  logic [    CLASS_W-1:0]                  pop_cls_i,
    input  logic [    INDEX_W-1:0]                  pop_index_i,

    // Free list words taken this cycle
    input logic [NUM_BANKS-1:0]                      free_corrected_i,
    input logic [NUM_BANKS-1:0]                      free_uncorrectable_i,
    input logic [NUM_BANKS-1:0][         CELL_W-1:0] free_pos_i,
    input logic [NUM_BANKS-1:0][FREE_SYNDROME_W-1:0] free_syndrome_i,

    output ecc_report_t queue_report_o
);

  localparam int unsigned LINK_SYNDROME_W = secded_check_bits(INDEX_W);
  localparam int unsigned QUEUE_WORDS = 1 + NUM_BANKS;

  logic [NUM_CLASSES-1:0]                      next_corrected;
  logic [NUM_CLASSES-1:0]                      next_uncorrectable;
  logic [NUM_CLASSES-1:0][LINK_SYNDROME_W-1:0] next_syndrome;

  // Check the link entry of every class head, so the pop never waits on the
  // class choice. Only the popped entry is used and reported.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_link_check
    emb_secded_dec #(
        .DATA_W(INDEX_W),
        .ECC_EN(ECC_EN)
    ) u_link_dec (
        .code_i         (head_code_i[c]),
        .data_o         (next_head_o[c]),
        .syndrome_o     (next_syndrome[c]),
        .corrected_o    (next_corrected[c]),
        .uncorrectable_o(next_uncorrectable[c])
    );
  end

  // Gather the link and free list checks of this cycle, the link entry logged first
  logic        [QUEUE_WORDS-1:0]                     queue_corrected;
  logic        [QUEUE_WORDS-1:0]                     queue_uncorrectable;
  ecc_mem_e    [QUEUE_WORDS-1:0]                     queue_mem;
  logic        [QUEUE_WORDS-1:0]                     queue_bank;
  logic        [QUEUE_WORDS-1:0][    ECC_ADDR_W-1:0] queue_addr;
  logic        [QUEUE_WORDS-1:0][ECC_SYNDROME_W-1:0] queue_syndrome;
  ecc_report_t                                       queue_report;

  always_comb begin
    queue_corrected[0] = pop_link_used_i && next_corrected[pop_cls_i];
    queue_uncorrectable[0] = pop_link_used_i && next_uncorrectable[pop_cls_i];
    queue_mem[0] = MEM_EGRESS_LINK;
    queue_bank[0] = pop_index_i[INDEX_W-1];
    queue_addr[0] = ECC_ADDR_W'(pop_index_i[CELL_W-1:0]);
    queue_syndrome[0] = ECC_SYNDROME_W'(next_syndrome[pop_cls_i]);
    for (int b = 0; b < NUM_BANKS; b++) begin
      queue_corrected[1+b] = free_corrected_i[b];
      queue_uncorrectable[1+b] = free_uncorrectable_i[b];
      queue_mem[1+b] = MEM_EGRESS_FREE;
      queue_bank[1+b] = 1'(b);
      queue_addr[1+b] = ECC_ADDR_W'(free_pos_i[b]);
      queue_syndrome[1+b] = ECC_SYNDROME_W'(free_syndrome_i[b]);
    end
  end

  always_comb begin
    logic [ECC_COUNT_W-1:0] found;

    queue_report = '0;
    found = '0;
    for (int w = QUEUE_WORDS - 1; w >= 0; w--) begin
      queue_report.corrected = queue_report.corrected + ECC_COUNT_W'(queue_corrected[w]);
      queue_report.uncorrectable = queue_report.uncorrectable
          + ECC_COUNT_W'(queue_uncorrectable[w]);
      if (queue_corrected[w] || queue_uncorrectable[w]) begin
        found = found + 1'b1;
        queue_report.log_valid = 1'b1;
        queue_report.log_mem = queue_mem[w];
        queue_report.log_uncorrectable = queue_uncorrectable[w];
        queue_report.log_bank = queue_bank[w];
        queue_report.log_addr = queue_addr[w];
        queue_report.log_syndrome = queue_syndrome[w];
      end
    end
    queue_report.log_more = (found > ECC_COUNT_W'(1));
  end

  assign queue_report_o = queue_report;

  // Reports stay within what one cycle can find
  `EMB_ASSERT(a_queue_report_bound,
              queue_report.corrected + queue_report.uncorrectable <= ECC_COUNT_W'(QUEUE_WORDS))

endmodule
