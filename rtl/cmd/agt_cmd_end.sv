// Job end and status write-back
//
// Sequencers whose jobs have ended are granted round robin, one per cycle and
// only when the status write register is free. The grant frees the partition,
// releases the slot reference and pulses job_end a cycle later, and sends the
// status word. The write response is matched to its job slot by context,
// since a context has one job in flight, and goes on to the context table.
module agt_cmd_end
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type swb_req_t = agt_swb_req_t,
    parameter type swb_rsp_t = agt_swb_rsp_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic            [SEQS-1:0] end_req_i,
    input  agt_cmd_end_t    [SEQS-1:0] end_i,
    output logic            [SEQS-1:0] end_gnt_o,
    input  logic            [SEQS-1:0] status_wait_i,
    output logic            [SEQS-1:0] finish_o,
    output logic                       swb_req_valid_o,
    input  logic                       swb_req_ready_i,
    output swb_req_t                   swb_req_o,
    input  logic                       swb_rsp_valid_i,
    output logic                       swb_rsp_ready_o,
    input  swb_rsp_t                   swb_rsp_i,
    output logic                       finish_valid_o,
    input  logic                       finish_ready_i,
    output agt_cmd_finish_t            finish_data_o,
    output logic                       release_valid_o,
    output agt_slot_t                  release_slot_o,
    output logic                       job_end_valid_o,
    output agt_job_t                   job_end_o
);

  logic [SEQS-1:0] arb_gnt;
  agt_job_t arb_idx;
  logic arb_any;
  logic grant;
  logic swb_valid_q;
  swb_req_t swb_q;
  logic end_valid_q;
  agt_job_t end_job_q;
  agt_slot_t end_slot_q;

  assign grant = arb_any && (!swb_valid_q || swb_req_ready_i);
  assign end_gnt_o = grant ? arb_gnt : '0;

  agt_rr_arb #(
      .N(SEQS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (end_req_i),
      .advance_i(grant),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (arb_any)
  );

  // Status write and end pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swb_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
    end else begin
      if (grant) begin
        swb_valid_q <= 1'b1;
      end else if (swb_req_ready_i) begin
        swb_valid_q <= 1'b0;
      end
      end_valid_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      swb_q.ctx <= end_i[arb_idx].ctx;
      swb_q.addr <= end_i[arb_idx].desc_addr;
      swb_q.status <= end_i[arb_idx].status;
      end_job_q <= arb_idx;
      end_slot_q <= end_i[arb_idx].slot;
    end
  end

  assign swb_req_valid_o = swb_valid_q;
  assign swb_req_o = swb_q;
  assign release_valid_o = end_valid_q;
  assign release_slot_o = end_slot_q;
  assign job_end_valid_o = end_valid_q;
  assign job_end_o = end_job_q;

  // Write response, matched by context
  logic [SEQS-1:0] match;
  agt_cmd_end_t matched;

  always_comb begin
    matched = '0;
    for (int unsigned j = 0; j < SEQS; j++) begin
      match[j] = status_wait_i[j] && (end_i[j].ctx == swb_rsp_i.ctx);
      if (match[j]) begin
        matched = end_i[j];
      end
    end
  end

  // The slot reference was released when the write was sent
  logic unused_slot;
  assign unused_slot = ^matched.slot;

  assign finish_valid_o = swb_rsp_valid_i;
  assign swb_rsp_ready_o = finish_ready_i;
  assign finish_o = (swb_rsp_valid_i && finish_ready_i) ? match : '0;
  assign finish_data_o = '{
          ctx: matched.ctx,
          code: matched.status.code,
          cause: matched.status.cause,
          fault_addr: matched.fault_addr,
          desc_addr: matched.desc_addr,
          err: swb_rsp_i.err
      };

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   swb_req_valid_o && !swb_req_ready_i |=>
                   swb_req_valid_o && $stable(
      swb_req_o
  ))
  else $error("agt_cmd_end status write changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) swb_rsp_valid_i |-> $onehot(match))
  else $error("agt_cmd_end status response matches no single job");
`endif

endmodule
