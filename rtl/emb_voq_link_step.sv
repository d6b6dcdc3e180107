// VOQ link step

`include "emb_assert.svh"

module emb_voq_link_step
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned OUTPUT_W = $clog2(NUM_PORTS),
    localparam int unsigned CELL_W = $clog2(VOQ_CELLS / 2),
    localparam int unsigned LINK_W = CELL_W + AGE_W,
    localparam int unsigned LINK_CODE_W = ecc_code_width(LINK_W, ECC_EN)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [AGE_W-1:0] stamp_i,

    // Last row and its sublist
    input logic               row_valid_i,
    input logic               row_last_i,
    input logic               row_bank_i,
    input logic [ CELL_W-1:0] row_addr_i,
    input logic               row_mcast_i,
    input logic [ PORT_W-1:0] row_output_i,
    input logic [CLASS_W-1:0] row_cls_i,
    input logic               row_to_head_i,
    input logic [ CELL_W-1:0] row_tail_i,

    // Input flush
    input logic flush_i,
    input logic flush_next_i,
    input logic flush_reset_i,

    // Link of the cell, the link memory's write port and the enqueue notice
    output logic                          link_apply_o,
    output logic                          link_mcast_o,
    output logic                          link_bank_o,
    output logic        [     CELL_W-1:0] link_addr_o,
    output logic        [   OUTPUT_W-1:0] link_output_o,
    output logic        [    CLASS_W-1:0] link_cls_o,
    output logic                          link_to_head_o,
    output logic        [     CELL_W-1:0] link_tail_o,
    output logic        [  NUM_BANKS-1:0] link_we_o,
    output logic        [LINK_CODE_W-1:0] link_wcode_o,
    output enq_notice_t                   enq_o
);

  logic                   last_row;
  logic                   link_valid_q;
  logic                   link_mcast_q;
  logic                   link_bank_q;
  logic [     CELL_W-1:0] link_addr_q;
  logic [     PORT_W-1:0] link_output_q;
  logic [    CLASS_W-1:0] link_cls_q;
  logic                   link_to_head_q;
  logic [     CELL_W-1:0] link_tail_q;
  logic [  NUM_BANKS-1:0] link_we_q;
  logic [LINK_CODE_W-1:0] link_wcode_next;
  logic [LINK_CODE_W-1:0] link_wcode_q;

  // Encode the link entry at the last row. Its stamp is the slot of the row
  // write, which is the slot of the link cycle, because rows are written in
  // even cycles.
  emb_secded_enc #(
      .DATA_W(LINK_W),
      .ECC_EN(ECC_EN)
  ) u_link_enc (
      .data_i({row_addr_i, stamp_i}),
      .code_o(link_wcode_next)
  );

  // Register the last row for linking. The sublist test and the tail are taken
  // here, a cycle ahead, to keep the queue select off the link memory's write
  // enable, which is registered with them.
  assign last_row = row_valid_i && row_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_mcast_q <= 1'b0;
      link_bank_q <= 1'b0;
      link_addr_q <= '0;
      link_output_q <= '0;
      link_cls_q <= '0;
      link_to_head_q <= 1'b0;
      link_tail_q <= '0;
      link_we_q <= '0;
    end else begin
      link_valid_q <= last_row && !flush_reset_i;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        link_we_q[bank] <= last_row && !flush_reset_i && !flush_next_i &&
            (row_bank_i == 1'(bank)) && !row_to_head_i;
      end
      if (last_row) begin
        link_mcast_q <= MCAST_EN && row_mcast_i;
        link_bank_q <= row_bank_i;
        link_addr_q <= row_addr_i;
        link_output_q <= (MCAST_EN && row_mcast_i) ? '0 : row_output_i;
        link_cls_q <= row_cls_i;
        link_to_head_q <= row_to_head_i;
        link_tail_q <= row_tail_i;
      end
    end
  end

  // Keep the code register apart from the link stage. Its data bits hold what
  // link_addr_q holds, and merged with it they would drive the link memories
  // through the fan-out of the queue descriptors.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (last_row) begin
      link_wcode_q <= link_wcode_next;
    end
  end

  // A cell that would link in a flush is left out, because the flush resets its queue
  assign link_apply_o = link_valid_q && !flush_i;
  assign link_mcast_o = link_mcast_q;
  assign link_bank_o = link_bank_q;
  assign link_addr_o = link_addr_q;
  assign link_output_o = link_output_q[OUTPUT_W-1:0];
  assign link_cls_o = link_cls_q;
  assign link_to_head_o = link_to_head_q;
  assign link_tail_o = link_tail_q;
  assign link_we_o = link_we_q;
  assign link_wcode_o = link_wcode_q;

  assign enq_o = '{
          valid: link_apply_o,
          mcast: link_mcast_q,
          output_port: link_output_q,
          cls: link_cls_q,
          bank: link_bank_q
      };

`ifndef SYNTHESIS
  // Check the write port against the link of this cycle, whose entry is the
  // cell with the slot of its enqueue notice
  logic [LINK_CODE_W-1:0] link_wcode;

  emb_secded_enc #(
      .DATA_W(LINK_W),
      .ECC_EN(ECC_EN)
  ) u_check_link_enc (
      .data_i({link_addr_q, stamp_i}),
      .code_o(link_wcode)
  );

  `EMB_ASSERT(
      a_link_we_ahead,
      link_we_q == ({NUM_BANKS{link_apply_o && !link_to_head_q}} & NUM_BANKS'(1 << link_bank_q)))
  `EMB_ASSERT(a_link_code_ahead, (link_we_q != '0) |-> link_wcode_q == link_wcode)
`endif

endmodule
