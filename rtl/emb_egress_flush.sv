// Egress queue memory report and output flush

`include "emb_assert.svh"

module emb_egress_flush
  import emb_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Link and free list checks of this cycle, gathered by the buffer
    input ecc_report_t queue_report_i,

    output ecc_report_t queue_report_o,
    output logic        flush_o,
    output logic        flush_next_o,
    output logic        flush_start_o,
    output logic        flush_reset_o
);

  localparam int unsigned FLUSH_STEP_W = $clog2(OUTPUT_FLUSH_CYCLES);
  localparam logic [FLUSH_STEP_W-1:0] FLUSH_LAST = FLUSH_STEP_W'(OUTPUT_FLUSH_CYCLES - 1);

  ecc_report_t                    report_q;
  ecc_report_t                    report_late_q;
  logic                           flush_start_d;
  logic                           flush_start_q;
  logic        [FLUSH_STEP_W-1:0] flush_step_d;
  logic        [FLUSH_STEP_W-1:0] flush_step_q;

  // Register the checks twice, so every memory reports two cycles after its
  // read like the banks do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
      report_late_q <= '0;
    end else begin
      report_q <= queue_report_i;
      report_late_q <= report_q;
    end
  end

  assign queue_report_o = report_late_q;

  // Start the flush in the cycle the uncorrectable word is reported (E) and
  // reset the output at the end of E+19. Reports in E+1 to E+20 start none.
  always_comb begin
    flush_start_d = ECC_EN && (report_q.uncorrectable != '0) && !flush_o;
    flush_step_d  = flush_step_q;
    if (flush_start_q) begin
      flush_step_d = FLUSH_STEP_W'(1);
    end else if (flush_step_q != '0) begin
      flush_step_d = flush_reset_o ? '0 : flush_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_start_q <= 1'b0;
      flush_step_q  <= '0;
    end else begin
      flush_start_q <= flush_start_d;
      flush_step_q  <= flush_step_d;
    end
  end

  assign flush_start_o = flush_start_q;
  assign flush_o = flush_start_q || (flush_step_q != '0);
  assign flush_reset_o = (flush_step_q == FLUSH_LAST);

  // Give the flush of the next cycle to the scheduler's registered pause mask
  assign flush_next_o = flush_start_d || (flush_step_d != '0);

  // Flush sequence
  `EMB_ASSERT(a_flush_start_edge, flush_start_o |-> (flush_step_q == '0))
  `EMB_ASSERT(a_flush_length, flush_start_o |-> ##(OUTPUT_FLUSH_CYCLES-1) flush_reset_o)
  `EMB_ASSERT(a_flush_reset_in_flush, flush_reset_o |-> flush_o)
  `EMB_ASSERT(a_flush_next, flush_o == $past(flush_next_o))

  if (!ECC_EN) begin : g_no_ecc
    `EMB_ASSERT(a_flush_no_ecc, !flush_o && (report_late_q == '0))
  end

endmodule
