// Opening port of the pass streams
//
// The sequencers' stream openings share one port of agt_strm through a held
// round-robin mux. A read opening waits there until the landing slots have room
// for its cap, so while one job slot has a pass partly open we take openings
// from that job slot only. Every other cap in the sum then belongs to a pass
// that has all its streams and ends without the port.
module agt_cmd_open
  import agt_pkg::*;
#(
    parameter type open_t = agt_stream_open_t,
    localparam int unsigned JOBS = AGT_CFG.job_slots
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic  [JOBS-1:0] valid_i,
    output logic  [JOBS-1:0] ready_o,
    input  open_t [JOBS-1:0] open_i,
    input  logic  [JOBS-1:0] partial_i,
    output logic             valid_o,
    input  logic             ready_i,
    output open_t            open_o
);

  logic [JOBS-1:0] allow;
  logic [JOBS-1:0] valid;

  assign allow = (partial_i != '0) ? partial_i : '1;
  assign valid = valid_i & allow;

  agt_hold_mux #(
      .N     (JOBS),
      .data_t(open_t)
  ) u_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid),
      .ready_o(ready_o),
      .data_i (open_i),
      .valid_o(valid_o),
      .ready_i(ready_i),
      .data_o (open_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(partial_i))
  else $error("agt_cmd_open passes of two job slots partly open");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && (partial_i != '0) |-> partial_i[open_o.job])
  else $error("agt_cmd_open opening of another job slot while a pass is partly open");
`endif

endmodule
