// Two-plane crossbar

`include "emb_assert.svh"

module emb_crossbar
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  plane_beat_t  [NUM_PORTS-1:0][NUM_PLANES-1:0] plane_i,
    output egress_beat_t [NUM_PORTS-1:0][NUM_PLANES-1:0] egress_o
);

  localparam int unsigned SIDE_W = 4 + CLASS_W;

  typedef struct packed {
    logic               sop;
    logic               first;
    logic               poison;
    logic               bank;
    logic [CLASS_W-1:0] cls;
  } side_t;

  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                in_valid_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][NUM_PORTS-1:0] in_dest_q;
  side_t [NUM_PORTS-1:0][NUM_PLANES-1:0]                in_side_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][   BEAT_W-1:0] in_data_q;

  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][NUM_PORTS-1:0] select;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                out_valid_d;
  side_t [NUM_PORTS-1:0][NUM_PLANES-1:0]                out_side_d;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][   BEAT_W-1:0] out_data_d;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                collision;

  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                out_valid_q;
  side_t [NUM_PORTS-1:0][NUM_PLANES-1:0]                out_side_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][   BEAT_W-1:0] out_data_q;

  // Input registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          in_valid_q[i][p] <= plane_i[i][p].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        in_dest_q[i][p] <= plane_i[i][p].dest[NUM_PORTS-1:0];
        in_side_q[i][p] <= '{
            sop: plane_i[i][p].sop,
            first: plane_i[i][p].first,
            poison: plane_i[i][p].poison,
            bank: plane_i[i][p].bank,
            cls: plane_i[i][p].cls
        };
        in_data_q[i][p] <= plane_i[i][p].data;
      end
    end
  end

  // Select matrix, one column per output and plane
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          select[j][p][i] = in_valid_q[i][p] && in_dest_q[i][p][j];
        end
      end
    end
  end

  // AND-OR replication onto every selected output
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        out_valid_d[j][p] = |select[j][p];
        out_side_d[j][p]  = '0;
        out_data_d[j][p]  = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          out_side_d[j][p] = out_side_d[j][p] | ({SIDE_W{select[j][p][i]}} & in_side_q[i][p]);
          out_data_d[j][p] = out_data_d[j][p] | ({BEAT_W{select[j][p][i]}} & in_data_q[i][p]);
        end
        collision[j][p] = (select[j][p] & (select[j][p] - 1'b1)) != '0;
      end
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_side_q <= out_side_d;
    out_data_q <= out_data_d;
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        egress_o[j][p] = '{
            valid: out_valid_q[j][p],
            sop: out_side_q[j][p].sop,
            first: out_side_q[j][p].first,
            poison: out_side_q[j][p].poison,
            bank: out_side_q[j][p].bank,
            cls: out_side_q[j][p].cls,
            data: out_data_q[j][p]
        };
      end
    end
  end

  // One input per output and plane
  `EMB_ASSERT(a_no_collision, collision == '0)

  // Destination bits beyond the port count stay clear
  if (NUM_PORTS < MAX_PORTS) begin : g_dest_range
    logic [NUM_PORTS-1:0][NUM_PLANES-1:0] dest_out_of_range;

    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          dest_out_of_range[i][p] = plane_i[i][p].valid
              && (plane_i[i][p].dest[MAX_PORTS-1:NUM_PORTS] != '0);
        end
      end
    end

    `EMB_ASSERT(a_dest_in_range, dest_out_of_range == '0)
  end

  // Every valid beat reaches some output
  logic [NUM_PORTS-1:0][NUM_PLANES-1:0] dest_empty;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        dest_empty[i][p] = in_valid_q[i][p] && (in_dest_q[i][p] == '0);
      end
    end
  end

  `EMB_ASSERT(a_dest_not_empty, dest_empty == '0)

`ifndef SYNTHESIS
  // Every copy of a beat reaches each output of its mask two cycles after it
  // was sent, with its data and sideband, and no output shows a beat that
  // no input sent
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                sent_valid_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][NUM_PORTS-1:0] sent_dest_q;
  side_t [NUM_PORTS-1:0][NUM_PLANES-1:0]                sent_side_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0][   BEAT_W-1:0] sent_data_q;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                copy_lost;
  logic  [NUM_PORTS-1:0][NUM_PLANES-1:0]                copy_invented;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= '0;
    end else begin
      sent_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sent_dest_q <= in_dest_q;
    sent_side_q <= in_side_q;
    sent_data_q <= in_data_q;
  end

  always_comb begin
    copy_lost = '0;
    copy_invented = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        logic sent;
        sent = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (sent_valid_q[i][p] && sent_dest_q[i][p][j]) begin
            sent = 1'b1;
            if (!out_valid_q[j][p] || (out_data_q[j][p] != sent_data_q[i][p]) ||
                (out_side_q[j][p] != sent_side_q[i][p])) begin
              copy_lost[j][p] = 1'b1;
            end
          end
        end
        copy_invented[j][p] = out_valid_q[j][p] && !sent;
      end
    end
  end

  `EMB_ASSERT(a_copy_arrives, copy_lost == '0)
  `EMB_ASSERT(a_no_invented_copy, copy_invented == '0)
`endif

endmodule
