// Flush hold proof harness

module emb_flush_hold_formal
  import emb_pkg::*;
#(
    localparam int unsigned CHECK_SOURCES = 3 * NUM_BANKS
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic [CHECK_SOURCES-1:0]                     check_corrected_i,
    input logic [CHECK_SOURCES-1:0]                     check_uncorrectable_i,
    input logic [CHECK_SOURCES-1:0][    ECC_ADDR_W-1:0] check_addr_i,
    input logic [CHECK_SOURCES-1:0][ECC_SYNDROME_W-1:0] check_syndrome_i
);

  // Cycles D+1 to D+9 of the last flush, then the first free cycle
  localparam int unsigned HOLD_CYCLES = 9;
  localparam int unsigned AGE_MAX = HOLD_CYCLES + 1;

  ecc_report_t       queue_report;
  logic              flush;
  logic              flush_start;
  logic              flush_reset;

  emb_voq_flush #(
      .ECC_EN(1'b1)
  ) u_flush (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .check_corrected_i    (check_corrected_i),
      .check_uncorrectable_i(check_uncorrectable_i),
      .check_addr_i         (check_addr_i),
      .check_syndrome_i     (check_syndrome_i),
      .queue_report_o       (queue_report),
      .flush_o              (flush),
      .flush_start_o        (flush_start),
      .flush_reset_o        (flush_reset)
  );

  // Start in reset. Every later cycle may assert it again, which ends a flush.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Count the cycles since the last flush start, up to the end of the hold
  logic [3:0] age_q;
  logic [ECC_COUNT_W-1:0] corrected_q;
  logic [ECC_COUNT_W-1:0] uncorrectable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= 4'(AGE_MAX);
      corrected_q <= '0;
      uncorrectable_q <= '0;
    end else begin
      if (flush_start) begin
        age_q <= 4'd1;
      end else if (32'(age_q) < AGE_MAX) begin
        age_q <= age_q + 4'd1;
      end
      corrected_q <= ECC_COUNT_W'($countones(check_corrected_i));
      uncorrectable_q <= ECC_COUNT_W'($countones(check_uncorrectable_i));
    end
  end

  logic in_hold;
  logic in_flush;

  assign in_hold = (age_q >= 4'd1) && (32'(age_q) <= HOLD_CYCLES);
  assign in_flush = flush_start || ((age_q >= 4'd1) && (age_q <= 4'd7));

  // A report starts a flush exactly when it falls outside D+1 to D+9
  a_start_outside_hold: assert property (@(posedge clk_i)
      !rst_ni || (flush_start == ((queue_report.uncorrectable != '0) && !in_hold)));

  // Every check is counted in the report of the next cycle, in the hold too
  a_count_corrected: assert property (@(posedge clk_i)
      !rst_ni || (queue_report.corrected == corrected_q));
  a_count_uncorrectable: assert property (@(posedge clk_i)
      !rst_ni || (queue_report.uncorrectable == uncorrectable_q));

  // The flush runs D to D+7 and resets the input at the end of D+7
  a_flush_cycles: assert property (@(posedge clk_i) !rst_ni || (flush == in_flush));
  a_flush_reset: assert property (@(posedge clk_i) !rst_ni || (flush_reset == (age_q == 4'd7)));

  // Reach a report held back in the last cycle of the hold and one in the flush
  c_report_at_hold_end: cover property (@(posedge clk_i)
      rst_ni && (age_q == 4'(HOLD_CYCLES)) && (queue_report.uncorrectable != '0));
  c_report_in_flush: cover property (@(posedge clk_i)
      rst_ni && flush && !flush_start && (queue_report.uncorrectable == 3'd2));

endmodule

// Output flush hold proof harness
module emb_output_flush_hold_formal
  import emb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input ecc_report_t queue_report_i
);

  // Flush cycles E+1 to E+19, the hold E+1 to E+20, then the first cycles after it
  localparam int unsigned FLUSH_LAST = OUTPUT_FLUSH_CYCLES - 1;
  localparam int unsigned HOLD_CYCLES = OUTPUT_FLUSH_CYCLES;
  localparam int unsigned AGE_MAX = OUTPUT_FLUSH_CYCLES + 1;

  ecc_report_t queue_report;
  logic        flush;
  logic        flush_next;
  logic        flush_start;
  logic        flush_reset;

  emb_egress_flush #(
      .ECC_EN(1'b1)
  ) u_flush (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_report_i(queue_report_i),
      .queue_report_o(queue_report),
      .flush_o       (flush),
      .flush_next_o  (flush_next),
      .flush_start_o (flush_start),
      .flush_reset_o (flush_reset)
  );

  // Start in reset. Every later cycle may assert it again, which ends a flush.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Count the cycles since the last flush start, keep the reports of the two
  // cycles before, and keep the flush next state of the cycle before
  logic [4:0] age_q;
  ecc_report_t [1:0] report_past_q;
  logic flush_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= 5'(AGE_MAX);
      report_past_q <= '0;
      flush_next_q <= 1'b0;
    end else begin
      flush_next_q <= flush_next;
      if (flush_start) begin
        age_q <= 5'd1;
      end else if (32'(age_q) < AGE_MAX) begin
        age_q <= age_q + 5'd1;
      end
      report_past_q <= {report_past_q[0], queue_report_i};
    end
  end

  logic in_hold;
  logic in_flush;

  assign in_hold = (age_q >= 5'd1) && (32'(age_q) <= HOLD_CYCLES);
  assign in_flush = flush_start || ((age_q >= 5'd1) && (32'(age_q) <= FLUSH_LAST));

  // No report in E+1 to E+20 starts a flush, and a report starts one outside
  a_no_start_in_hold: assert property (@(posedge clk_i) !rst_ni || !(flush_start && in_hold));
  a_start_outside_hold: assert property (@(posedge clk_i) !rst_ni ||
      (flush_start == ((queue_report.uncorrectable != '0) && !in_hold)));

  // Every check is reported two cycles after it, in the hold too
  a_report_kept: assert property (@(posedge clk_i) !rst_ni || (queue_report == report_past_q[1]));

  // The flush runs E to E+19 and resets the output at the end of E+19
  a_flush_cycles: assert property (@(posedge clk_i) !rst_ni || (flush == in_flush));
  a_flush_reset: assert property (@(posedge clk_i) !rst_ni ||
      (flush_reset == (32'(age_q) == FLUSH_LAST)));

  // The next state given to the scheduler's pause mask is the flush of the next cycle
  a_flush_next: assert property (@(posedge clk_i) !rst_ni || (flush == flush_next_q));

  // Reach a report held back in the last cycle of the hold
  c_report_at_hold_end: cover property (@(posedge clk_i)
      rst_ni && (32'(age_q) == HOLD_CYCLES) && (queue_report.uncorrectable != '0));

endmodule
