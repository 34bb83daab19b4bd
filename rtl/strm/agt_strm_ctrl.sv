// Task intake and completions
//
// Each sequencer's tasks go to its own load or store stream. A task of any
// other kind is answered at once with an error. Completions of all streams
// share one output register in round-robin order.
module agt_strm_ctrl
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic      [             SEQS-1:0] task_valid_i,
    output logic      [             SEQS-1:0] task_ready_o,
    input  task_t     [             SEQS-1:0] task_i,
    output logic                              done_valid_o,
    input  logic                              done_ready_i,
    output done_t                             done_o,
    // Streams
    input  logic      [          STREAMS-1:0] load_ready_i,
    output logic      [          STREAMS-1:0] load_start_o,
    input  logic      [          STREAMS-1:0] load_done_valid_i,
    output logic      [          STREAMS-1:0] load_done_ready_o,
    input  agt_done_t [          STREAMS-1:0] load_done_i,
    input  logic      [          STREAMS-1:0] store_idle_i,
    output logic      [          STREAMS-1:0] store_start_o,
    input  logic      [          STREAMS-1:0] store_done_valid_i,
    output logic      [          STREAMS-1:0] store_done_ready_o,
    input  agt_done_t [          STREAMS-1:0] store_done_i,
    // Context of each job's latest load, for prefetch table retirement
    output agt_ctx_t  [AGT_CFG.job_slots-1:0] job_ctx_o
);

  localparam int unsigned SOURCES = 3 * STREAMS;
  localparam int unsigned SRC_W = $clog2(SOURCES);

  // Task routing
  logic [STREAMS-1:0] reject_busy_q;
  agt_done_t [STREAMS-1:0] reject_q;
  logic [STREAMS-1:0] reject_take;
  logic [STREAMS-1:0] reject_ready;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      unique case (task_i[s].op)
        TASK_LOAD: task_ready_o[s] = load_ready_i[s];
        TASK_STORE: task_ready_o[s] = store_idle_i[s];
        default: task_ready_o[s] = !reject_busy_q[s];
      endcase
      load_start_o[s] = task_valid_i[s] && load_ready_i[s] && task_i[s].op == TASK_LOAD;
      store_start_o[s] = task_valid_i[s] && store_idle_i[s] && task_i[s].op == TASK_STORE;
      reject_take[s] = task_valid_i[s] && !reject_busy_q[s] &&
          !(task_i[s].op inside {TASK_LOAD, TASK_STORE});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_busy_q <= '0;
      reject_q <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (reject_take[s]) begin
          reject_busy_q[s] <= 1'b1;
          reject_q[s] <= '{
              job: task_i[s].job,
              tag: task_i[s].tag,
              err: 1'b1,
              cause: CAUSE_OPCODE,
              err_addr: '0
          };
        end else if (reject_ready[s]) begin
          reject_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // Job contexts
  agt_ctx_t [AGT_CFG.job_slots-1:0] job_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ctx_q <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (load_start_o[s]) begin
          job_ctx_q[task_i[s].job] <= task_i[s].ctx;
        end
      end
    end
  end
  assign job_ctx_o = job_ctx_q;

  // Completion arbitration
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_gnt;
  logic [SRC_W-1:0] src_idx;
  agt_done_t [SOURCES-1:0] src_done;
  logic out_load;
  logic unused_any;

  assign src_valid = {reject_busy_q, store_done_valid_i, load_done_valid_i};
  assign src_done = {reject_q, store_done_i, load_done_i};
  assign out_load = !done_valid_o || done_ready_i;
  assign load_done_ready_o = out_load ? src_gnt[STREAMS-1:0] : '0;
  assign store_done_ready_o = out_load ? src_gnt[2*STREAMS-1:STREAMS] : '0;
  assign reject_ready = out_load ? src_gnt[3*STREAMS-1:2*STREAMS] : '0;

  agt_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid),
      .advance_i(out_load),
      .gnt_o    (src_gnt),
      .gnt_idx_o(src_idx),
      .valid_o  (unused_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else if (out_load) begin
      done_valid_o <= |src_valid;
      done_o <= src_done[src_idx];
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < SEQS; s++) begin : g_task_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] && !task_ready_o[s] |=> task_valid_i[s] && $stable(
        task_i[s]
    ))
    else $error("agt_strm_ctrl task dropped or changed while stalled");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_strm_ctrl completion changed while stalled");
`endif

endmodule
