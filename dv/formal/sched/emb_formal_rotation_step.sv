// Class rotation step of one pair

module emb_formal_rotation_step
  import emb_pkg::*;
#(
    // A proof that has proved this step elsewhere may assume it instead
    parameter bit LEMMA = 1'b0
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic  [ PORT_W-1:0] output_i,
    input logic  [CLASS_W-1:0] cls_i,
    input logic                flush_i,
    // The class is promoted, and eligible at an issue in this cycle
    input logic                promoted_i,
    input logic                eligible_i,
    // The pair's class pointer for ties in the promoted band
    input logic  [CLASS_W-1:0] pointer_i,
    input xfer_t               grant_i
);

  logic pair_issue;
  logic chosen;

  assign pair_issue = grant_i.matched && (grant_i.output_port == output_i) && (grant_i.count != 2'd0);
  assign chosen = grant_i.cls == cls_i;

  // Count the issues of the pair that passed over the class while it was eligible, since it
  // was last chosen or last found not eligible at an issue
  logic [2:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (flush_i || !promoted_i) begin
      passed_q <= '0;
    end else if (pair_issue) begin
      passed_q <= (eligible_i && !chosen) ? passed_q + 1'b1 : 3'd0;
    end
  end

  // Each pass brings the pointer strictly closer to the class, so the fourth issue takes it
  logic [CLASS_W-1:0] distance;
  logic               late;
  logic               distance_ok;

  assign distance = cls_i - pointer_i;
  assign late = pair_issue && eligible_i && !chosen && (passed_q == 3'd3);
  assign distance_ok = (4'(passed_q) + 4'(distance)) <= 4'd3;

  if (LEMMA) begin : g_lemma
    always @(posedge clk_i) begin
      if (rst_ni) begin
        l_class_rotation : assume (!late);
        l_rotation_distance : assume (distance_ok);
      end
    end
  end else begin : g_proof
    always @(posedge clk_i) begin
      if (rst_ni) begin
        a_class_rotation : assert (!late);
        a_rotation_distance : assert (distance_ok);
        c_class_after_others : cover (pair_issue && eligible_i && chosen && (passed_q == 3'd3));
      end
    end
  end

endmodule
