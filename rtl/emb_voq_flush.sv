// VOQ queue memory report and flush

`include "emb_assert.svh"

module emb_voq_flush
  import emb_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned CHECK_SOURCES = 3 * NUM_BANKS
) (
    input logic clk_i,
    input logic rst_ni,

    // Checks of the link memories, free lists and fanout RAMs, in that order
    input logic [CHECK_SOURCES-1:0]                     check_corrected_i,
    input logic [CHECK_SOURCES-1:0]                     check_uncorrectable_i,
    input logic [CHECK_SOURCES-1:0][    ECC_ADDR_W-1:0] check_addr_i,
    input logic [CHECK_SOURCES-1:0][ECC_SYNDROME_W-1:0] check_syndrome_i,

    output ecc_report_t queue_report_o,
    output logic        flush_o,
    output logic        flush_start_o,
    output logic        flush_reset_o,
    output logic        flush_next_o
);

  localparam int unsigned FLUSH_STEP_W = $clog2(FLUSH_CYCLES);
  localparam logic [FLUSH_STEP_W-1:0] FLUSH_LAST = FLUSH_STEP_W'(FLUSH_CYCLES - 1);

  logic        [ ECC_COUNT_W-1:0] corrected_count;
  logic        [ ECC_COUNT_W-1:0] uncorrectable_count;
  ecc_report_t                    report_d;
  ecc_report_t                    report_q;
  logic                           flush_start_d;
  logic                           flush_start_q;
  logic        [FLUSH_STEP_W-1:0] flush_step_q;
  logic                           flush_tail_q;
  logic                           flush_hold;

  // Count the checks and pick one error for the log, by memory and then bank
  always_comb begin
    corrected_count = '0;
    uncorrectable_count = '0;
    report_d = '0;
    for (int unsigned source = 0; source < CHECK_SOURCES; source++) begin
      corrected_count = corrected_count + ECC_COUNT_W'(check_corrected_i[source]);
      uncorrectable_count = uncorrectable_count + ECC_COUNT_W'(check_uncorrectable_i[source]);
    end
    for (int source = CHECK_SOURCES - 1; source >= 0; source--) begin
      if (check_corrected_i[source] || check_uncorrectable_i[source]) begin
        report_d.log_valid = 1'b1;
        report_d.log_uncorrectable = check_uncorrectable_i[source];
        report_d.log_mem = ecc_mem_e'(3'(1 + source / NUM_BANKS));
        report_d.log_bank = 1'(source % NUM_BANKS);
        report_d.log_addr = check_addr_i[source];
        report_d.log_syndrome = check_syndrome_i[source];
      end
    end
    report_d.corrected = corrected_count;
    report_d.uncorrectable = uncorrectable_count;
    report_d.log_more = (32'(corrected_count) + 32'(uncorrectable_count)) > 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  assign queue_report_o = report_q;

  // Start the flush in the cycle the uncorrectable word is reported (D) and
  // reset the input at the end of D+7. Errors reported up to D+9 start no new
  // flush, so the hold runs one cycle past the flush.
  assign flush_hold = flush_o || flush_tail_q;
  assign flush_start_d = ECC_EN && (uncorrectable_count != '0) && !flush_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_start_q <= 1'b0;
      flush_step_q  <= '0;
      flush_tail_q  <= 1'b0;
    end else begin
      flush_start_q <= flush_start_d;
      flush_tail_q  <= flush_reset_o;
      if (flush_start_q) begin
        flush_step_q <= FLUSH_STEP_W'(1);
      end else if (flush_step_q != '0) begin
        flush_step_q <= flush_reset_o ? '0 : flush_step_q + 1'b1;
      end
    end
  end

  assign flush_start_o = flush_start_q;
  assign flush_o = flush_start_q || (flush_step_q != '0);
  assign flush_reset_o = (flush_step_q == FLUSH_LAST);

  // Give the flush of the next cycle to the link memory write enables
  assign flush_next_o = flush_start_d || flush_start_q || ((flush_step_q != '0) && !flush_reset_o);

  // Flush sequence
  `EMB_ASSERT(a_flush_start_edge, flush_start_o |-> (flush_step_q == '0) && !flush_tail_q)
  `EMB_ASSERT(a_flush_length, flush_start_o |-> ##(FLUSH_CYCLES-1) flush_reset_o)
  `EMB_ASSERT(a_flush_next, flush_o == $past(flush_next_o))

`ifndef SYNTHESIS
  // A report in D+1 to D+9 starts no flush, one outside that window starts
  // one, and every check is counted in the report of the next cycle
  localparam int unsigned HOLD_CYCLES = FLUSH_CYCLES + 1;

  logic [HOLD_CYCLES-1:0] started_past_q;
  logic [ECC_COUNT_W-1:0] corrected_past_q;
  logic [ECC_COUNT_W-1:0] uncorrectable_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_past_q <= '0;
      corrected_past_q <= '0;
      uncorrectable_past_q <= '0;
    end else begin
      started_past_q <= {started_past_q[HOLD_CYCLES-2:0], flush_start_o};
      corrected_past_q <= corrected_count;
      uncorrectable_past_q <= uncorrectable_count;
    end
  end

  `EMB_ASSERT(a_flush_hold, flush_start_o |-> started_past_q == '0)
  if (ECC_EN) begin : g_ecc_checks
    `EMB_ASSERT(a_flush_outside_hold,
                (queue_report_o.uncorrectable != '0) && (started_past_q == '0) |-> flush_start_o)
  end
  `EMB_ASSERT(
      a_report_counts,
      (queue_report_o.corrected == corrected_past_q) && (queue_report_o.uncorrectable == uncorrectable_past_q))
`endif

  if (!ECC_EN) begin : g_no_ecc
    `EMB_ASSERT(a_flush_no_ecc, !flush_o && (report_q == '0))
  end

endmodule
