// Status write-back
//
// One write-back is in flight at a time, which is ample at one per job. The
// beat goes to the write port of its address and the response follows its B.
module agt_strm_swb
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type req_t = agt_swb_req_t,
    parameter type rsp_t = agt_swb_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  req_t                  req_i,
    output logic                  rsp_valid_o,
    input  logic                  rsp_ready_i,
    output rsp_t                  rsp_o,
    // Write ports
    output logic      [PORTS-1:0] beat_valid_o,
    input  logic      [PORTS-1:0] beat_ready_i,
    output swb_beat_t             beat_o,
    input  logic      [PORTS-1:0] b_valid_i,
    input  logic      [PORTS-1:0] b_err_i
);

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_SEND,
    SW_WAIT,
    SW_RSP
  } sw_state_e;

  sw_state_e state_q;
  req_t req_q;
  logic err_q;
  port_t port;

  assign req_ready_o = (state_q == SW_IDLE);
  assign port = blk_port(blk_t'(req_q.addr >> BLOCK_SHIFT));
  assign beat_o = '{addr: req_q.addr, status: req_q.status};
  assign rsp_valid_o = (state_q == SW_RSP);
  assign rsp_o = '{ctx: req_q.ctx, err: err_q};

  always_comb begin
    beat_valid_o = '0;
    if (state_q == SW_SEND) begin
      beat_valid_o[port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SW_IDLE;
      req_q   <= '0;
      err_q   <= 1'b0;
    end else begin
      unique case (state_q)
        SW_IDLE: begin
          if (req_valid_i) begin
            req_q   <= req_i;
            state_q <= SW_SEND;
          end
        end
        SW_SEND: begin
          if (beat_ready_i[port]) begin
            state_q <= SW_WAIT;
          end
        end
        SW_WAIT: begin
          if (|b_valid_i) begin
            err_q   <= |(b_valid_i & b_err_i);
            state_q <= SW_RSP;
          end
        end
        SW_RSP: begin
          if (rsp_ready_i) begin
            state_q <= SW_IDLE;
          end
        end
        default: state_q <= SW_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("agt_strm_swb request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("agt_strm_swb response changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (b_valid_i != '0) |-> state_q == SW_WAIT)
  else $error("agt_strm_swb write response with no write-back in flight");
`endif

endmodule
