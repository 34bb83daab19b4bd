// Fault record and status of one sequencer
//
// A kill, a unit completion with an error, a scratchpad fault or an operand
// overlap stops issue, and the first cause is kept for the status. The cause
// of a failed key switch pass comes from its stream end records, so a pass
// that has claimed the fault holds every other cause off until it reports.
module agt_cmd_seq_fault
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type done_t = agt_done_t,
    parameter int unsigned UNITS = 5,
    parameter int unsigned JOB = 0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic      [      7:0] job_cause_i,
    input  agt_addr_t             job_fault_addr_i,
    input  logic                  active_i,
    input  logic                  kill_i,
    input  logic                  spad_fault_valid_i,
    input  logic      [      7:0] spad_cause_i,
    input  logic                  overlap_i,
    input  logic      [UNITS-1:0] done_valid_i,
    input  done_t     [UNITS-1:0] done_i,
    input  logic      [UNITS-1:0] done_pass_i,
    input  logic                  pass_hold_i,
    input  logic                  pass_fault_valid_i,
    input  logic      [      7:0] pass_cause_i,
    input  agt_addr_t             pass_addr_i,
    output logic                  abort_o,
    output logic      [      7:0] code_o,
    output logic      [      7:0] cause_o,
    output agt_addr_t             fault_addr_o
);

  logic abort_q;
  logic killed_q;
  logic fault_q;
  logic [7:0] cause_q;
  agt_addr_t fault_addr_q;

  // First unit error, and whether a plain task reported it
  logic kill_hit;
  logic spad_hit;
  logic [UNITS-1:0] unit_err;
  logic err_any;
  logic err_plain;
  logic [7:0] err_cause;
  agt_addr_t err_addr;

  assign kill_hit = active_i && kill_i;
  assign spad_hit = active_i && spad_fault_valid_i;

  always_comb begin
    err_any   = 1'b0;
    err_plain = 1'b0;
    err_cause = done_i[0].cause;
    err_addr  = done_i[0].err_addr;
    for (int unsigned u = 0; u < UNITS; u++) begin
      unit_err[u] = active_i && done_valid_i[u] && done_i[u].err;
      if (unit_err[u]) begin
        err_any = 1'b1;
      end
      if (unit_err[u] && !done_pass_i[u] && !err_plain) begin
        err_plain = 1'b1;
        err_cause = done_i[u].cause;
        err_addr  = done_i[u].err_addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      killed_q <= 1'b0;
      fault_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      fault_addr_q <= '0;
    end else if (start_i) begin
      abort_q <= 1'b0;
      killed_q <= 1'b0;
      fault_q <= (job_cause_i != CAUSE_NONE);
      cause_q <= job_cause_i;
      fault_addr_q <= job_fault_addr_i;
    end else begin
      if (kill_hit || err_any || spad_hit || overlap_i || pass_fault_valid_i) begin
        abort_q <= 1'b1;
      end
      if (kill_hit) begin
        killed_q <= 1'b1;
      end

      // The first cause is kept
      if (!fault_q) begin
        if (pass_fault_valid_i) begin
          fault_q <= 1'b1;
          cause_q <= pass_cause_i;
          fault_addr_q <= pass_addr_i;
        end else if (err_plain && !pass_hold_i) begin
          fault_q <= 1'b1;
          cause_q <= err_cause;
          fault_addr_q <= err_addr;
        end else if (spad_hit && !pass_hold_i) begin
          fault_q <= 1'b1;
          cause_q <= spad_cause_i;
          fault_addr_q <= '0;
        end else if (overlap_i && !pass_hold_i) begin
          fault_q <= 1'b1;
          cause_q <= CAUSE_FIELD;
          fault_addr_q <= '0;
        end
      end
    end
  end

  // Status of the ended job
  always_comb begin
    if (killed_q) begin
      code_o  = CODE_KILLED;
      cause_o = CAUSE_KILL;
    end else if (fault_q) begin
      code_o  = CODE_FAULT;
      cause_o = cause_q;
    end else begin
      code_o  = CODE_DONE;
      cause_o = CAUSE_NONE;
    end
  end

  assign abort_o = abort_q;
  assign fault_addr_o = (fault_q && !killed_q) ? fault_addr_q : '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_hold_i |-> abort_q)
  else $error("agt_cmd_seq_fault %0d pass holds the cause of a job that runs on", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(killed_q) |-> abort_q)
  else $error("agt_cmd_seq_fault %0d kill without abort", JOB);
`endif

endmodule
