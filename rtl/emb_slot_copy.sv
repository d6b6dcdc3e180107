// Slot timer copy

`include "emb_assert.svh"

module emb_slot_copy
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output slot_time_t time_o
);

  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PORT_W-1:0] DIAG_LAST = PORT_W'(NUM_PORTS - 1);

  logic [PHASE_W-1:0] phase_q;
  logic [SLOT_W-1:0] slot_q;
  logic [PORT_W-1:0] slot_diag_q;
  logic issue_enable_q;
  logic slot_end;

  assign slot_end = (phase_q == PHASE_LAST);

  // Count from this copy's own state. Yosys merges flops with the same inputs, so copies
  // registered from the slot timer would collapse into one net again, while a counter fed
  // back from its own output differs from every other copy and is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q <= '0;
      slot_diag_q <= '0;
      issue_enable_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (slot_end) begin
        slot_q <= slot_q + 1'b1;
        slot_diag_q <= (slot_diag_q == DIAG_LAST) ? '0 : slot_diag_q + 1'b1;
        // Enable issue at the end of slot 1. The flag stays set, so bit 0 alone decides and
        // synthesis can trim the slot bits that a unit does not read.
        if (slot_q[0]) begin
          issue_enable_q <= 1'b1;
        end
      end
    end
  end

  // Drive the copy
  assign time_o.phase = phase_q;
  assign time_o.slot = slot_q;
  assign time_o.slot_diag = slot_diag_q;

  // Raise issue in phase 0 from slot 2 on
  assign time_o.issue = issue_enable_q && (phase_q == '0);

  `EMB_ASSERT(a_issue_enable_held, issue_enable_q |=> issue_enable_q)
  `EMB_ASSERT(a_diag_below_ports, 32'(slot_diag_q) < NUM_PORTS)

endmodule
