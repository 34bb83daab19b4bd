// View of the ASAP7 flip-flop with asynchronous set and reset, for the NTT job in Verilator
//
// The platform's model of this cell is built on sequential UDP tables, which
// our simulator for cocotb does not read. This view follows the table of the
// platform's model: SETN low wins and drives QN low, RESETN low drives QN
// high, and otherwise QN takes the inverse of D at the rising clock. The
// flow's own dff.v covers the flip-flops without reset, and Icarus runs the
// platform's models unchanged.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
