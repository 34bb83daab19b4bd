// Round-robin arbiter
//
// The grant is combinational from the requests. The priority pointer moves past
// the granted requester only when the caller reports that the grant was used,
// so a requester that is held off by the consumer keeps its turn.
module agt_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             valid_o
);

  logic [IDX_W-1:0] prio_q;

  // Pick the first request at or after the pointer, else the lowest one. The
  // lowest set bit comes from one add rather than a scan, because a scan maps
  // to a chain as long as N.
  logic [N-1:0] upper;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      upper[index] = index >= 32'(prio_q);
    end
  end

  assign upper_req = req_i & upper;
  assign pick = (upper_req != '0) ? upper_req : req_i;
  assign gnt_o = pick & (~pick + N'(1));

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (gnt_o[index]) begin
        gnt_idx_o = gnt_idx_o | IDX_W'(index);
      end
    end
  end

  assign valid_o = |req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (advance_i && valid_o) begin
      prio_q <= (gnt_idx_o == IDX_W'(N - 1)) ? '0 : gnt_idx_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("agt_rr_arb grant not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("agt_rr_arb grant without request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) == (|gnt_o))
  else $error("agt_rr_arb request left ungranted");
  if (N != (1 << IDX_W)) begin : g_prio_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(prio_q) < N)
    else $error("agt_rr_arb pointer out of range");
  end
`endif

endmodule
