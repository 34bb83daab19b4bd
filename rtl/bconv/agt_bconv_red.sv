// Final reduction of the base-conversion sums
//
// Every lane returns x mod p for a sum x below 48 * 2^36 * p. The quotient
// estimate is floor(floor(x / 2^(s-1)) * m / 2^44) with m = floor(2^(s+43) / p),
// which lies at most two below the true quotient, so x minus the estimate
// times p is below 3p and two trial subtractions finish it. Each stage holds
// one split multiply or one wide add.
module agt_bconv_red
  import agt_pkg::*;
  import agt_bconv_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  side_t                side_i,
    input  agt_bconv_red_const_t const_i,
    input  agt_bconv_sums_t      sums_i,
    output logic                 valid_o,
    output side_t                side_o,
    output agt_bconv_coefs_t     coefs_o
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned DIGITS = 3;
  localparam int unsigned PART_W = 2 * DIGIT_W;
  localparam int unsigned DIAG_W = PART_W + 2;
  localparam int unsigned LOW_W = 3 * DIGIT_W + 2;
  localparam int unsigned EST_W = QUOT_W + RECIP_W + 1;
  localparam int unsigned TOP_W = 2;

  typedef logic [PART_W-1:0] part_t;
  typedef logic [DIAG_W-1:0] diag_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [EST_W-1:0] est_t;
  typedef logic [QUOT_W-1:0] quot_t;
  typedef logic [REM_W-1:0] rem_t;

  // Digit d of the estimate input and of the reciprocal
  function automatic part_t quot_digit(input quot_t value, input int unsigned d);
    return part_t'(value >> (d * DIGIT_W)) & part_t'((1 << DIGIT_W) - 1);
  endfunction

  function automatic part_t recip_digit(input agt_bconv_recip_t value, input int unsigned d);
    return part_t'(value >> (d * DIGIT_W)) & part_t'((1 << DIGIT_W) - 1);
  endfunction

  // Constants and side-band travel with the data
  logic [STAGES-1:0] valid_q;
  side_t [STAGES-1:0] side_q;
  agt_bconv_red_const_t [STAGES-1:0] const_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q  <= {side_q[STAGES-2:0], side_i};
    const_q <= {const_q[STAGES-2:0], const_i};
  end

  assign valid_o = valid_q[STAGES-1];
  assign side_o  = side_q[STAGES-1];

  // Lanes. The arrays are packed because Yosys reads an unpacked array
  // written in a loop as a memory with one write port per lane.
  agt_bconv_acc_t [POSITIONS-1:0] sum_q;
  quot_t [POSITIONS-1:0] shifted_q;
  rem_t [POSITIONS-1:0][STAGES-1:2] low_q;
  part_t [POSITIONS-1:0][DIGITS-1:0][DIGITS-1:0] est_part_q;
  diag_t [POSITIONS-1:0][2*DIGITS-2:0] diag_q;
  low_t [POSITIONS-1:0] est_low_q;
  low_t [POSITIONS-1:0] est_high_q;
  quot_t [POSITIONS-1:0] quot_q;
  part_t [POSITIONS-1:0][2:0] back_part_q;
  rem_t [POSITIONS-1:0] back_top_q;
  rem_t [POSITIONS-1:0][3:0] back;
  rem_t [POSITIONS-1:0] rem_q;
  agt_coef_t [POSITIONS-1:0] result_q;

  // Input
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      sum_q[k] <= sums_i[k];
    end
  end

  // floor(x / 2^(s-1)), and the low bits of x carried along
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      shifted_q[k] <= QUOT_W'(sum_q[k] >> (const_q[0].qbits - 1'b1));
      low_q[k] <= {low_q[k][STAGES-2:2], sum_q[k][REM_W-1:0]};
    end
  end

  // Estimate times reciprocal, in 18-bit digits
  for (genvar k = 0; k < POSITIONS; k++) begin : g_estimate
    for (genvar a = 0; a < DIGITS; a++) begin : g_quot
      for (genvar b = 0; b < DIGITS; b++) begin : g_recip
        agt_bconv_prod u_prod (
            .clk_i (clk_i),
            .a_i   (DIGIT_W'(quot_digit(shifted_q[k], a))),
            .b_i   (DIGIT_W'(recip_digit(const_q[1].recip, b))),
            .prod_o(est_part_q[k][a][b])
        );
      end
    end
  end

  // Sums along each digit weight
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      diag_q[k][0] <= diag_t'(est_part_q[k][0][0]);
      diag_q[k][1] <= diag_t'(est_part_q[k][0][1]) + diag_t'(est_part_q[k][1][0]);
      diag_q[k][2] <= diag_t'(est_part_q[k][0][2]) + diag_t'(est_part_q[k][1][1])
          + diag_t'(est_part_q[k][2][0]);
      diag_q[k][3] <= diag_t'(est_part_q[k][1][2]) + diag_t'(est_part_q[k][2][1]);
      diag_q[k][4] <= diag_t'(est_part_q[k][2][2]);
    end
  end

  // Low and high halves of the product
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      est_low_q[k] <= low_t'(diag_q[k][0]) + (low_t'(diag_q[k][1]) << DIGIT_W);
      est_high_q[k] <= low_t'(diag_q[k][2]) + (low_t'(diag_q[k][3]) << DIGIT_W)
          + (low_t'(diag_q[k][4]) << (2 * DIGIT_W));
    end
  end

  // Quotient estimate
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      est_t product;
      product = est_t'(est_low_q[k]) + (est_t'(est_high_q[k]) << (2 * DIGIT_W));
      quot_q[k] <= QUOT_W'(product >> RECIP_W);
    end
  end

  // Low bits of the estimate times p; the remainder is below 2^38
  for (genvar k = 0; k < POSITIONS; k++) begin : g_back
    agt_coef_t p;
    assign p = const_q[5].modulus;

    agt_bconv_prod u_low (
        .clk_i (clk_i),
        .a_i   (quot_q[k][DIGIT_W-1:0]),
        .b_i   (p[DIGIT_W-1:0]),
        .prod_o(back_part_q[k][0])
    );

    agt_bconv_prod u_cross_low (
        .clk_i (clk_i),
        .a_i   (quot_q[k][DIGIT_W-1:0]),
        .b_i   (p[COEF_W-1:DIGIT_W]),
        .prod_o(back_part_q[k][1])
    );

    agt_bconv_prod u_cross_high (
        .clk_i (clk_i),
        .a_i   (quot_q[k][2*DIGIT_W-1:DIGIT_W]),
        .b_i   (p[DIGIT_W-1:0]),
        .prod_o(back_part_q[k][2])
    );

    always_ff @(posedge clk_i) begin
      back_top_q[k] <= rem_t'(quot_q[k][DIGIT_W+TOP_W-1:DIGIT_W] * p[DIGIT_W+TOP_W-1:DIGIT_W]
          + quot_q[k][2*DIGIT_W+TOP_W-1:2*DIGIT_W] * p[TOP_W-1:0]) << (2 * DIGIT_W);
    end

    assign back[k][0] = rem_t'(back_part_q[k][0]);
    assign back[k][1] = rem_t'(back_part_q[k][1]) << DIGIT_W;
    assign back[k][2] = rem_t'(back_part_q[k][2]) << DIGIT_W;
    assign back[k][3] = back_top_q[k];
  end

  // Remainder below 3p
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      rem_q[k] <= low_q[k][7] - back[k][0] - back[k][1] - back[k][2] - back[k][3];
    end
  end

  // At most two subtractions of p
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      rem_t p;
      p = rem_t'(const_q[7].modulus);
      if (rem_q[k] >= (p << 1)) begin
        result_q[k] <= COEF_W'(rem_q[k] - (p << 1));
      end else if (rem_q[k] >= p) begin
        result_q[k] <= COEF_W'(rem_q[k] - p);
      end else begin
        result_q[k] <= COEF_W'(rem_q[k]);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      coefs_o[k] = result_q[k];
    end
  end

`ifndef SYNTHESIS
  logic sums_bounded;
  logic remainders_bounded;
  logic results_reduced;

  // The quotient estimate holds 43 bits only below 2^(s+42)
  always_comb begin
    sums_bounded = 1'b1;
    remainders_bounded = 1'b1;
    results_reduced = 1'b1;
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      sums_bounded = sums_bounded && ((sum_q[k] >> (const_q[0].qbits - 1'b1)) >> QUOT_W) == '0;
      remainders_bounded = remainders_bounded
          && (rem_q[k] < rem_t'(const_q[7].modulus) * rem_t'(3));
      results_reduced = results_reduced && (result_q[k] < const_q[8].modulus);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> const_i.qbits >= QBITS_W'(18) && const_i.qbits <= QBITS_W'(COEF_W)
                   && (const_i.modulus >> const_i.qbits) == '0
                   && const_i.modulus[const_i.qbits-1'b1])
  else $error("agt_bconv_red bit length does not match the modulus");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> sums_bounded)
  else $error("agt_bconv_red sum above its bound");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[7] |-> remainders_bounded)
  else $error("agt_bconv_red remainder not below 3p");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> results_reduced)
  else $error("agt_bconv_red result not reduced");
`endif

endmodule
