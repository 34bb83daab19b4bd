// One registered 18 x 18 digit product of the base-conversion lanes
//
// The multiply-accumulate array and the final reduction build every product
// from these digit products, so synthesis can treat the multiplier as one
// black box and time it once on its own.
module agt_bconv_prod
  import agt_bconv_pkg::*;
(
    input  logic                 clk_i,
    input  logic [  DIGIT_W-1:0] a_i,
    input  logic [  DIGIT_W-1:0] b_i,
    output logic [2*DIGIT_W-1:0] prod_o
);

  always_ff @(posedge clk_i) begin
    prod_o <= (2 * DIGIT_W)'(a_i) * (2 * DIGIT_W)'(b_i);
  end

endmodule
