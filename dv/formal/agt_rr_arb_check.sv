// Property wrapper of agt_rr_arb
//
// Requests and the advance input are free. For each requester a shadow
// counter holds the number of used grants that went to others while its
// request was held, and a grant it used itself clears the counter. Round-robin order bounds it by N - 1, and a requester
// whose counter has reached that bound must hold the grant. With a grant used
// in every cycle, a held request is therefore granted within N cycles.
module agt_rr_arb_check #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic valid;

  agt_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  // Grants used by others while a request is held
  logic [N-1:0][WAIT_W-1:0] waits_q;

  for (genvar requester = 0; requester < N; requester++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waits_q[requester] <= '0;
      end else if (!req_i[requester] || (gnt[requester] && advance_i)) begin
        waits_q[requester] <= '0;
      end else if (advance_i && valid) begin
        waits_q[requester] <= waits_q[requester] + 1'b1;
      end
    end
  end

  logic [N-1:0] wait_bounded;

  for (genvar requester = 0; requester < N; requester++) begin : g_bound
    assign wait_bounded[requester] = (32'(waits_q[requester]) < N);
  end

`ifdef FORMAL
  logic grant_legal;
  logic index_match;
  logic [N-1:0] due_granted;

  assign grant_legal = ((gnt & (gnt - 1'b1)) == '0) && ((gnt & ~req_i) == '0)
      && ((|req_i) == (|gnt)) && (valid == (|req_i));
  assign index_match = !valid || gnt[gnt_idx];

  for (genvar requester = 0; requester < N; requester++) begin : g_due
    assign due_granted[requester] = !req_i[requester] || (32'(waits_q[requester]) != N - 1)
        || gnt[requester];
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assert property (@(posedge clk_i) !rst_ni || grant_legal);
  assert property (@(posedge clk_i) !rst_ni || index_match);
  assert property (@(posedge clk_i) !rst_ni || (&wait_bounded));
  assert property (@(posedge clk_i) !rst_ni || (&due_granted));
  cover property (@(posedge clk_i) rst_ni && req_i[N-1] && (32'(waits_q[N-1]) == N - 1));
`else
`ifndef SYNTHESIS
  // Grant one-hot and only to requesters
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("agt_rr_arb_check grant not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_i) == '0)
  else $error("agt_rr_arb_check grant without request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |req_i |-> valid && gnt[gnt_idx])
  else $error("agt_rr_arb_check request left without grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|req_i) |-> !valid && gnt == '0)
  else $error("agt_rr_arb_check grant without any request");

  // Held request granted within N used grants
  for (genvar requester = 0; requester < N; requester++) begin : g_progress
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_i[requester] && 32'(waits_q[requester]) == N - 1 |-> gnt[requester])
    else $error("agt_rr_arb_check requester %0d passed over %0d times", requester, N);
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_bounded[requester])
    else $error("agt_rr_arb_check requester %0d starved", requester);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) req_i[N-1] && 32'(waits_q[N-1]) == N - 1);
`endif
`endif

endmodule
