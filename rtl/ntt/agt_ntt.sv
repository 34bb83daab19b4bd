// Transform unit: task control, pass sequencing and the butterfly ring
//
// Tasks come through a round-robin arbiter into one of four limb contexts, so
// the next limbs are taken, and their twiddle tables built, while two others
// share the ring. The read sequencer issues every vector of a pass through
// agt_perm, taking passes of the limbs in the order agt_twid makes their sets,
// and holds a pass until all writes of the previous pass of its limb are
// accepted. The write sequencer supplies the
// headers of the vectors leaving the ring in the same order and reports a limb
// done after its last write.
module agt_ntt
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic         [   SEQS-1:0] task_valid_i,
    output logic         [   SEQS-1:0] task_ready_o,
    input  task_t        [   SEQS-1:0] task_i,
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output done_t                      done_o,
    output logic                       twid_valid_o,
    input  logic                       twid_ready_i,
    output twid_job_t                  twid_o,
    input  logic                       order_valid_i,
    output logic                       order_ready_o,
    input  pass_job_t                  order_i,
    input  logic                       set_valid_i,
    output logic                       set_ready_o,
    input  set_t                       set_i,
    output logic                       cmd_valid_o,
    input  logic                       cmd_ready_i,
    output rd_cmd_t                    cmd_o,
    input  logic                       blk_valid_i,
    output logic                       blk_ready_o,
    input  blk_t                       blk_i,
    input  blk_info_t                  blk_info_i,
    output logic                       exit_valid_o,
    output blk_t                       exit_o,
    output logic         [  MAP_W-1:0] exit_wmap_o,
    output logic         [LOG_G_W-1:0] exit_log_g_o,
    input  logic                       slot_free_i,
    output logic                       whdr_valid_o,
    input  logic                       whdr_ready_i,
    output agt_vrd_req_t               whdr_o
);

  localparam int unsigned SEQ_W = (SEQS > 1) ? $clog2(SEQS) : 1;
  localparam int unsigned PASS_QUEUE = 4;

  typedef struct packed {
    agt_job_t job;
    agt_tag_t tag;
    logic inverse;
    agt_logn_t log_n;
    agt_coef_t q;
    agt_mu_t mu;
    logic [QBITS_W-1:0] qbits;
    agt_row_t src_row;
    agt_row_t dst_row;
  } ctx_t;

  // A pass carries the fields of its limb that the sequencers need, so the
  // address generators see no context select
  typedef struct packed {
    pass_job_t pass;
    agt_job_t job;
    logic inverse;
    agt_logn_t log_n;
    agt_row_t dst_row;
  } pass_entry_t;

  ctx_t [LIMB_CONTEXTS-1:0] ctx_q;
  logic [LIMB_CONTEXTS-1:0] ctx_valid_q;
  logic [LIMB_CONTEXTS-1:0][PASS_IDX_W-1:0] ctx_written_q;

  // ---------------------------------------------------------------------------
  // Task intake

  logic [SEQS-1:0] task_gnt;
  logic [SEQ_W-1:0] task_idx;
  logic task_any;
  logic task_take;
  limb_ctx_t tail_q;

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

  assign task_take = task_any && !ctx_valid_q[tail_q] && !twid_valid_o;
  assign task_ready_o = task_take ? task_gnt : '0;

  // The twiddle job leaves one cycle after the task is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      twid_valid_o <= 1'b0;
    end else if (task_take) begin
      twid_valid_o <= 1'b1;
    end else if (twid_ready_i) begin
      twid_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (task_take) begin
      twid_o.ctx <= tail_q;
      twid_o.inverse <= (task_i[task_idx].op == TASK_INTT);
      twid_o.log_n <= task_i[task_idx].log_n;
      twid_o.q <= task_i[task_idx].consts.q;
      twid_o.mu <= task_i[task_idx].consts.mu;
      twid_o.qbits <= qbits_of(task_i[task_idx].consts.q);
      twid_o.root <= (task_i[task_idx].op == TASK_INTT) ? task_i[task_idx].consts.psi_inv : task_i[task_idx].consts.psi;
    end
  end

  // ---------------------------------------------------------------------------
  // Read sequencer

  pass_entry_t rd_q;
  agt_row_t rd_src_row_q;
  pass_entry_t pass_in;
  logic rd_active_q;
  logic [7:0] rd_group_q;
  logic [1:0] rd_index_q;
  pass_t rd_info;
  logic [LOG_G_W-1:0] rd_log_g;
  logic [4:0] rd_log_groups;
  logic rd_last_index;
  logic rd_last_group;
  logic rd_pass_ready;
  logic rd_take;
  logic rd_start;
  logic pass_queue_ready;
  agt_vrd_req_t rd_req;

  assign rd_info = pass_info(rd_q.log_n, rd_q.inverse, rd_q.pass.pass);
  assign rd_log_g = pass_log_g(rd_info.kind, rd_q.log_n);
  assign rd_log_groups = pass_log_groups(rd_info, rd_q.log_n);
  assign rd_last_index = (rd_index_q == 2'((3'd1 << rd_log_g) - 3'd1));
  assign rd_last_group = (rd_group_q == 8'((9'd1 << rd_log_groups) - 9'd1));

  // Passes come in the order agt_twid makes their sets. A pass starts once
  // its limb has written every earlier pass, and the other limb's passes fill
  // the ring while it waits.
  assign rd_pass_ready = order_valid_i && ctx_valid_q[order_i.ctx]
      && (ctx_written_q[order_i.ctx] == order_i.pass);
  assign rd_start = !rd_active_q && rd_pass_ready && pass_queue_ready;

  always_comb begin
    pass_in = '0;
    pass_in.pass = order_i;
    pass_in.job = ctx_q[order_i.ctx].job;
    pass_in.inverse = ctx_q[order_i.ctx].inverse;
    pass_in.log_n = ctx_q[order_i.ctx].log_n;
    pass_in.dst_row = ctx_q[order_i.ctx].dst_row;
  end
  assign order_ready_o = rd_start;
  assign cmd_valid_o = rd_active_q;
  assign rd_take = cmd_valid_o && cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q         <= '0;
      rd_src_row_q <= '0;
      rd_active_q  <= 1'b0;
      rd_group_q   <= '0;
      rd_index_q   <= '0;
    end else if (rd_start) begin
      rd_active_q  <= 1'b1;
      rd_q         <= pass_in;
      rd_src_row_q <= ctx_q[order_i.ctx].src_row;
    end else if (rd_take) begin
      if (!rd_last_index) begin
        rd_index_q <= rd_index_q + 1'b1;
      end else if (!rd_last_group) begin
        rd_index_q <= '0;
        rd_group_q <= rd_group_q + 1'b1;
      end else begin
        rd_index_q  <= '0;
        rd_group_q  <= '0;
        rd_active_q <= 1'b0;
      end
    end
  end

  agt_ntt_addr u_rd_addr (
      .job_i  (rd_q.job),
      .base_i ((rd_q.pass.pass == '0) ? rd_src_row_q : rd_q.dst_row),
      .log_n_i(rd_q.log_n),
      .pass_i (rd_info),
      .group_i(rd_group_q),
      .index_i(rd_index_q),
      .req_o  (rd_req)
  );

  always_comb begin
    cmd_o.req = rd_req;
    cmd_o.log_g = rd_log_g;
    cmd_o.rmap = pass_map(rd_info.kind, rd_info.laps, !rd_q.inverse);
    cmd_o.info.ctx = rd_q.pass.ctx;
    cmd_o.info.laps = rd_info.laps;
    cmd_o.info.wmap = pass_map(rd_info.kind, rd_info.laps, rd_q.inverse);
    cmd_o.info.log_g = rd_log_g;
  end

  // ---------------------------------------------------------------------------
  // Write sequencer

  pass_entry_t wr_entry;
  pass_job_t wr_job;
  logic wr_job_valid;
  logic wr_job_done;
  logic [$clog2(PASS_QUEUE+1)-1:0] pass_count_q;
  pass_t wr_info;
  logic [LOG_G_W-1:0] wr_log_g;
  logic [4:0] wr_log_groups;
  logic [7:0] wr_group_q;
  logic [1:0] wr_index_q;
  logic wr_last_vector;
  logic wr_last_pass;
  logic wr_take;

  agt_fifo #(
      .T    (pass_entry_t),
      .DEPTH(PASS_QUEUE)
  ) u_pass_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_start),
      .in_ready_o (pass_queue_ready),
      .in_i       (pass_in),
      .out_valid_o(wr_job_valid),
      .out_ready_i(wr_job_done),
      .out_o      (wr_entry),
      .count_o    (pass_count_q)
  );

  assign wr_job = wr_entry.pass;
  assign wr_info = pass_info(wr_entry.log_n, wr_entry.inverse, wr_job.pass);
  assign wr_log_g = pass_log_g(wr_info.kind, wr_entry.log_n);
  assign wr_log_groups = pass_log_groups(wr_info, wr_entry.log_n);
  assign wr_last_vector = (wr_index_q == 2'((3'd1 << wr_log_g) - 3'd1))
      && (wr_group_q == 8'((9'd1 << wr_log_groups) - 9'd1));
  assign wr_last_pass = (wr_job.pass == pass_count(wr_entry.log_n) - 1'b1);

  // The last write of a limb waits until the done register is free
  assign whdr_valid_o = wr_job_valid && !(wr_last_vector && wr_last_pass && done_valid_o);
  assign wr_take = whdr_valid_o && whdr_ready_i;
  assign wr_job_done = wr_take && wr_last_vector;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_group_q <= '0;
      wr_index_q <= '0;
    end else if (wr_take) begin
      if (wr_index_q != 2'((3'd1 << wr_log_g) - 3'd1)) begin
        wr_index_q <= wr_index_q + 1'b1;
      end else begin
        wr_index_q <= '0;
        wr_group_q <= wr_last_vector ? 8'd0 : wr_group_q + 1'b1;
      end
    end
  end

  agt_ntt_addr u_wr_addr (
      .job_i  (wr_entry.job),
      .base_i (wr_entry.dst_row),
      .log_n_i(wr_entry.log_n),
      .pass_i (wr_info),
      .group_i(wr_group_q),
      .index_i(wr_index_q),
      .req_o  (whdr_o)
  );

  // ---------------------------------------------------------------------------
  // Limb contexts and completion

  logic done_take;
  limb_ctx_t done_ctx_q;

  assign done_take = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      done_valid_o <= 1'b0;
      done_ctx_q <= '0;
      ctx_valid_q <= '0;
      ctx_written_q <= '0;
    end else begin
      if (task_take) begin
        tail_q <= ctx_next(tail_q);
        ctx_valid_q[tail_q] <= 1'b1;
        ctx_written_q[tail_q] <= '0;
      end
      if (wr_job_done) begin
        ctx_written_q[wr_job.ctx] <= wr_job.pass + 1'b1;
      end
      if (wr_job_done && wr_last_pass) begin
        done_valid_o <= 1'b1;
        done_ctx_q   <= wr_job.ctx;
      end else if (done_take) begin
        done_valid_o <= 1'b0;
      end
      if (done_take) begin
        ctx_valid_q[done_ctx_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (task_take) begin
      ctx_q[tail_q].job <= task_i[task_idx].job;
      ctx_q[tail_q].tag <= task_i[task_idx].tag;
      ctx_q[tail_q].inverse <= (task_i[task_idx].op == TASK_INTT);
      ctx_q[tail_q].log_n <= task_i[task_idx].log_n;
      ctx_q[tail_q].q <= task_i[task_idx].consts.q;
      ctx_q[tail_q].mu <= task_i[task_idx].consts.mu;
      ctx_q[tail_q].qbits <= qbits_of(task_i[task_idx].consts.q);
      ctx_q[tail_q].src_row <= task_i[task_idx].src_row;
      ctx_q[tail_q].dst_row <= task_i[task_idx].dst_row;
    end
  end

  // The completion is registered, so the done port sees no context select
  always_ff @(posedge clk_i) begin
    if (wr_job_done && wr_last_pass) begin
      done_o <= '0;
      done_o.job <= wr_entry.job;
      done_o.tag <= ctx_q[wr_job.ctx].tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly ring

  logic [LIMB_CONTEXTS-1:0] ctx_inverse;
  agt_coef_t [LIMB_CONTEXTS-1:0] ctx_q_mod;
  agt_mu_t [LIMB_CONTEXTS-1:0] ctx_mu;
  logic [LIMB_CONTEXTS-1:0][QBITS_W-1:0] ctx_qbits;
  logic ring_idle;

  for (genvar c = 0; c < LIMB_CONTEXTS; c++) begin : g_ctx
    assign ctx_inverse[c] = ctx_q[c].inverse;
    assign ctx_q_mod[c] = ctx_q[c].q;
    assign ctx_mu[c] = ctx_q[c].mu;
    assign ctx_qbits[c] = ctx_q[c].qbits;
  end

  agt_ntt_ring u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .blk_valid_i  (blk_valid_i),
      .blk_ready_o  (blk_ready_o),
      .blk_i        (blk_i),
      .blk_info_i   (blk_info_i),
      .set_valid_i  (set_valid_i),
      .set_ready_o  (set_ready_o),
      .set_i        (set_i),
      .ctx_inverse_i(ctx_inverse),
      .ctx_q_i      (ctx_q_mod),
      .ctx_mu_i     (ctx_mu),
      .ctx_qbits_i  (ctx_qbits),
      .slot_free_i  (slot_free_i),
      .exit_valid_o (exit_valid_o),
      .exit_o       (exit_o),
      .exit_wmap_o  (exit_wmap_o),
      .exit_log_g_o (exit_log_g_o),
      .idle_o       (ring_idle)
  );


`ifndef SYNTHESIS
  for (genvar s = 0; s < SEQS; s++) begin : g_task_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] && !task_ready_o[s] |=> task_valid_i[s] && $stable(
        task_i[s]
    ))
    else $error("agt_ntt task changed while stalled");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] |-> task_i[s].op inside {TASK_NTT, TASK_INTT})
    else $error("agt_ntt task is not a transform");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     task_valid_i[s] |-> task_i[s].log_n >= 5'(AGT_CFG.log_n_min)
                                         && task_i[s].log_n <= 5'(AGT_CFG.log_n_max))
    else $error("agt_ntt ring degree out of range");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_ntt done changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   twid_valid_o && !twid_ready_i |=> twid_valid_o && $stable(
      twid_o
  ))
  else $error("agt_ntt twiddle job changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   order_valid_i && !order_ready_o |=> order_valid_i && $stable(
      order_i
  ))
  else $error("agt_ntt pass order changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("agt_ntt read command changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   whdr_valid_o && !whdr_ready_i |=> whdr_valid_o && $stable(
      whdr_o
  ))
  else $error("agt_ntt write header changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pass_count_q) <= PASS_QUEUE)
  else $error("agt_ntt pass queue count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) exit_valid_o |-> wr_job_valid)
  else $error("agt_ntt block left the ring with no pass to write");
  cover property (@(posedge clk_i) disable iff (!rst_ni) (&ctx_valid_q) && !ring_idle);
`endif

endmodule
