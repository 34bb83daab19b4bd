// Barrett modular multiplier, eight register stages
//
// Every lane returns a*b mod q for residues below q, with q odd and below
// 2^36, mu = floor(2^(2s) / q) and s the bit length of q. The lanes of one
// instance share q, mu and s, and the side-band travels with the valid bit.
// Each stage holds one split multiply or one wide add: the product, the
// quotient estimate floor(floor(x / 2^(s-1)) * mu / 2^(s+1)) and the low bits
// of its product with q, and then x - u*q, which lies below 3q.
module agt_mulred
  import agt_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter type side_t = logic,
    // Clear where the specification lets an operand reach q, as in the
    // unchecked table records of the element-wise unit
    parameter bit CHECK_OPERANDS = 1'b1,
    localparam int unsigned QBITS_W = $clog2(COEF_W + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  side_t                   side_i,
    input  agt_coef_t               q_i,
    input  agt_mu_t                 mu_i,
    input  logic      [QBITS_W-1:0] qbits_i,
    input  agt_coef_t [  LANES-1:0] a_i,
    input  agt_coef_t [  LANES-1:0] b_i,
    output logic                    valid_o,
    output side_t                   side_o,
    output agt_coef_t [  LANES-1:0] r_o
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned HALF_W = COEF_W / 2;
  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam int unsigned EST_W = COEF_W + 1;
  localparam int unsigned EST_HALF_W = 19;
  localparam int unsigned EST_PROD_W = EST_W + MU_W;
  localparam int unsigned REM_W = COEF_W + 2;

  typedef logic [2*HALF_W-1:0] half_prod_t;
  typedef logic [2*EST_HALF_W-1:0] est_prod_t;
  typedef logic [REM_W-1:0] rem_t;

  function automatic agt_coef_t reduce(input rem_t rem, input agt_coef_t q);
    if (rem >= (rem_t'(q) << 1)) begin
      return COEF_W'(rem - (rem_t'(q) << 1));
    end else if (rem >= rem_t'(q)) begin
      return COEF_W'(rem - rem_t'(q));
    end
    return COEF_W'(rem);
  endfunction

  // Shared constants and side-band
  logic      [STAGES-1:0]              valid_q;
  side_t     [STAGES-1:0]              side_q;
  agt_coef_t [STAGES-1:0]              q_q;
  agt_mu_t   [       2:0]              mu_q;
  logic      [       4:0][QBITS_W-1:0] qbits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q  <= {side_q[STAGES-2:0], side_i};
    q_q     <= {q_q[STAGES-2:0], q_i};
    mu_q    <= {mu_q[1:0], mu_i};
    qbits_q <= {qbits_q[3:0], qbits_i};
  end

  assign valid_o = valid_q[STAGES-1];
  assign side_o  = side_q[STAGES-1];

  // Lanes, one stage per register
  half_prod_t [3:0] prod_part_q[LANES];
  logic [PROD_W-1:0] prod_q[LANES];
  rem_t [7:3] prod_low_q[LANES];
  logic [EST_W-1:0] est_q[LANES];
  est_prod_t [3:0] est_part_q[LANES];
  logic [EST_PROD_W-1:0] est_prod_q[LANES];
  agt_coef_t quot_q[LANES];
  rem_t [3:0] back_part_q[LANES];
  agt_coef_t result_q[LANES];

  // Product halves
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      prod_part_q[l][0] <= half_prod_t'(a_i[l][HALF_W-1:0]) * half_prod_t'(b_i[l][HALF_W-1:0]);
      prod_part_q[l][1] <= half_prod_t'(a_i[l][HALF_W-1:0]) * half_prod_t'(b_i[l][COEF_W-1:HALF_W]);
      prod_part_q[l][2] <= half_prod_t'(a_i[l][COEF_W-1:HALF_W]) * half_prod_t'(b_i[l][HALF_W-1:0]);
      prod_part_q[l][3] <= half_prod_t'(a_i[l][COEF_W-1:HALF_W])
          * half_prod_t'(b_i[l][COEF_W-1:HALF_W]);
    end
  end

  // Product
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      prod_q[l] <= PROD_W'(prod_part_q[l][0]) + (PROD_W'(prod_part_q[l][1]) << HALF_W)
          + (PROD_W'(prod_part_q[l][2]) << HALF_W) + (PROD_W'(prod_part_q[l][3]) << COEF_W);
    end
  end

  // Estimate input, floor(x / 2^(s-1)), and the low product bits carried along
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      est_q[l] <= EST_W'(prod_q[l] >> (qbits_q[1] - 1'b1));
      prod_low_q[l] <= {prod_low_q[l][6:3], prod_q[l][REM_W-1:0]};
    end
  end

  // Estimate times mu, in halves
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      est_part_q[l][0] <= est_prod_t'(est_q[l][EST_HALF_W-1:0])
          * est_prod_t'(mu_q[2][EST_HALF_W-1:0]);
      est_part_q[l][1] <= est_prod_t'(est_q[l][EST_HALF_W-1:0])
          * est_prod_t'(mu_q[2][MU_W-1:EST_HALF_W]);
      est_part_q[l][2] <= est_prod_t'(est_q[l][EST_W-1:EST_HALF_W])
          * est_prod_t'(mu_q[2][EST_HALF_W-1:0]);
      est_part_q[l][3] <= est_prod_t'(est_q[l][EST_W-1:EST_HALF_W])
          * est_prod_t'(mu_q[2][MU_W-1:EST_HALF_W]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      est_prod_q[l] <= EST_PROD_W'(est_part_q[l][0])
          + (EST_PROD_W'(est_part_q[l][1]) << EST_HALF_W)
          + (EST_PROD_W'(est_part_q[l][2]) << EST_HALF_W)
          + (EST_PROD_W'(est_part_q[l][3]) << (2 * EST_HALF_W));
    end
  end

  // Quotient estimate, floor(. / 2^(s+1)), below q
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      quot_q[l] <= COEF_W'(est_prod_q[l] >> (qbits_q[4] + 1'b1));
    end
  end

  // Low bits of quotient times q; only the remainder width matters
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      back_part_q[l][0] <= rem_t'(quot_q[l][HALF_W-1:0]) * rem_t'(q_q[5][HALF_W-1:0]);
      back_part_q[l][1] <= (rem_t'(quot_q[l][HALF_W-1:0]) * rem_t'(q_q[5][COEF_W-1:HALF_W]))
          << HALF_W;
      back_part_q[l][2] <= (rem_t'(quot_q[l][COEF_W-1:HALF_W]) * rem_t'(q_q[5][HALF_W-1:0]))
          << HALF_W;
      back_part_q[l][3] <= rem_t'(quot_q[l][HALF_W+1:HALF_W] * q_q[5][HALF_W+1:HALF_W]) << COEF_W;
    end
  end

  // Remainder below 3q, then at most two subtractions of q
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      result_q[l] <= reduce(
          prod_low_q[l][7] - back_part_q[l][0] - back_part_q[l][1]
          - back_part_q[l][2] - back_part_q[l][3],
          q_q[6]
      );
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      r_o[l] = result_q[l];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> q_i[0] && !$isunknown(q_i))
  else $error("agt_mulred modulus must be odd");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> qbits_i >= QBITS_W'(2) && (q_i >> qbits_i) == '0 && q_i[qbits_i-1'b1])
  else $error("agt_mulred bit length does not match the modulus");
  logic inputs_reduced;
  logic outputs_reduced;
  logic [STAGES-1:0] reduced_q;

  always_comb begin
    inputs_reduced  = 1'b1;
    outputs_reduced = 1'b1;
    for (int unsigned l = 0; l < LANES; l++) begin
      inputs_reduced  = inputs_reduced && (a_i[l] < q_i) && (b_i[l] < q_i);
      outputs_reduced = outputs_reduced && (r_o[l] < q_q[STAGES-1]);
    end
  end

  // Results are bounded only for reduced operands
  always_ff @(posedge clk_i) begin
    reduced_q <= {reduced_q[STAGES-2:0], inputs_reduced};
  end

  if (CHECK_OPERANDS) begin : g_operand_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> inputs_reduced)
    else $error("agt_mulred operand not reduced");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && reduced_q[STAGES-1] |-> outputs_reduced)
  else $error("agt_mulred result not reduced");
`endif

endmodule
