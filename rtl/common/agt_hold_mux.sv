// Round-robin merge of N valid/ready requests onto one port
//
// The grant is held while the port stalls it, so the output request stays
// unchanged until its handshake even when another requester with a higher
// turn arrives meanwhile.
module agt_hold_mux #(
    parameter int unsigned N = 4,
    parameter type data_t = logic,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic  [N-1:0] valid_i,
    output logic  [N-1:0] ready_o,
    input  data_t [N-1:0] data_i,
    output logic          valid_o,
    input  logic          ready_i,
    output data_t         data_o
);

  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic any;
  logic lock_q;
  logic [IDX_W-1:0] lock_idx_q;
  logic [IDX_W-1:0] pick;
  logic unused_gnt;

  agt_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (valid_i),
      .advance_i(valid_o && ready_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (any)
  );

  assign unused_gnt = ^gnt;
  assign pick = lock_q ? lock_idx_q : gnt_idx;
  assign valid_o = lock_q || any;
  assign data_o = data_i[pick];

  always_comb begin
    ready_o = '0;
    ready_o[pick] = valid_o && ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_idx_q <= '0;
    end else begin
      lock_q <= valid_o && !ready_i;
      lock_idx_q <= pick;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ))
  else $error("agt_hold_mux request changed while stalled");
`endif

endmodule
