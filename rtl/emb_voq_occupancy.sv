// VOQ admission, class occupancy and pause

`include "emb_assert.svh"

module emb_voq_occupancy
  import emb_pkg::*;
#(
    parameter int unsigned VOQ_CELLS = 1024,
    localparam int unsigned FREE_W = $clog2(VOQ_CELLS / 2 + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Admission to the chosen bank
    input  logic                             alloc_req_i,
    input  logic [  CLASS_W-1:0]             alloc_cls_i,
    input  logic                             alloc_bank_i,
    input  logic [NUM_BANKS-1:0][FREE_W-1:0] free_count_i,
    input  logic                             flush_i,
    output logic                             alloc_ok_o,
    output logic                             alloc_take_o,

    // Cells leaving: a release after a drop and the read that frees a cell
    input logic                              release_i,
    input logic [  CLASS_W-1:0]              release_cls_i,
    input logic [NUM_BANKS-1:0]              read_free_i,
    input logic [NUM_BANKS-1:0][CLASS_W-1:0] rd_cls_i,

    // Back to the reset state at the end of the cycle, except the pause
    input logic flush_reset_i,

    output logic [NUM_CLASSES-1:0]            ingress_xoff_o,
    output logic [NUM_CLASSES-1:0][OCC_W-1:0] occ_o
);

  localparam int unsigned FREE_SUM_W = $clog2(VOQ_CELLS + 1);
  localparam int unsigned LIMIT_W = FREE_SUM_W + 3;

  logic [ FREE_SUM_W-1:0]            free_total;
  logic [    LIMIT_W-1:0]            admit_limit;
  logic [NUM_CLASSES-1:0][OCC_W-1:0] occ_q;
  logic [NUM_CLASSES-1:0][OCC_W-1:0] occ_d;
  logic [NUM_CLASSES-1:0]            occ_fault;
  logic [NUM_CLASSES-1:0]            xoff_q;
  logic [NUM_CLASSES-1:0]            xoff_d;

  // Admit a class below its share of the free cells, into a bank with a free cell
  assign free_total = FREE_SUM_W'(free_count_i[0]) + FREE_SUM_W'(free_count_i[1]);
  assign admit_limit = {free_total, 3'b000} >> cfg_i.admit_shift[alloc_cls_i];

  assign alloc_ok_o = (LIMIT_W'(occ_q[alloc_cls_i]) < admit_limit) &&
      (free_count_i[alloc_bank_i] != '0) && !flush_i;
  assign alloc_take_o = alloc_req_i && alloc_ok_o;

  // Class occupancy and pause
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      logic added;
      logic [1:0] removed;

      added = alloc_take_o && (alloc_cls_i == CLASS_W'(cls));
      removed = 2'(release_i && (release_cls_i == CLASS_W'(cls))) +
          2'(read_free_i[0] && (rd_cls_i[0] == CLASS_W'(cls))) +
          2'(read_free_i[1] && (rd_cls_i[1] == CLASS_W'(cls)));
      occ_d[cls] = occ_q[cls] + OCC_W'(added) - OCC_W'(removed);
      occ_fault[cls] = (32'(occ_q[cls]) + 32'(added) < 32'(removed));

      if (occ_q[cls] >= cfg_i.xoff_level) begin
        xoff_d[cls] = 1'b1;
      end else if (occ_q[cls] < cfg_i.xon_level) begin
        xoff_d[cls] = 1'b0;
      end else begin
        xoff_d[cls] = xoff_q[cls];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q  <= '0;
      xoff_q <= '0;
    end else begin
      occ_q  <= flush_reset_i ? '0 : occ_d;
      xoff_q <= xoff_d;
    end
  end

  assign ingress_xoff_o = xoff_q;
  assign occ_o = occ_q;

  // Scheduling fields of the configuration are not used here
  logic unused_cfg;
  assign unused_cfg = ^{
          cfg_i.thresh_count,
          cfg_i.thresh,
          cfg_i.band_cap,
          cfg_i.total_cap,
          cfg_i.credit_reserve,
          cfg_i.age_limit,
          cfg_i.strict,
          cfg_i.quantum,
          cfg_i.plane_fence,
          cfg_i.weight,
          cfg_i.wait_thresh
      };

  `EMB_ASSERT(a_occ_no_underflow, occ_fault == '0)

endmodule
