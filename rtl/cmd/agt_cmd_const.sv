// Constant reads for the sequencers
//
// The sequencers share the constant port of agt_param through a round-robin
// arbiter and one request register. Responses come back in request order, so
// a FIFO of requester numbers routes each one to its sequencer.
module agt_cmd_const
  import agt_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 8
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic      [SEQS-1:0] req_i,
    input  agt_slot_t [SEQS-1:0] slot_i,
    input  agt_limb_t [SEQS-1:0] limb_i,
    output logic      [SEQS-1:0] gnt_o,
    output logic                 const_req_valid_o,
    input  logic                 const_req_ready_i,
    output agt_slot_t            const_req_slot_o,
    output agt_limb_t            const_req_limb_o,
    input  logic                 const_rsp_valid_i,
    output logic      [SEQS-1:0] rsp_valid_o
);

  localparam int unsigned SEQ_W = (SEQS > 1) ? $clog2(SEQS) : 1;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  typedef logic [SEQ_W-1:0] seq_idx_t;

  logic [SEQS-1:0] arb_gnt;
  seq_idx_t arb_idx;
  logic arb_any;
  logic load;
  logic order_ready;
  logic order_valid;
  seq_idx_t order_head;
  logic [ORDER_CNT_W-1:0] order_count;
  logic req_valid_q;
  agt_slot_t req_slot_q;
  agt_limb_t req_limb_q;

  assign load  = arb_any && (!req_valid_q || const_req_ready_i) && order_ready;
  assign gnt_o = load ? arb_gnt : '0;

  agt_rr_arb #(
      .N(SEQS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(load),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (arb_any)
  );

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (const_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_slot_q <= slot_i[arb_idx];
      req_limb_q <= limb_i[arb_idx];
    end
  end

  assign const_req_valid_o = req_valid_q;
  assign const_req_slot_o  = req_slot_q;
  assign const_req_limb_o  = req_limb_q;

  // Response routing
  agt_fifo #(
      .T    (seq_idx_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (order_ready),
      .in_i       (arb_idx),
      .out_valid_o(order_valid),
      .out_ready_i(const_rsp_valid_i),
      .out_o      (order_head),
      .count_o    (order_count)
  );

  always_comb begin
    rsp_valid_o = '0;
    if (const_rsp_valid_i) begin
      rsp_valid_o[order_head] = 1'b1;
    end
  end

  // The routing needs only the head of the order FIFO
  logic unused_count;
  assign unused_count = ^order_count;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   const_req_valid_o && !const_req_ready_i |=>
                   const_req_valid_o && $stable(
      {const_req_slot_o, const_req_limb_o}
  ))
  else $error("agt_cmd_const request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_rsp_valid_i |-> order_valid)
  else $error("agt_cmd_const response without a request");
`endif

endmodule
