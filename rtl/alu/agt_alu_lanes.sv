// Arithmetic lanes of the element-wise unit
//
// Every subop runs through the same five steps, a modular add, a second
// modular add, a Barrett multiply, a third modular add and a second Barrett
// multiply, so all results leave in order after a fixed latency. A step that
// a subop does not need adds zero or multiplies by one. RED splits its input
// at bit s - 1 of the modulus, brings the upper part below q with the two adds
// and folds it back as a multiply by 2^(s-1) plus the lower part less c1.
// The drop mark of a chunk whose stream data failed travels alongside.
module agt_alu_lanes
  import agt_pkg::*;
  import agt_alu_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      valid_i,
    input  arith_t    arith_i,
    input  lane_vec_t a_i,
    input  lane_vec_t b_i,
    input  lane_vec_t c_i,
    output logic      valid_o,
    output logic      drop_o,
    output lane_vec_t r_o
);

  localparam int unsigned WIDE_W = COEF_W + 2;

  typedef logic [WIDE_W-1:0] wide_t;

  // (x + y) mod q or (x - y) mod q with both candidates formed side by side,
  // for x + y below 2q or x and y below q
  function automatic agt_coef_t mod_add_sub(input agt_coef_t x, input agt_coef_t y,
                                            input logic subtract, input agt_coef_t q);
    wide_t y_term;
    wide_t q_term;
    wide_t first;
    wide_t second;
    logic  take_second;
    y_term = subtract ? ~wide_t'(y) : wide_t'(y);
    q_term = subtract ? wide_t'(q) : ~wide_t'(q);
    first = wide_t'(x) + y_term + wide_t'(subtract);
    second = wide_t'(x) + y_term + q_term + wide_t'(1);
    take_second = subtract ? first[WIDE_W-1] : !second[WIDE_W-1];
    return take_second ? COEF_W'(second) : COEF_W'(first);
  endfunction

  // First add: operands of each subop
  logic valid1_q;
  arith_t arith1_q;
  lane_vec_t sum1_q;
  lane_vec_t factor1_q;
  lane_vec_t addend1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    arith1_q <= arith_i;
    for (int unsigned l = 0; l < LANES; l++) begin
      agt_coef_t x;
      agt_coef_t y;
      logic subtract;
      agt_coef_t upper;
      agt_coef_t lower;
      wide_t upper_less;
      x = a_i[l];
      y = '0;
      subtract = 1'b0;
      upper = a_i[l] >> (arith_i.qbits - 1'b1);
      lower = a_i[l] & ((agt_coef_t'(1) << (arith_i.qbits - 1'b1)) - 1'b1);
      upper_less = wide_t'(upper) - (wide_t'(arith_i.q) << 1);
      factor1_q[l] <= agt_coef_t'(1);
      addend1_q[l] <= '0;
      case (arith_i.op)
        ALU_ADD:  y = b_i[l];
        ALU_SUB: begin
          y = b_i[l];
          subtract = 1'b1;
        end
        ALU_RESCALE: begin
          y = b_i[l];
          subtract = 1'b1;
          factor1_q[l] <= arith_i.consts[0];
        end
        ALU_NEG: begin
          x = '0;
          y = a_i[l];
          subtract = 1'b1;
        end
        ALU_ADDC: y = arith_i.consts[1];
        ALU_MUL:  factor1_q[l] <= b_i[l];
        ALU_MULC: factor1_q[l] <= arith_i.consts[0];
        ALU_MAC: begin
          factor1_q[l] <= b_i[l];
          addend1_q[l] <= c_i[l];
        end
        ALU_MULADDC: begin
          factor1_q[l] <= arith_i.consts[2];
          addend1_q[l] <= arith_i.consts[1];
        end
        ALU_MODSWITCH: begin
          x = b_i[l];
          factor1_q[l] <= arith_i.consts[2];
          addend1_q[l] <= a_i[l];
        end
        ALU_RED: begin
          factor1_q[l] <= agt_coef_t'(1) << (arith_i.qbits - 1'b1);
          addend1_q[l] <= lower;
        end
        default:  ;
      endcase

      // The upper part of a RED input is below 4q; take it below 2q here
      if (arith_i.op == ALU_RED) begin
        sum1_q[l] <= upper_less[WIDE_W-1] ? upper : COEF_W'(upper_less);
      end else begin
        sum1_q[l] <= mod_add_sub(x, y, subtract, arith_i.q);
      end
    end
  end

  // Second add: the last step of the RED reduction, and RED's lower part less c1
  logic valid2_q;
  arith_late_t late2_q;
  lane_vec_t sum2_q;
  lane_vec_t factor2_q;
  lane_vec_t addend2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    late2_q.subtract <= (arith1_q.op == ALU_MODSWITCH);
    late2_q.q <= arith1_q.q;
    late2_q.mu <= arith1_q.mu;
    late2_q.qbits <= arith1_q.qbits;
    late2_q.factor <= (arith1_q.op == ALU_MODSWITCH) ? arith1_q.consts[0] : agt_coef_t'(1);
    late2_q.drop <= arith1_q.drop;
    factor2_q <= factor1_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      sum2_q[l] <= mod_add_sub(sum1_q[l], '0, 1'b0, arith1_q.q);
      if (arith1_q.op == ALU_RED) begin
        addend2_q[l] <= mod_add_sub(addend1_q[l], arith1_q.consts[1], 1'b1, arith1_q.q);
      end else begin
        addend2_q[l] <= addend1_q[l];
      end
    end
  end

  // First multiply
  first_side_t first_side;
  first_side_t first_side_out;
  logic first_valid;
  lane_vec_t first_product;

  assign first_side.ctl = late2_q;
  assign first_side.addend = addend2_q;

  agt_mulred #(
      .LANES         (LANES),
      .side_t        (first_side_t),
      .CHECK_OPERANDS(1'b0)
  ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid2_q),
      .side_i (first_side),
      .q_i    (late2_q.q),
      .mu_i   (late2_q.mu),
      .qbits_i(late2_q.qbits),
      .a_i    (sum2_q),
      .b_i    (factor2_q),
      .valid_o(first_valid),
      .side_o (first_side_out),
      .r_o    (first_product)
  );

  // Third add: MAC, MULADDC and RED add the addend, MODSWITCH subtracts the
  // product from it
  logic valid3_q;
  agt_coef_t q3_q;
  agt_mu_t mu3_q;
  qbits_t qbits3_q;
  agt_coef_t factor3_q;
  logic drop3_q;
  lane_vec_t sum3_q;
  lane_vec_t factor3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= first_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    q3_q <= first_side_out.ctl.q;
    mu3_q <= first_side_out.ctl.mu;
    qbits3_q <= first_side_out.ctl.qbits;
    factor3_q <= first_side_out.ctl.factor;
    drop3_q <= first_side_out.ctl.drop;
    for (int unsigned l = 0; l < LANES; l++) begin
      agt_coef_t x;
      agt_coef_t y;
      x = first_side_out.ctl.subtract ? first_side_out.addend[l] : first_product[l];
      y = first_side_out.ctl.subtract ? first_product[l] : first_side_out.addend[l];
      sum3_q[l] <= mod_add_sub(x, y, first_side_out.ctl.subtract, first_side_out.ctl.q);
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      factor3[l] = factor3_q;
    end
  end

  // Second multiply
  agt_mulred #(
      .LANES         (LANES),
      .CHECK_OPERANDS(1'b0)
  ) u_second (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid3_q),
      .side_i (drop3_q),
      .q_i    (q3_q),
      .mu_i   (mu3_q),
      .qbits_i(qbits3_q),
      .a_i    (sum3_q),
      .b_i    (factor3),
      .valid_o(valid_o),
      .side_o (drop_o),
      .r_o    (r_o)
  );

