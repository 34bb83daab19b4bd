// Cover points of the element-wise multiplier, bound into agt_alu_lanes
module agt_cover_alu
  import agt_pkg::*;
  import agt_alu_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      valid_i,
    input agt_coef_t q_i,
    input lane_vec_t a_i,
    input lane_vec_t b_i
);

  // Largest NTT-friendly prime below 2^36 at N = 2^16, the same at N = 2^14
  localparam agt_coef_t LARGEST_Q = 36'd68718428161;

  logic top_squared;

  always_comb begin
    top_squared = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      top_squared = top_squared || ((a_i[l] == q_i - 1'b1) && (b_i[l] == q_i - 1'b1));
    end
  end

  // Cover points
  cov_top_squared_largest_q :
  cover property (@(posedge clk_i) rst_ni && valid_i && (q_i == LARGEST_Q) && top_squared);
  cov_top_squared :
  cover property (@(posedge clk_i) rst_ni && valid_i && top_squared);

endmodule

bind agt_alu_lanes agt_cover_alu u_cover_alu (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid2_q),
    .q_i    (late2_q.q),
    .a_i    (sum2_q),
    .b_i    (factor2_q)
);
