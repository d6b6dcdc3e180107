// Dequeue sequencer against a mutated copy, from reset
module emb_dequeue_equiv
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned VOQ_CELLS = 64,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned CELL_W = $clog2(VOQ_CELLS / 2),
    localparam int unsigned ROW_CODE_W = ecc_code_width(ROW_W, ECC_EN)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PHASE_W-1:0] phase_i,
    input logic xfer_valid_i,
    input xfer_t xfer_i,
    input mcast_xfer_t mcast_xfer_i,
    input logic flush_i,
    input logic [NUM_BANKS-1:0][CELL_W-1:0] pop_addr_i,
    input logic [NUM_BANKS-1:0][ROW_CODE_W-1:0] rd_data_i
);
  typedef struct packed {
    credit_cancel_t [NUM_BANKS-1:0] cancel;
    logic pop_valid;
    logic pop_mcast;
    logic pop_last;
    logic [PORT_W-1:0] pop_output;
    logic [CLASS_W-1:0] pop_cls;
    logic [1:0] pop_count;
    logic pop_head_bank;
    logic [NUM_BANKS-1:0] rd_valid;
    logic [NUM_BANKS-1:0] rd_valid_next;
    logic [NUM_BANKS-1:0][CELL_W-1:0] rd_addr;
    logic [NUM_BANKS-1:0][ROW_IDX_W-1:0] rd_index;
    logic [NUM_BANKS-1:0] rd_last;
    logic [NUM_BANKS-1:0][CLASS_W-1:0] rd_cls;
    ecc_report_t data_report;
    plane_beat_t [NUM_PLANES-1:0] plane;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  emb_dequeue_seq #(.NUM_PORTS(NUM_PORTS), .VOQ_CELLS(VOQ_CELLS), .ECC_EN(ECC_EN)) u_gold (
      .clk_i, .rst_ni, .phase_i, .xfer_valid_i, .xfer_i, .mcast_xfer_i, .flush_i,
      .cancel_o(gold.cancel), .pop_valid_o(gold.pop_valid), .pop_mcast_o(gold.pop_mcast),
      .pop_last_o(gold.pop_last), .pop_output_o(gold.pop_output), .pop_cls_o(gold.pop_cls),
      .pop_count_o(gold.pop_count), .pop_head_bank_o(gold.pop_head_bank), .pop_addr_i,
      .rd_valid_o(gold.rd_valid), .rd_valid_next_o(gold.rd_valid_next),
      .rd_addr_o(gold.rd_addr), .rd_index_o(gold.rd_index), .rd_last_o(gold.rd_last), .rd_cls_o(gold.rd_cls), .rd_data_i,
      .data_report_o(gold.data_report), .plane_o(gold.plane));

  emb_dequeue_seq_gate #(.NUM_PORTS(NUM_PORTS), .VOQ_CELLS(VOQ_CELLS), .ECC_EN(ECC_EN)) u_gate (
      .clk_i, .rst_ni, .phase_i, .xfer_valid_i, .xfer_i, .mcast_xfer_i, .flush_i,
      .cancel_o(gate.cancel), .pop_valid_o(gate.pop_valid), .pop_mcast_o(gate.pop_mcast),
      .pop_last_o(gate.pop_last), .pop_output_o(gate.pop_output), .pop_cls_o(gate.pop_cls),
      .pop_count_o(gate.pop_count), .pop_head_bank_o(gate.pop_head_bank), .pop_addr_i,
      .rd_valid_o(gate.rd_valid), .rd_valid_next_o(gate.rd_valid_next),
      .rd_addr_o(gate.rd_addr), .rd_index_o(gate.rd_index), .rd_last_o(gate.rd_last), .rd_cls_o(gate.rd_cls), .rd_data_i,
      .data_report_o(gate.data_report), .plane_o(gate.plane));

  // Start in reset, then compare every output in every cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) assert (gold == gate);
  end
endmodule
