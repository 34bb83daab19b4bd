// Task intake of agt_perm_auto
//
// Tasks of the sequencers are taken round robin into two task contexts, which
// the read and write sides walk in turn. An evaluation-domain task first forms
// the inverse of g modulo 2^17 bit by bit, because its map runs backwards from
// the destination index, and its context is ready only when that is done.
module agt_perm_auto_intake
  import agt_pkg::*;
  import agt_perm_auto_pkg::*;
#(
    parameter type task_t = agt_task_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic  [SEQS-1:0] task_valid_i,
    output logic  [SEQS-1:0] task_ready_o,
    input  task_t [SEQS-1:0] task_i,
    input  logic             finish_i,
    input  logic             finish_ctx_i,
    output ctx_t  [     1:0] ctx_o,
    output logic  [     1:0] ctx_valid_o,
    output logic  [     1:0] ctx_ready_o
);

  localparam int unsigned SEQ_W = (SEQS > 1) ? $clog2(SEQS) : 1;

  // Ports open in the cycle after reset
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  // Round-robin pick
  ctx_t [1:0] ctx_q;
  logic [1:0] ctx_valid_q;
  logic [1:0] ctx_ready_q;
  logic tail_q;
  logic [SEQS-1:0] task_gnt;
  logic [SEQ_W-1:0] task_idx;
  logic task_any;
  logic task_take;
  agt_task_op_e chosen_op;
  logic [31:0] chosen_galois;
  logic chosen_eval;
  agt_logn_t chosen_log_n;

  agt_rr_arb #(
      .N(SEQS)
  ) u_task_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (task_valid_i & {SEQS{accept_q}}),
      .advance_i(task_take),
      .gnt_o    (task_gnt),
      .gnt_idx_o(task_idx),
      .valid_o  (task_any)
  );

  logic   prep_busy_q;
  logic   prep_ctx_q;
  sum_t   prep_galois_q;
  sum_t   prep_inverse_q;
  sum_t   prep_product_q;
  shift_t prep_bit_q;
  sum_t   prep_inverse;
  sum_t   prep_product;
  logic   prep_done;

  assign chosen_op = task_i[task_idx].op;
  assign chosen_galois = task_i[task_idx].galois;
  assign chosen_eval = task_i[task_idx].subop[SUBOP_EVAL];
  assign chosen_log_n = task_i[task_idx].log_n;
  assign task_take = task_any && accept_q && !ctx_valid_q[tail_q] && !prep_busy_q;
  assign task_ready_o = task_take ? task_gnt : '0;

  // Bit-serial inverse modulo 2^17, where bit k of the product decides bit k
  assign prep_inverse = prep_product_q[prep_bit_q] ? prep_inverse_q | (sum_t'(1) << prep_bit_q)
                                                   : prep_inverse_q;
  assign prep_product = prep_product_q[prep_bit_q] ? prep_product_q + (prep_galois_q << prep_bit_q)
                                                   : prep_product_q;
  assign prep_done = prep_busy_q && 32'(prep_bit_q) == SUM_W - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_ready_q <= '0;
      tail_q <= 1'b0;
      prep_busy_q <= 1'b0;
      prep_ctx_q <= 1'b0;
      prep_bit_q <= '0;
    end else begin
      if (task_take) begin
        ctx_valid_q[tail_q] <= 1'b1;
        ctx_ready_q[tail_q] <= !chosen_eval;
        tail_q <= !tail_q;
        prep_busy_q <= chosen_eval;
        prep_ctx_q <= tail_q;
        prep_bit_q <= 5'd1;
      end else if (prep_busy_q) begin
        prep_bit_q <= prep_bit_q + 5'd1;
        if (prep_done) begin
          prep_busy_q <= 1'b0;
          ctx_ready_q[prep_ctx_q] <= 1'b1;
        end
      end
      if (finish_i) begin
        ctx_valid_q[finish_ctx_i] <= 1'b0;
        ctx_ready_q[finish_ctx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (task_take) begin
      ctx_q[tail_q].job <= task_i[task_idx].job;
      ctx_q[tail_q].tag <= task_i[task_idx].tag;
      ctx_q[tail_q].eval <= chosen_eval;
      ctx_q[tail_q].log_n <= chosen_log_n;
      ctx_q[tail_q].q <= task_i[task_idx].consts.q;
      ctx_q[tail_q].src_row <= task_i[task_idx].src_row;
      ctx_q[tail_q].dst_row <= task_i[task_idx].dst_row;
      ctx_q[tail_q].multiplier <= sum_t'(chosen_galois);
      ctx_q[tail_q].offset <= '0;
      prep_galois_q <= sum_t'(chosen_galois);
      prep_inverse_q <= sum_t'(1);
      prep_product_q <= sum_t'(chosen_galois);
    end else if (prep_busy_q) begin
      prep_inverse_q <= prep_inverse;
      prep_product_q <= prep_product;
      if (prep_done) begin
        ctx_q[prep_ctx_q].multiplier <= prep_inverse;
        ctx_q[prep_ctx_q].offset <= (prep_inverse - sum_t'(1)) >> 1;
      end
    end
  end

  assign ctx_o = ctx_q;
  assign ctx_valid_o = ctx_valid_q;
  assign ctx_ready_o = ctx_ready_q;

  logic unused_op;
  assign unused_op = ^chosen_op;

`ifndef SYNTHESIS
  for (genvar s = 0; s < SEQS; s++) begin : g_task_stable
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] && !task_ready_o[s] |=> task_valid_i[s] && $stable(
        task_i[s]
    ))
    else $error("agt_perm_auto task changed while stalled");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   task_take |-> chosen_op == TASK_PERM && chosen_galois[0]
                   && (chosen_galois >> (chosen_log_n + 5'd1)) == '0
                   && chosen_log_n >= 5'(AGT_CFG.log_n_min) && chosen_log_n <= 5'(AGT_CFG.log_n_max))
  else $error("agt_perm_auto task outside its range");
`endif

endmodule
