// Task intake of the base-conversion unit
//
// Tasks are taken from the sequencers through a round-robin arbiter and
// gathered into a group of up to four output limbs. Once the first task of a
// group is taken, the arbiter is held on that sequencer until the group is
// closed by SUBOP_GROUP_LAST or by its fourth task. A closed group waits here
// until the unit takes it, and no task is accepted meanwhile.
module agt_bconv_intake
  import agt_pkg::*;
  import agt_bconv_pkg::*;
#(
    parameter  type         task_t = agt_task_t,
    localparam int unsigned SEQ_W  = (SEQS > 1) ? $clog2(SEQS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic             [SEQS-1:0] task_valid_i,
    output logic             [SEQS-1:0] task_ready_o,
    input  task_t            [SEQS-1:0] task_i,
    output logic                        group_valid_o,
    input  logic                        group_ready_i,
    output agt_bconv_group_t            group_o
);

  // Nothing is accepted before the first cycle after reset
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  // Arbitration, held within a group
  logic                         hold_q;
  logic             [SEQ_W-1:0] hold_seq_q;
  logic             [ SEQS-1:0] arb_gnt;
  logic             [SEQ_W-1:0] arb_idx;
  logic                         arb_valid;
  logic             [ SEQS-1:0] pick;
  logic             [SEQ_W-1:0] pick_idx;
  logic                         open;
  logic                         take;
  logic                         closing;
  logic             [OUT_W-1:0] count_q;
  logic                         closed_q;
  agt_bconv_group_t             group_q;
  task_t                        tasks      [SEQS];
  task_t                        picked;

  agt_rr_arb #(
      .N(SEQS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (task_valid_i),
      .advance_i(take && !hold_q),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (arb_valid)
  );

  always_comb begin
    pick = '0;
    pick_idx = arb_idx;
    if (hold_q) begin
      pick[hold_seq_q] = 1'b1;
      pick_idx = hold_seq_q;
    end else if (arb_valid) begin
      pick = arb_gnt;
    end
  end

  for (genvar s = 0; s < SEQS; s++) begin : g_tasks
    assign tasks[s] = task_i[s];
  end

  assign open = accept_q && !closed_q;
  assign task_ready_o = open ? pick : '0;
  assign picked = tasks[pick_idx];
  assign take = open && |(pick & task_valid_i);
  logic unused_task;

  assign unused_task = ^{picked.ctx, picked.epoch, picked.limb, picked.consts.mu, picked.consts.psi,
      picked.consts.psi_inv, picked.consts.n_inv, picked.src1_row, picked.src2_row, picked.galois,
      picked.mem_addr, picked.oper_end, picked.src_sel, picked.src1_sel, picked.src2_sel,
      picked.dst_sel};
  assign closing = picked.subop[SUBOP_GROUP_LAST] || (count_q == OUT_W'(OUTS - 1));

  // Group state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_seq_q <= '0;
      count_q    <= '0;
      closed_q   <= 1'b0;
    end else begin
      if (take) begin
        hold_q <= !closing;
        hold_seq_q <= pick_idx;
        count_q <= closing ? '0 : count_q + 1'b1;
        closed_q <= closing;
      end else if (group_valid_o && group_ready_i) begin
        closed_q <= 1'b0;
      end
    end
  end

  // Group record
  always_ff @(posedge clk_i) begin
    if (take) begin
      if (count_q == '0) begin
        group_q.job       <= picked.job;
        group_q.src_row   <= picked.src_row;
        group_q.table_row <= picked.table_row;
        group_q.log_n     <= picked.log_n;
        group_q.inputs    <= INPUT_W'(picked.count);
      end
      group_q.outs <= {1'b0, count_q} + 1'b1;
      group_q.out[count_q].dst_row <= picked.dst_row;
      group_q.out[count_q].modulus <= picked.consts.q;
      group_q.out[count_q].table_idx <= picked.table_idx;
      group_q.out[count_q].tag <= picked.tag;
    end
  end

  assign group_valid_o = closed_q;
  assign group_o = group_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(task_ready_o))
  else $error("agt_bconv_intake ready to more than one sequencer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> picked.op == TASK_BCONV)
  else $error("agt_bconv_intake task is not TASK_BCONV");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> picked.count >= 8'd1 && picked.count <= 8'(INPUTS_MAX))
  else $error("agt_bconv_intake input count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> 9'(picked.table_idx[$clog2(
      TABLE_RECORD
  )-1:0]) + 9'(picked.count) <= 9'(TABLE_RECORD))
  else $error("agt_bconv_intake factors cross the end of a record");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> picked.log_n >= LOGN_W'(AGT_CFG.log_n_min)
                   && picked.log_n <= LOGN_W'(AGT_CFG.log_n_max))
  else $error("agt_bconv_intake ring degree out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && count_q != '0 |-> picked.job == group_q.job
                   && picked.src_row == group_q.src_row && picked.table_row == group_q.table_row
                   && picked.log_n == group_q.log_n && INPUT_W'(picked.count) == group_q.inputs)
  else $error("agt_bconv_intake tasks of one group differ in their inputs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_valid_o && !group_ready_i |=> group_valid_o && $stable(
      group_o
  ))
  else $error("agt_bconv_intake group changed while stalled");
`endif

endmodule
