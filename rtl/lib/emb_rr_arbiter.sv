// Round-robin choice from a pointer

`include "emb_assert.svh"

module emb_rr_arbiter #(
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] request_i,
    input  logic [IDX_W-1:0] pointer_i,
    output logic             grant_valid_o,
    output logic [IDX_W-1:0] grant_index_o,
    output logic [WIDTH-1:0] grant_onehot_o
);

  logic [WIDTH-1:0] upper_mask;
  logic [WIDTH-1:0] upper_request;
  logic [WIDTH-1:0] upper_first;
  logic [WIDTH-1:0] lower_first;

  // Requests at or above the pointer win first
  always_comb begin
    for (int index = 0; index < WIDTH; index++) begin
      upper_mask[index] = (index >= int'(pointer_i));
    end
  end

  assign upper_request = request_i & upper_mask;
  assign upper_first = upper_request & (~upper_request + 1'b1);
  assign lower_first = request_i & (~request_i + 1'b1);

  assign grant_onehot_o = (|upper_request) ? upper_first : lower_first;
  assign grant_valid_o = |request_i;

  // Encode the winner
  always_comb begin
    grant_index_o = '0;
    for (int index = 0; index < WIDTH; index++) begin
      if (grant_onehot_o[index]) begin
        grant_index_o = IDX_W'(index);
      end
    end
  end

  // One winner, and only a requester
  always_comb begin
    `EMB_ASSERT_COMB(a_onehot, $onehot0(grant_onehot_o))
    `EMB_ASSERT_COMB(a_requester, (grant_onehot_o & ~request_i) == '0)
  end

endmodule
