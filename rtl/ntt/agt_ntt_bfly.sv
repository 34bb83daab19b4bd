// Butterfly lanes for both transform directions
//
// A forward lane computes (a + w*b, a - w*b), the Cooley-Tukey butterfly. An
// inverse lane computes ((a + b)/2, (a - b)*w), the Gentleman-Sande butterfly
// with the halving of the sum done by an add and a shift and the halving of
// the difference folded into w. Both take ten cycles: a sum stage used by the
// inverse, the eight Barrett stages and a sum stage used by the forward.
module agt_ntt_bfly
  import agt_pkg::*;
#(
    parameter  int unsigned LANES   = 1,
    localparam int unsigned QBITS_W = $clog2(COEF_W + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    inverse_i,
    input  agt_coef_t               q_i,
    input  agt_mu_t                 mu_i,
    input  logic      [QBITS_W-1:0] qbits_i,
    input  agt_coef_t [  LANES-1:0] a_i,
    input  agt_coef_t [  LANES-1:0] b_i,
    input  agt_coef_t [  LANES-1:0] w_i,
    output logic                    valid_o,
    output agt_coef_t [  LANES-1:0] x_o,
    output agt_coef_t [  LANES-1:0] y_o
);

  localparam int unsigned MUL_STAGES = 8;
  localparam int unsigned SUM_W = COEF_W + 1;

  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic inverse;
    agt_coef_t q;
  } side_t;

  // Sum stage of the inverse
  logic                    pre_valid_q;
  side_t                   pre_side_q;
  agt_mu_t                 pre_mu_q;
  logic      [QBITS_W-1:0] pre_qbits_q;
  agt_coef_t [  LANES-1:0] pre_sum_q;
  agt_coef_t [  LANES-1:0] pre_diff_q;
  agt_coef_t [  LANES-1:0] pre_twiddle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pre_side_q.inverse <= inverse_i;
    pre_side_q.q <= q_i;
    pre_mu_q <= mu_i;
    pre_qbits_q <= qbits_i;
  end

  // (a + b) / 2 mod q: an odd sum takes q added below q and q taken off above
  function automatic agt_coef_t half_sum(input agt_coef_t a, input agt_coef_t b,
                                         input agt_coef_t q);
    sum_t sum;
    sum = sum_t'(a) + sum_t'(b);
    if (!sum[0]) begin
      return COEF_W'(sum >> 1);
    end else if (sum >= sum_t'(q)) begin
      return COEF_W'((sum - sum_t'(q)) >> 1);
    end
    return COEF_W'((sum + sum_t'(q)) >> 1);
  endfunction

  function automatic agt_coef_t mod_sub(input agt_coef_t a, input agt_coef_t b, input agt_coef_t q);
    sum_t diff;
    diff = sum_t'(a) - sum_t'(b);
    return diff[SUM_W-1] ? COEF_W'(diff + sum_t'(q)) : COEF_W'(diff);
  endfunction

  function automatic agt_coef_t mod_add(input agt_coef_t a, input agt_coef_t b, input agt_coef_t q);
    sum_t above;
    above = sum_t'(a) + sum_t'(b) - sum_t'(q);
    return above[SUM_W-1] ? a + b : COEF_W'(above);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      pre_twiddle_q[l] <= w_i[l];
      pre_sum_q[l] <= inverse_i ? half_sum(a_i[l], b_i[l], q_i) : a_i[l];
      pre_diff_q[l] <= inverse_i ? mod_sub(a_i[l], b_i[l], q_i) : b_i[l];
    end
  end

  // Product and the delayed sum
  logic                                  mul_valid;
  side_t                                 mul_side;
  agt_coef_t [     LANES-1:0]            mul_product;
  agt_coef_t [MUL_STAGES-1:0][LANES-1:0] sum_delay_q;

  agt_mulred #(
      .LANES (LANES),
      .side_t(side_t)
  ) u_mulred (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pre_valid_q),
      .side_i (pre_side_q),
      .q_i    (pre_side_q.q),
      .mu_i   (pre_mu_q),
      .qbits_i(pre_qbits_q),
      .a_i    (pre_diff_q),
      .b_i    (pre_twiddle_q),
      .valid_o(mul_valid),
      .side_o (mul_side),
      .r_o    (mul_product)
  );

  always_ff @(posedge clk_i) begin
    sum_delay_q <= {sum_delay_q[MUL_STAGES-2:0], pre_sum_q};
  end

  // Sum stage of the forward
  logic post_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= 1'b0;
    end else begin
      post_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (mul_side.inverse) begin
        x_o[l] <= sum_delay_q[MUL_STAGES-1][l];
        y_o[l] <= mul_product[l];
      end else begin
        x_o[l] <= mod_add(sum_delay_q[MUL_STAGES-1][l], mul_product[l], mul_side.q);
        y_o[l] <= mod_sub(sum_delay_q[MUL_STAGES-1][l], mul_product[l], mul_side.q);
      end
    end
  end

  assign valid_o = post_valid_q;

`ifndef SYNTHESIS
  logic inputs_reduced;

  always_comb begin
    inputs_reduced = 1'b1;
    for (int unsigned l = 0; l < LANES; l++) begin
      inputs_reduced = inputs_reduced && (a_i[l] < q_i) && (b_i[l] < q_i) && (w_i[l] < q_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> inputs_reduced)
  else $error("agt_ntt_bfly operand not reduced");
`endif

endmodule
