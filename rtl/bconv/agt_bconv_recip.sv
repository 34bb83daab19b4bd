// Reciprocal of an output modulus for the final reduction
//
// Computes floor(2^(s+43) / p), with s the bit length of p, by restoring
// division at one quotient bit per cycle. The reciprocal has exactly 44 bits
// for every modulus of 18 to 36 bits and is ready 45 cycles after start.
module agt_bconv_recip
  import agt_pkg::*;
  import agt_bconv_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  agt_coef_t        modulus_i,
    output logic             busy_o,
    output logic             done_o,
    output agt_bconv_recip_t recip_o,
    output agt_bconv_qbits_t qbits_o
);

  localparam int unsigned STEP_W = $clog2(RECIP_W + 1);

  typedef logic [COEF_W:0] wide_t;

  function automatic agt_bconv_qbits_t bit_length(input agt_coef_t value);
    agt_bconv_qbits_t length;
    length = '0;
    for (int unsigned b = 0; b < COEF_W; b++) begin
      if (value[b]) begin
        length = QBITS_W'(b + 1);
      end
    end
    return length;
  endfunction

  logic             [STEP_W-1:0] step_q;
  logic                          busy_q;
  logic                          done_q;
  agt_coef_t                     modulus_q;
  wide_t                         rem_q;
  agt_bconv_recip_t              recip_q;
  agt_bconv_qbits_t              qbits_q;
  agt_bconv_qbits_t              start_qbits;
  wide_t                         doubled;
  wide_t                         trial;
  logic                          fits;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        step_q <= '0;
        busy_q <= 1'b1;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == STEP_W'(RECIP_W - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Long division of 2^(s+43), whose top s bits are 2^(s-1) < p
  assign start_qbits = bit_length(modulus_i);
  assign doubled = {rem_q[COEF_W-1:0], 1'b0};
  assign trial = doubled - wide_t'(modulus_q);
  assign fits = doubled >= wide_t'(modulus_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      modulus_q <= modulus_i;
      qbits_q <= start_qbits;
      rem_q <= wide_t'(1) << (start_qbits - 1'b1);
      recip_q <= '0;
    end else if (busy_q) begin
      rem_q   <= fits ? trial : doubled;
      recip_q <= {recip_q[RECIP_W-2:0], fits};
    end
  end

  assign busy_o  = busy_q;
  assign done_o  = done_q;
  assign recip_o = recip_q;
  assign qbits_o = qbits_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("agt_bconv_recip started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> modulus_i[0] && modulus_i > agt_coef_t'(1 << 17))
  else $error("agt_bconv_recip modulus must be odd and above 2^17");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> rem_q < wide_t'(modulus_q))
  else $error("agt_bconv_recip remainder not below the modulus");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> recip_q[RECIP_W-1])
  else $error("agt_bconv_recip reciprocal lacks its top bit");
`endif

endmodule
