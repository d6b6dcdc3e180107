// Matching engine pointer sets

`include "emb_assert.svh"

module emb_match_pointers
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    localparam int unsigned NUM_BANDS = int'(BAND_TOP),
    localparam int unsigned IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Run timing and the diagonal of the current slot
    input logic             snapshot_i,
    input logic             first_cycle_i,
    input logic [IDX_W-1:0] slot_diag_i,

    // Accepts of this cycle
    input logic [NUM_BANDS-1:0] iter_band_i,
    input logic                 iter_first_i,
    input logic [NUM_PORTS-1:0] accept_valid_i,

    // Last result and the issue that reports it
    input logic  [NUM_PORTS-1:0]            result_valid_i,
    input logic  [NUM_PORTS-1:0][IDX_W-1:0] result_output_i,
    input logic                             issued_cycle_i,
    input logic                             issued_valid_i,
    input xfer_t [NUM_PORTS-1:0]            issued_xfer_i,
    input logic  [NUM_PORTS-1:0]            issued_keep_i,

    // Diagonal of the next run and the arbiters' search starts per band
    output logic [    IDX_W-1:0]                           run_diag_o,
    output logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] grant_from_o,
    output logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] accept_from_o
);

  localparam int unsigned TOP = NUM_BANDS - 1;

  typedef logic [NUM_PORTS-1:0] port_vec_t;
  typedef logic [NUM_BANDS-1:0] band_vec_t;

  // Pointer moves recorded per input, held until the issue reports the pair
  port_vec_t move_valid_q;
  band_vec_t [NUM_PORTS-1:0] move_band_q;
  port_vec_t move_valid_d;
  band_vec_t [NUM_PORTS-1:0] move_band_d;
  port_vec_t result_move_valid_q;
  band_vec_t [NUM_PORTS-1:0] result_move_band_q;

  // Pointer sets, one per band
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] grant_ptr_q;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] accept_ptr_q;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] grant_ptr_d;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] accept_ptr_d;

  // Top-band search starts: the diagonal in the first iteration, then the stored pointers
  logic [IDX_W-1:0] run_diag;
  logic [NUM_PORTS-1:0][IDX_W-1:0] diag_output;
  logic [NUM_PORTS-1:0][IDX_W-1:0] top_grant_from_q;
  logic [NUM_PORTS-1:0][IDX_W-1:0] top_accept_from_q;

  // Pointer moves applied after the issue
  port_vec_t kept;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0] accept_move;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0] grant_move;
  logic [NUM_PORTS-1:0][IDX_W-1:0] grant_move_to;

  logic unused_signals;

  // Wrap a port index to the next port
  function automatic logic [IDX_W-1:0] next_port(input logic [IDX_W-1:0] index);
    if (int'(index) == NUM_PORTS - 1) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  // Port index an offset below another, with wrap-around
  function automatic logic [IDX_W-1:0] port_minus(input logic [IDX_W-1:0] index,
                                                  input logic [IDX_W-1:0] offset);
    logic [IDX_W:0] difference;
    difference = {1'b0, index} - {1'b0, offset};
    if (index < offset) begin
      difference = difference + (IDX_W + 1)'(NUM_PORTS);
    end
    return difference[IDX_W-1:0];
  endfunction

  // Only the pointer checks read the issued transfers
  assign unused_signals = ^issued_xfer_i;

  // Record the pointer moves of first-iteration accepts
  always_comb begin
    move_valid_d = move_valid_q;
    move_band_d  = move_band_q;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (iter_first_i && accept_valid_i[i]) begin
        move_valid_d[i] = 1'b1;
        move_band_d[i]  = iter_band_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= '0;
      move_band_q  <= '0;
    end else if (snapshot_i) begin
      move_valid_q <= '0;
      move_band_q  <= '0;
    end else begin
      move_valid_q <= move_valid_d;
      move_band_q  <= move_band_d;
    end
  end

  // Hand the recorded moves over with the result at the end of the run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_move_valid_q <= '0;
      result_move_band_q  <= '0;
    end else if (snapshot_i) begin
      result_move_valid_q <= move_valid_d;
      result_move_band_q  <= move_band_d;
    end
  end

  // Drop the recorded moves of a pair that the issue found drained
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      kept[i] = issued_cycle_i && result_valid_i[i] && result_move_valid_q[i] && issued_keep_i[i];
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        accept_move[b][i] = kept[i] && result_move_band_q[i][b];
      end
    end
  end

  // Find the kept input of every output
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      grant_move_to[j] = '0;
      for (int b = 0; b < NUM_BANDS; b++) begin
        grant_move[b][j] = 1'b0;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (result_output_i[i] == IDX_W'(j)) begin
          grant_move_to[j] = grant_move_to[j] | ({IDX_W{kept[i]}} & next_port(IDX_W'(i)));
          for (int b = 0; b < NUM_BANDS; b++) begin
            grant_move[b][j] = grant_move[b][j] | accept_move[b][i];
          end
        end
      end
    end
  end

  // Apply the kept moves at the end of the cycle that reports the issue
  always_comb begin
    grant_ptr_d  = grant_ptr_q;
    accept_ptr_d = accept_ptr_q;
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (accept_move[b][port]) begin
          accept_ptr_d[b][port] = next_port(result_output_i[port]);
        end
        if (grant_move[b][port]) begin
          grant_ptr_d[b][port] = grant_move_to[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ptr_q  <= '0;
      accept_ptr_q <= '0;
    end else begin
      grant_ptr_q  <= grant_ptr_d;
      accept_ptr_q <= accept_ptr_d;
    end
  end

  // The run that starts at the next boundary has the next slot's diagonal
  assign run_diag   = next_port(slot_diag_i);
  assign run_diag_o = run_diag;

  // Find the output of each input on that diagonal
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      diag_output[port] = IDX_W'(port_plus(PORT_W'(port), PORT_W'(run_diag), NUM_PORTS));
    end
  end

  // Load the diagonal search starts at the snapshot, so the first iteration reads them from
  // registers. The grant side returns to the stored pointer after the first grant cycle and
  // the accept side after the first accept cycle, each with the moves of the issue applied.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_grant_from_q  <= '0;
      top_accept_from_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (snapshot_i) begin
          top_grant_from_q[port]  <= port_minus(IDX_W'(port), run_diag);
          top_accept_from_q[port] <= diag_output[port];
        end else begin
          top_grant_from_q[port] <= grant_ptr_d[TOP][port];
          if (!first_cycle_i) begin
            top_accept_from_q[port] <= accept_ptr_d[TOP][port];
          end
        end
      end
    end
  end

  // Search the top band from the diagonal starts and the other bands from their pointers
  always_comb begin
    grant_from_o       = grant_ptr_q;
    accept_from_o      = accept_ptr_q;
    grant_from_o[TOP]  = top_grant_from_q;
    accept_from_o[TOP] = top_accept_from_q;
  end

`ifndef SYNTHESIS
  // Assertion helpers
  port_vec_t kept_input_q;
  port_vec_t kept_output_q;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] grant_ptr_last_q;
  logic [NUM_BANDS-1:0][NUM_PORTS-1:0][IDX_W-1:0] accept_ptr_last_q;
  port_vec_t grant_ptr_moved;
  port_vec_t accept_ptr_moved;

  // Remember which pairs keep their moves, and the pointers before the edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_input_q <= '0;
      kept_output_q <= '0;
      grant_ptr_last_q <= '0;
      accept_ptr_last_q <= '0;
    end else begin
      grant_ptr_last_q  <= grant_ptr_q;
      accept_ptr_last_q <= accept_ptr_q;
      for (int i = 0; i < NUM_PORTS; i++) begin
        kept_input_q[i] <= issued_valid_i && issued_keep_i[i];
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        kept_output_q[j] <= 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (issued_valid_i && issued_keep_i[i] && issued_xfer_i[i].matched
              && (issued_xfer_i[i].output_port == PORT_W'(j))) begin
            kept_output_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    grant_ptr_moved  = '0;
    accept_ptr_moved = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (grant_ptr_q[b][port] != grant_ptr_last_q[b][port]) begin
          grant_ptr_moved[port] = 1'b1;
        end
        if (accept_ptr_q[b][port] != accept_ptr_last_q[b][port]) begin
          accept_ptr_moved[port] = 1'b1;
        end
      end
    end
  end

  // A pointer never moves for a pair that the issue found drained
  `EMB_ASSERT(a_accept_ptr_kept, (accept_ptr_moved & ~kept_input_q) == '0)
  `EMB_ASSERT(a_grant_ptr_kept, (grant_ptr_moved & ~kept_output_q) == '0)

  // Pairs accepted by the first band-5 iteration, in this run and in the last result, and
  // those of the last result that its issue kept
  port_vec_t top_first_q;
  port_vec_t top_first_result_q;
  port_vec_t top_kept_q;
  port_vec_t top_grant_moved;
  port_vec_t top_accept_moved;
  logic top_moves_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_first_q <= '0;
      top_first_result_q <= '0;
      top_kept_q <= '0;
    end else begin
      if (snapshot_i) begin
        top_first_q <= '0;
        top_first_result_q <= top_first_q;
      end else if (iter_first_i && iter_band_i[TOP]) begin
        top_first_q <= top_first_q | accept_valid_i;
      end
      top_kept_q <= issued_cycle_i ? (top_first_result_q & issued_keep_i) : '0;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      top_grant_moved[i]  = (grant_ptr_q[TOP][result_output_i[i]] == next_port(IDX_W'(i)));
      top_accept_moved[i] = (accept_ptr_q[TOP][i] == next_port(result_output_i[i]));
    end
    top_moves_ok = ((top_kept_q & ~(top_grant_moved & top_accept_moved)) == '0);
  end

  // A kept pair of the first band-5 iteration has both its band-5 pointers one past it
  `EMB_ASSERT(a_top_moves, top_moves_ok)
`endif

endmodule
