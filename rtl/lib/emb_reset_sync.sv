// Reset synchronizer

module emb_reset_sync #(
    parameter int unsigned READY_COPIES = 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    rst_no,
    output logic [READY_COPIES-1:0] ready_o
);

  logic [1:0] sync_q;
  logic [READY_COPIES-1:0] ready_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Ready copies rise with the last stage and then hold, so that no port is
  // driven by the reset tree. The hold keeps them a different function from
  // the last stage, which synthesis would otherwise merge them into.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_q | {READY_COPIES{sync_q[0]}};
    end
  end

  assign rst_no  = sync_q[1];
  assign ready_o = ready_q;

endmodule