`ifndef SYNTHESIS
  // A table constant at or above q gives an undefined result without a fault,
  // so the operand checks hold only for subops whose constants are reduced
  logic consts_reduced;
  // Stage 2 is two cycles after the input, stage 3 eleven, past the first multiply
  logic [10:0] consts_reduced_q;
  logic operands_reduced;
  logic second_reduced;

  always_comb begin
    logic [2:0] used;
    unique case (arith_i.op)
      ALU_RESCALE, ALU_MULC: used = 3'b001;
      ALU_ADDC, ALU_RED:     used = 3'b010;
      ALU_MULADDC:           used = 3'b110;
      ALU_MODSWITCH:         used = 3'b101;
      default:               used = 3'b000;
    endcase
    consts_reduced = 1'b1;
    for (int unsigned k = 0; k < 3; k++) begin
      consts_reduced = consts_reduced && (!used[k] || arith_i.consts[k] < arith_i.q);
    end
  end

  always_ff @(posedge clk_i) begin
    consts_reduced_q <= {consts_reduced_q[9:0], consts_reduced};
  end

  always_comb begin
    operands_reduced = 1'b1;
    second_reduced   = (factor3_q < q3_q);
    for (int unsigned l = 0; l < LANES; l++) begin
      operands_reduced = operands_reduced && (sum2_q[l] < late2_q.q)
          && (factor2_q[l] < late2_q.q) && (addend2_q[l] < late2_q.q);
      second_reduced = second_reduced && (sum3_q[l] < q3_q);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid2_q && consts_reduced_q[1] |-> operands_reduced)
  else $error("agt_alu_lanes operand not reduced after the second add");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid3_q && consts_reduced_q[10] |-> second_reduced)
  else $error("agt_alu_lanes operand not reduced before the second multiply");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> arith_i.op <= ALU_MODSWITCH)
  else $error("agt_alu_lanes unknown subop");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> arith_i.qbits >= QBITS_W'(18))
  else $error("agt_alu_lanes modulus below 2^17");
`endif

endmodule
