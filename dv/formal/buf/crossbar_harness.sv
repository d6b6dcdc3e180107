// Crossbar proof harness

module emb_crossbar_formal
  import emb_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 4,
    localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input plane_beat_t [NUM_PORTS-1:0][NUM_PLANES-1:0] plane_i
);

  // Start in reset. A later reset may come in any cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Outputs taken in one issue are disjoint, destinations name built ports
  // and at least one (multicast issue, transfer)
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [2:0] senders;
        senders = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          senders = senders + 3'(plane_i[i][p].valid && plane_i[i][p].dest[j]);
        end
        assume (senders <= 3'd1);
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (plane_i[i][p].valid) begin
          assume (plane_i[i][p].dest[NUM_PORTS-1:0] != '0);
          assume ((plane_i[i][p].dest >> NUM_PORTS) == '0);
        end
      end
    end
  end

  egress_beat_t [NUM_PORTS-1:0][NUM_PLANES-1:0] egress;

  emb_crossbar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .plane_i (plane_i),
      .egress_o(egress)
  );

  // Follow one input, output and plane, chosen by the solver as the
  // initial value of registers that never change
  logic [PORT_IDX_W-1:0] watch_input;
  logic [PORT_IDX_W-1:0] watch_output;
  logic                  watch_plane;

  always_ff @(posedge clk_i) begin
    watch_input  <= watch_input;
    watch_output <= watch_output;
    watch_plane  <= watch_plane;
  end

  plane_beat_t [1:0] sent_q;
  logic [1:0] sent_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= '0;
    end else begin
      sent_valid_q <= {sent_valid_q[0], plane_i[watch_input][watch_plane].valid};
    end
  end

  always_ff @(posedge clk_i) begin
    sent_q <= {sent_q[0], plane_i[watch_input][watch_plane]};
  end

  egress_beat_t seen;
  logic copy_due;

  assign seen = egress[watch_output][watch_plane];
  assign copy_due = sent_valid_q[1] && sent_q[1].dest[watch_output];

  // A beat sent two cycles ago to this output arrives with its data and
  // sideband, egress bank included, and a beat arrives only where some input sent one
  a_copy_arrives: assert property (@(posedge clk_i) !rst_ni || !copy_due ||
      (seen.valid && (seen.data == sent_q[1].data) && (seen.sop == sent_q[1].sop) &&
       (seen.first == sent_q[1].first) && (seen.poison == sent_q[1].poison) &&
       (seen.bank == sent_q[1].bank) && (seen.cls == sent_q[1].cls)));

  logic [NUM_PORTS-1:0][NUM_PLANES-1:0] source_valid_q;
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0] source_valid_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_valid_q <= '0;
      source_valid_past_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          source_valid_q[i][p] <= plane_i[i][p].valid && plane_i[i][p].dest[watch_output];
        end
      end
      source_valid_past_q <= source_valid_q;
    end
  end

  logic any_source;

  always_comb begin
    any_source = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      any_source = any_source || source_valid_past_q[i][watch_plane];
    end
  end

  a_no_invented_copy: assert property (@(posedge clk_i) !rst_ni || !seen.valid || any_source);

  // Reach one beat copied to every output
  c_broadcast: cover property (@(posedge clk_i) rst_ni && sent_valid_q[1] &&
      (sent_q[1].dest[NUM_PORTS-1:0] == '1) && seen.valid);

endmodule
