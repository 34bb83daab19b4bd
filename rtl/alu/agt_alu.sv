// Element-wise unit for modular add, multiply, multiply-accumulate, reduction,
// rescale and modulus switch on limb buffers of the scratchpad
//
// Tasks of the sequencers are taken round-robin into the fetch stage, which
// reads the table values and operand rows and feeds the lanes one chunk of
// alu_lanes coefficients per cycle. The lanes have one fixed latency for every
// subop, and the store stage gathers their chunks into rows, writes them back
// and reports each task after its last row was accepted by the scratchpad.
// Up to two operands of a task may come from read streams on pull ports A
// and B, and the result may go to a write stream instead of the rows.
module agt_alu
  import agt_pkg::*;
  import agt_alu_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t,
    parameter type pull_t = agt_stream_pull_t,
    parameter type stream_t = agt_stream_t,
    localparam int unsigned SEQ_W = (SEQS > 1) ? $clog2(SEQS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic    [ SEQS-1:0] task_valid_i,
    output logic    [ SEQS-1:0] task_ready_o,
    input  task_t   [ SEQS-1:0] task_i,
    output logic                done_valid_o,
    input  logic                done_ready_i,
    output done_t               done_o,
    output logic                rd_req_valid_o,
    input  logic                rd_req_ready_i,
    output rd_req_t             rd_req_o,
    input  logic                rd_rsp_valid_i,
    input  rd_rsp_t             rd_rsp_i,
    output logic                wr_req_valid_o,
    input  logic                wr_req_ready_i,
    output wr_req_t             wr_req_o,
    output logic    [PULLS-1:0] pull_valid_o,
    output pull_t   [PULLS-1:0] pull_o,
    input  logic    [PULLS-1:0] vector_valid_i,
    input  stream_t [PULLS-1:0] vector_i,
    output logic                stream_valid_o,
    input  logic                stream_ready_i,
    output stream_t             stream_o
);

  // Task intake
  logic [SEQS-1:0] task_gnt;
  logic [SEQ_W-1:0] task_idx;
  logic task_any;
  logic task_take;
  logic table_ready;
  task_entry_t entry;

  agt_rr_arb #(
      .N(SEQS)
  ) u_task_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (task_valid_i),
      .advance_i(task_take),
      .gnt_o    (task_gnt),
      .gnt_idx_o(task_idx),
      .valid_o  (task_any)
  );

  assign task_take = task_any && table_ready;
  assign task_ready_o = table_ready ? task_gnt : '0;

  // Stream operands. The first stream goes to pull port A, a second one to
  // port B, and operands that name the same stream share its pulls.
  agt_sel_t [OPERANDS-1:0] oper_sel;
  logic [OPERANDS-1:0] oper_used;
  logic [OPERANDS-1:0] streamed;
  logic [OPERANDS-1:0] on_b;
  agt_sel_t [PULLS-1:0] pull;
  logic third_stream;

  assign oper_sel[OPER_A] = task_i[task_idx].src_sel;
  assign oper_sel[OPER_B] = task_i[task_idx].src1_sel;
  assign oper_sel[OPER_C] = task_i[task_idx].src2_sel;
  assign oper_used = operand_mask(agt_alu_op_e'(task_i[task_idx].subop));

  always_comb begin
    streamed = '0;
    on_b = '0;
    pull = '0;
    third_stream = 1'b0;
    for (int unsigned o = 0; o < OPERANDS; o++) begin
      if (oper_used[o] && oper_sel[o].on) begin
        streamed[o] = 1'b1;
        if (!pull[PULL_A].on || pull[PULL_A].sid == oper_sel[o].sid) begin
          pull[PULL_A] = oper_sel[o];
        end else begin
          third_stream = pull[PULL_B].on && (pull[PULL_B].sid != oper_sel[o].sid);
          on_b[o] = 1'b1;
          pull[PULL_B] = oper_sel[o];
        end
      end
    end
  end

  always_comb begin
    entry.issue.job = task_i[task_idx].job;
    entry.issue.op = agt_alu_op_e'(task_i[task_idx].subop);
    entry.issue.log_n = task_i[task_idx].log_n;
    entry.issue.src_row[OPER_A] = task_i[task_idx].src_row;
    entry.issue.src_row[OPER_B] = task_i[task_idx].src1_row;
    entry.issue.src_row[OPER_C] = task_i[task_idx].src2_row;
    entry.issue.streamed = streamed;
    entry.issue.table_row = task_i[task_idx].table_row;
    entry.issue.table_idx = task_i[task_idx].table_idx;
    entry.feed.job = task_i[task_idx].job;
    entry.feed.tag = task_i[task_idx].tag;
    entry.feed.op = agt_alu_op_e'(task_i[task_idx].subop);
    entry.feed.q = task_i[task_idx].consts.q;
    entry.feed.mu = task_i[task_idx].consts.mu;
    entry.feed.qbits = qbits_of(task_i[task_idx].consts.q);
    entry.feed.dst_row = task_i[task_idx].dst_row;
    entry.feed.dst_sel = task_i[task_idx].dst_sel;
    entry.feed.pull = pull;
    entry.feed.streamed = streamed;
    entry.feed.on_b = on_b;
  end

  // Reads and operand rows
  logic row_valid;
  logic row_ready;
  row_wr_t row;
  logic feed_valid;
  arith_t feed_arith;
  lane_vec_t feed_a;
  lane_vec_t feed_b;
  lane_vec_t feed_c;

  agt_alu_fetch #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .pull_t  (pull_t),
      .stream_t(stream_t)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .task_valid_i  (task_take),
      .task_ready_o  (table_ready),
      .task_i        (entry),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .pull_valid_o  (pull_valid_o),
      .pull_o        (pull_o),
      .vector_valid_i(vector_valid_i),
      .vector_i      (vector_i),
      .row_valid_o   (row_valid),
      .row_ready_i   (row_ready),
      .row_o         (row),
      .valid_o       (feed_valid),
      .arith_o       (feed_arith),
      .a_o           (feed_a),
      .b_o           (feed_b),
      .c_o           (feed_c)
  );

  // Lanes
  logic result_valid;
  logic result_drop;
  lane_vec_t result;

  agt_alu_lanes u_lanes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(feed_valid),
      .arith_i(feed_arith),
      .a_i    (feed_a),
      .b_i    (feed_b),
      .c_i    (feed_c),
      .valid_o(result_valid),
      .drop_o (result_drop),
      .r_o    (result)
  );

  // Result rows and completions
  agt_alu_store #(
      .wr_req_t(wr_req_t),
      .done_t  (done_t),
      .stream_t(stream_t)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_valid_i   (row_valid),
      .row_ready_o   (row_ready),
      .row_i         (row),
      .valid_i       (result_valid),
      .drop_i        (result_drop),
      .r_i           (result),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .stream_valid_o(stream_valid_o),
      .stream_ready_i(stream_ready_i),
      .stream_o      (stream_o),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

`ifndef SYNTHESIS
  for (genvar s = 0; s < SEQS; s++) begin : g_task_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] && !task_ready_o[s] |=> task_valid_i[s] && $stable(
        task_i[s]
    ))
    else $error("agt_alu task changed while stalled");
    assert property (@(posedge clk_i) disable iff (!rst_ni) task_valid_i[s] |-> task_i[s].op == TASK_ALU)
    else $error("agt_alu task is not an element-wise task");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take |-> !third_stream)
  else $error("agt_alu task names three read streams");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !$isunknown(done_o))
  else $error("agt_alu completion unknown");
`endif

endmodule
