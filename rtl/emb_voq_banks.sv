// VOQ cell banks and free lists

`include "emb_assert.svh"

module emb_voq_banks
  import emb_pkg::*;
#(
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned BANK_CELLS = VOQ_CELLS / 2,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned FREE_W = $clog2(BANK_CELLS + 1),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN),
    localparam int unsigned FREE_CHECK_W = secded_check_bits(CELL_W)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and release
    output logic [NUM_BANKS-1:0][FREE_W-1:0] free_count_o,
    input  logic                             alloc_take_i,
    input  logic                             alloc_bank_i,
    output logic [   CELL_W-1:0]             alloc_addr_o,
    input  logic                             release_i,
    input  logic                             release_bank_i,
    input  logic [   CELL_W-1:0]             release_addr_i,

    // Row writes of this cycle
    input logic                 row_valid_i,
    input logic                 row_bank_i,
    input logic [   CELL_W-1:0] row_addr_i,
    input logic [ROW_IDX_W-1:0] row_index_i,

    // Row writes of the next cycle and the next state of the row
    input  logic                 row_valid_next_i,
    input  logic                 row_alloc_next_i,
    input  logic [ROW_IDX_W-1:0] row_index_next_i,
    input  logic                 row_load_i,
    input  logic [    ROW_W-1:0] row_data_next_i,
    output logic                 row_write_next_o,
    output logic                 row_bank_next_o,
    output logic [   CELL_W-1:0] row_addr_next_o,

    // Row reads, and the cells they free
    input  logic [NUM_BANKS-1:0]                 rd_valid_i,
    input  logic [NUM_BANKS-1:0]                 rd_valid_next_i,
    input  logic [NUM_BANKS-1:0][    CELL_W-1:0] rd_addr_i,
    input  logic [NUM_BANKS-1:0][ ROW_IDX_W-1:0] rd_index_i,
    input  logic [NUM_BANKS-1:0]                 rd_last_i,
    output logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data_o,
    output logic [NUM_BANKS-1:0]                 read_free_o,

    // Back to the reset state at the end of the cycle
    input logic flush_reset_i,

    // Free list checks
    output logic [NUM_BANKS-1:0]                   check_corrected_o,
    output logic [NUM_BANKS-1:0]                   check_uncorrectable_o,
    output logic [NUM_BANKS-1:0][      CELL_W-1:0] check_addr_o,
    output logic [NUM_BANKS-1:0][FREE_CHECK_W-1:0] check_syndrome_o
);

  localparam int unsigned BANK_WORDS = BANK_CELLS * ROWS_PER_CELL;
  localparam int unsigned WORD_W = CELL_W + ROW_IDX_W;

  logic [ NUM_BANKS-1:0]             row_we;
  logic [ NUM_BANKS-1:0]             bank_take;
  logic [ NUM_BANKS-1:0]             bank_release;
  logic [ NUM_BANKS-1:0][CELL_W-1:0] offer_addr;
  logic                              row_write_next;
  logic                              row_bank_next;
  logic [    CELL_W-1:0]             row_addr_next;
  logic [ROW_CODE_W-1:0]             row_code_next;
  logic [ROW_CODE_W-1:0]             row_code_q;

  // Take the offered cell of the chosen bank
  assign alloc_addr_o = offer_addr[alloc_bank_i];

  // Rows of the next cycle. A row that waits for this cycle's allocation goes to
  // the allocated cell, which the ingress port's cell register takes at the same edge.
  assign row_write_next = row_valid_next_i || (row_alloc_next_i && alloc_take_i);
  assign row_bank_next = alloc_take_i ? alloc_bank_i : row_bank_i;
  assign row_addr_next = alloc_take_i ? alloc_addr_o : row_addr_i;
  assign row_write_next_o = row_write_next;
  assign row_bank_next_o = row_bank_next;
  assign row_addr_next_o = row_addr_next;

  // Encode the row on its way into the register in front of the banks
  emb_secded_enc #(
      .DATA_W(ROW_W),
      .ECC_EN(ECC_EN)
  ) u_row_enc (
      .data_i(row_data_next_i),
      .code_o(row_code_next)
  );

  always_ff @(posedge clk_i) begin
    if (row_load_i) begin
      row_code_q <= row_code_next;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam bit BANK_SEL = (bank != 0);

    assign row_we[bank] = row_valid_i && (row_bank_i == BANK_SEL);
    assign bank_take[bank] = alloc_take_i && (alloc_bank_i == BANK_SEL);
    assign bank_release[bank] = release_i && (release_bank_i == BANK_SEL);
    assign read_free_o[bank] = rd_valid_i[bank] && rd_last_i[bank];

    // Drive every bank pin from a register loaded a cycle ahead. A read's cell
    // and row are the dequeue sequencer's registers, which change only after odd
    // cycles, so in the even cycle before a read they already hold its word.
    logic              bank_we_next;
    logic              bank_en_q;
    logic              bank_we_q;
    logic [WORD_W-1:0] bank_addr_q;

    assign bank_we_next = row_write_next && (row_bank_next == BANK_SEL);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_en_q <= 1'b0;
        bank_we_q <= 1'b0;
      end else begin
        bank_en_q <= bank_we_next || rd_valid_next_i[bank];
        bank_we_q <= bank_we_next;
      end
    end

    always_ff @(posedge clk_i) begin
      bank_addr_q <= bank_we_next ? {row_addr_next, row_index_next_i} :
          {rd_addr_i[bank], rd_index_i[bank]};
    end

    emb_sram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(ROW_CODE_W)
    ) u_cells (
        .clk_i  (clk_i),
        .en_i   (bank_en_q),
        .we_i   (bank_we_q),
        .addr_i (bank_addr_q),
        .wdata_i(row_code_q),
        .rdata_o(rd_data_o[bank])
    );

    // The bank pins are what the row and the read of this cycle ask for
    `EMB_ASSERT(a_bank_en_ahead, bank_en_q == (row_we[bank] || rd_valid_i[bank]))
    `EMB_ASSERT(a_bank_we_ahead, bank_we_q == row_we[bank])
    `EMB_ASSERT(a_bank_addr_ahead,
                bank_en_q |-> bank_addr_q == (row_we[bank] ? {row_addr_i, row_index_i} :
                                              {rd_addr_i[bank], rd_index_i[bank]}))

    emb_voq_free_list #(
        .BANK_CELLS(BANK_CELLS),
        .ECC_EN    (ECC_EN)
    ) u_free (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .free_count_o         (free_count_o[bank]),
        .offer_addr_o         (offer_addr[bank]),
        .take_i               (bank_take[bank]),
        .release_i            (bank_release[bank]),
        .release_addr_i       (release_addr_i),
        .read_free_i          (read_free_o[bank]),
        .read_free_addr_i     (rd_addr_i[bank]),
        .flush_reset_i        (flush_reset_i),
        .check_corrected_o    (check_corrected_o[bank]),
        .check_uncorrectable_o(check_uncorrectable_o[bank]),
        .check_addr_o         (check_addr_o[bank]),
        .check_syndrome_o     (check_syndrome_o[bank])
    );

    `EMB_ASSERT(a_bank_one_access, !(row_we[bank] && rd_valid_i[bank]))
  end

`ifndef SYNTHESIS
  // Check the code register against the row that the banks take. The row is
  // kept here as the ingress port's row register held it.
  logic [ROW_W-1:0] row_data_q;
  logic [ROW_CODE_W-1:0] row_code;

  always_ff @(posedge clk_i) begin
    if (row_load_i) begin
      row_data_q <= row_data_next_i;
    end
  end

  emb_secded_enc #(
      .DATA_W(ROW_W),
      .ECC_EN(ECC_EN)
  ) u_check_row_enc (
      .data_i(row_data_q),
      .code_o(row_code)
  );

  `EMB_ASSERT(a_row_code_ahead, (row_we != '0) |-> row_code_q == row_code)

  // Cell ownership, simulation only
  logic [NUM_BANKS-1:0][BANK_CELLS-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (flush_reset_i) begin
      owned_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_release[bank]) begin
          owned_q[bank][release_addr_i] <= 1'b0;
        end
        if (read_free_o[bank]) begin
          owned_q[bank][rd_addr_i[bank]] <= 1'b0;
        end
        if (bank_take[bank]) begin
          owned_q[bank][alloc_addr_o] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    `EMB_ASSERT(a_no_double_alloc, bank_take[bank] |-> !owned_q[bank][alloc_addr_o])
    `EMB_ASSERT(a_release_owned, bank_release[bank] |-> owned_q[bank][release_addr_i])
    `EMB_ASSERT(a_read_owned, rd_valid_i[bank] |-> owned_q[bank][rd_addr_i[bank]])
    `EMB_ASSERT(a_row_owned, row_we[bank] |-> owned_q[bank][row_addr_i])
    `EMB_ASSERT(a_one_free_per_cell,
                !(bank_release[bank] && read_free_o[bank] && (release_addr_i == rd_addr_i[bank])))
  end
`endif

endmodule
