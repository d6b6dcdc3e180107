// Drained bits of disabled ports

`include "emb_assert.svh"

module emb_port_drain
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // PORT_DISABLE as it holds in the cycle
    input logic [NUM_PORTS-1:0] port_disable_i,

    // Issued transfers, valid in the cycle after the issue step
    input logic                        xfer_valid_i,
    input xfer_t       [NUM_PORTS-1:0] xfer_i,
    input mcast_xfer_t [NUM_PORTS-1:0] mcast_xfer_i,

    // Registered conditions, each describing the cycle before: per input and output
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] owes_i,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] holds_unicast_i,
    input logic [NUM_PORTS-1:0]                input_empty_i,
    input logic [NUM_PORTS-1:0]                ingress_idle_i,
    input logic [NUM_PORTS-1:0]                queue_empty_i,
    input logic [NUM_PORTS-1:0]                transmit_idle_i,

    // Drained bits and the ports whose second bit was set at the edge before, all registered
    output logic [NUM_PORTS-1:0] in_drained_o,
    output logic [NUM_PORTS-1:0] out_drained_o,
    output logic [NUM_PORTS-1:0] drained_edge_o
);

  localparam int unsigned FLIGHT_W = $clog2(DRAIN_FLIGHT_CYCLES + 1);
  localparam logic [FLIGHT_W-1:0] FLIGHT_LOAD = FLIGHT_W'(DRAIN_FLIGHT_CYCLES);

  logic [NUM_PORTS-1:0]               in_issue;
  logic [NUM_PORTS-1:0]               out_issue;
  logic [NUM_PORTS-1:0]               in_issued_q;
  logic [NUM_PORTS-1:0]               out_issued_q;
  logic [NUM_PORTS-1:0][FLIGHT_W-1:0] in_flight_q;
  logic [NUM_PORTS-1:0][FLIGHT_W-1:0] out_flight_q;
  logic [NUM_PORTS-1:0]               in_busy;
  logic [NUM_PORTS-1:0]               out_busy;

  logic [NUM_PORTS-1:0]               owed_any;
  logic [NUM_PORTS-1:0]               holds_any;
  logic [NUM_PORTS-1:0]               in_quiet_q;
  logic [NUM_PORTS-1:0]               out_quiet_q;

  logic [NUM_PORTS-1:0]               disable_1_q;
  logic [NUM_PORTS-1:0]               disable_2_q;
  logic [NUM_PORTS-1:0]               disable_3_q;
  logic [NUM_PORTS-1:0]               held_disabled;

  logic [NUM_PORTS-1:0]               in_drained_d;
  logic [NUM_PORTS-1:0]               in_drained_q;
  logic [NUM_PORTS-1:0]               out_drained_d;
  logic [NUM_PORTS-1:0]               out_drained_q;
  logic [NUM_PORTS-1:0]               drained_edge_q;

  // Decode the inputs and outputs that an issue sends cells from and to
  always_comb begin
    in_issue  = '0;
    out_issue = '0;
    if (xfer_valid_i) begin
      for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
        if ((xfer_i[input_port].count != '0) || (mcast_xfer_i[input_port].dest != '0)) begin
          in_issue[input_port] = 1'b1;
        end
        for (int unsigned output_port = 0; output_port < NUM_PORTS; output_port++) begin
          if ((xfer_i[input_port].count != '0)
              && (xfer_i[input_port].output_port == PORT_W'(output_port))) begin
            out_issue[output_port] = 1'b1;
          end
          if (mcast_xfer_i[input_port].dest[output_port]) begin
            out_issue[output_port] = 1'b1;
          end
        end
      end
    end
  end

  // Count down the cycles until an issue's last cell has reached its egress buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_issued_q  <= '0;
      out_issued_q <= '0;
      in_flight_q  <= '0;
      out_flight_q <= '0;
    end else begin
      in_issued_q  <= in_issue;
      out_issued_q <= out_issue;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (in_issued_q[port]) begin
          in_flight_q[port] <= FLIGHT_LOAD;
        end else if (in_flight_q[port] != '0) begin
          in_flight_q[port] <= in_flight_q[port] - 1'b1;
        end
        if (out_issued_q[port]) begin
          out_flight_q[port] <= FLIGHT_LOAD;
        end else if (out_flight_q[port] != '0) begin
          out_flight_q[port] <= out_flight_q[port] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      in_busy[port]  = in_issued_q[port] || (in_flight_q[port] != '0);
      out_busy[port] = out_issued_q[port] || (out_flight_q[port] != '0);
    end
  end

  // Gather the owed copies and held unicast cells of every input per output
  always_comb begin
    owed_any  = '0;
    holds_any = '0;
    for (int unsigned input_port = 0; input_port < NUM_PORTS; input_port++) begin
      owed_any |= owes_i[input_port];
      holds_any |= holds_unicast_i[input_port];
    end
  end

  // Register the conditions of each direction, so that all of them describe one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_quiet_q  <= '0;
      out_quiet_q <= '0;
    end else begin
      in_quiet_q  <= ingress_idle_i & input_empty_i;
      out_quiet_q <= ~owed_any & ~holds_any & queue_empty_i & transmit_idle_i;
    end
  end

  // Keep the disable of the three cycles before, so the conditions come from after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disable_1_q <= '0;
      disable_2_q <= '0;
      disable_3_q <= '0;
    end else begin
      disable_1_q <= port_disable_i;
      disable_2_q <= disable_1_q;
      disable_3_q <= disable_2_q;
    end
  end

  assign held_disabled = port_disable_i & disable_1_q & disable_2_q & disable_3_q;

  // Set the bits once the conditions hold, and clear them while the port is enabled. The
  // control block masks a bit with PORT_DISABLE, so a write that enables the port hides it at
  // once, a cycle before it clears here.
  assign in_drained_d = port_disable_i & (in_drained_q | (held_disabled & in_quiet_q & ~in_busy));
  assign out_drained_d = port_disable_i & (out_drained_q | (held_disabled & out_quiet_q
      & ~out_busy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_drained_q   <= '0;
      out_drained_q  <= '0;
      drained_edge_q <= '0;
    end else begin
      in_drained_q   <= in_drained_d;
      out_drained_q  <= out_drained_d;
      drained_edge_q <= in_drained_d & out_drained_d & ~(in_drained_q & out_drained_q);
    end
  end

  assign in_drained_o   = in_drained_q;
  assign out_drained_o  = out_drained_q;
  assign drained_edge_o = drained_edge_q;

  // Drained bits belong to ports disabled in the cycle before, and stay set while disabled
  `EMB_ASSERT(a_in_drained_disabled, (in_drained_q & ~disable_1_q) == '0)
  `EMB_ASSERT(a_out_drained_disabled, (out_drained_q & ~disable_1_q) == '0)
  `EMB_ASSERT(a_in_drained_sticky, (in_drained_q & port_disable_i & ~in_drained_d) == '0)
  `EMB_ASSERT(a_out_drained_sticky, (out_drained_q & port_disable_i & ~out_drained_d) == '0)
  `EMB_ASSERT(a_edge_both_drained, (drained_edge_q & ~(in_drained_q & out_drained_q)) == '0)

  // Nothing is issued from a drained input or to a drained output
  `EMB_ASSERT(a_drained_input_sends_nothing, (in_drained_q & in_issue) == '0)
  `EMB_ASSERT(a_drained_output_gets_nothing, (out_drained_q & out_issue) == '0)

  // A drained port keeps the conditions that drained it
  `EMB_ASSERT(a_drained_input_quiet, (in_drained_q & ~in_quiet_q & disable_3_q) == '0)
  `EMB_ASSERT(a_drained_output_quiet, (out_drained_q & ~out_quiet_q & disable_3_q) == '0)

endmodule
