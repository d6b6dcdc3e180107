// Matching engine pair for the unit testbench

`include "emb_assert.svh"

module emb_match_engine_pair_tb
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic  [  PHASE_W-1:0]                            phase_i,
    input  logic                                             slot_parity_i,
    input  cfg_t                                             cfg_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band_i,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0][BAND_W-1:0] req_band2_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_input_i,
    input  logic  [NUM_PORTS-1:0]                            mcast_taken_output_i,
    input  logic                                             issued_valid_i,
    input  xfer_t [NUM_PORTS-1:0]                            issued_xfer_i,
    input  logic  [NUM_PORTS-1:0]                            issued_keep_i,
    output logic  [          1:0][NUM_PORTS-1:0]             match_valid_o,
    output logic  [          1:0][NUM_PORTS-1:0][PORT_W-1:0] match_output_o
);

  localparam logic [PHASE_W-1:0] LastPhase = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PORT_W-1:0] LastPort = PORT_W'(NUM_PORTS - 1);

  logic [       1:0][NUM_PORTS-1:0]             work_valid;
  logic [       1:0][NUM_PORTS-1:0][PORT_W-1:0] work_output;
  logic [PORT_W-1:0]                            slot_diag_d;
  logic [PORT_W-1:0]                            slot_diag_q;

  // Count slots modulo NUM_PORTS, as the top level does beside its slot timer
  always_comb begin
    slot_diag_d = slot_diag_q;
    if (phase_i == LastPhase) begin
      slot_diag_d = (slot_diag_q == LastPort) ? '0 : slot_diag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_diag_q <= '0;
    end else begin
      slot_diag_q <= slot_diag_d;
    end
  end

  `EMB_ASSERT(a_slot_diag_range, slot_diag_q <= LastPort)

  // Engine A on even slots, engine B on odd slots, each watching the other
  for (genvar engine = 0; engine < 2; engine++) begin : g_engine
    emb_match_engine #(
        .NUM_PORTS(NUM_PORTS),
        .ENGINE_ID(engine)
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .phase_i             (phase_i),
        .slot_parity_i       (slot_parity_i),
        .slot_diag_i         (slot_diag_q),
        .cfg_i               (cfg_i),
        .req_band_i          (req_band_i),
        .req_band2_i         (req_band2_i),
        .mcast_taken_input_i (mcast_taken_input_i),
        .mcast_taken_output_i(mcast_taken_output_i),
        .issued_valid_i      (issued_valid_i),
        .issued_xfer_i       (issued_xfer_i),
        .issued_keep_i       (issued_keep_i),
        .other_work_valid_i  (work_valid[1-engine]),
        .other_work_output_i (work_output[1-engine]),
        .other_match_valid_i (match_valid_o[1-engine]),
        .other_match_output_i(match_output_o[1-engine]),
        .work_valid_o        (work_valid[engine]),
        .work_output_o       (work_output[engine]),
        .match_valid_o       (match_valid_o[engine]),
        .match_output_o      (match_output_o[engine])
    );
  end

endmodule
