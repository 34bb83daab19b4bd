// Command unit: rings, dispatch, partitions and job sequencing
//
// The context table fetches descriptors from the rings, the dispatcher issues
// the next job of a context to a free job slot with its parameter slot
// reference and scratchpad partition, and the sequencer of that job slot runs
// it as limb tasks on agt_strm and the units. When a job ends its status word is
// written back, and the response moves HEAD on and reports the event.
module agt_cmd
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type dfetch_req_t = agt_dfetch_req_t,
    parameter type dfetch_rsp_t = agt_dfetch_rsp_t,
    parameter type swb_req_t = agt_swb_req_t,
    parameter type swb_rsp_t = agt_swb_rsp_t,
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter type open_t = agt_stream_open_t,
    parameter type discard_t = agt_stream_discard_t,
    parameter type end_t = agt_stream_end_t,
    parameter int unsigned SPAD_ROWS = AGT_CFG.bank_depth,
    localparam int unsigned CONTEXTS = AGT_CFG.contexts,
    localparam int unsigned JOBS = AGT_CFG.job_slots,
    localparam int unsigned PARAM_SLOTS = AGT_CFG.param_slots,
    localparam type ring_idx_t = logic [RING_IDX_W-1:0]
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  agt_ctx_cfg_t    [   CONTEXTS-1:0] ctx_cfg_i,
    input  logic                              doorbell_valid_i,
    input  agt_doorbell_t                     doorbell_i,
    input  logic                              kill_valid_i,
    input  agt_ctx_t                          kill_ctx_i,
    input  logic                              clear_valid_i,
    input  agt_ctx_t                          clear_ctx_i,
    output agt_ctx_state_t  [   CONTEXTS-1:0] ctx_state_o,
    output ring_idx_t       [   CONTEXTS-1:0] ctx_tail_o,
    output logic                              ctx_event_valid_o,
    output agt_ctx_event_t                    ctx_event_o,
    input  agt_slot_info_t  [PARAM_SLOTS-1:0] slot_info_i,
    output logic                              acquire_valid_o,
    output agt_slot_t                         acquire_slot_o,
    output logic                              release_valid_o,
    output agt_slot_t                         release_slot_o,
    output logic                              const_req_valid_o,
    input  logic                              const_req_ready_i,
    output agt_slot_t                         const_req_slot_o,
    output agt_limb_t                         const_req_limb_o,
    input  logic                              const_rsp_valid_i,
    input  agt_limb_const_t                   const_rsp_i,
    output logic                              dfetch_req_valid_o,
    input  logic                              dfetch_req_ready_i,
    output dfetch_req_t                       dfetch_req_o,
    input  logic                              dfetch_rsp_valid_i,
    output logic                              dfetch_rsp_ready_o,
    input  dfetch_rsp_t                       dfetch_rsp_i,
    output logic                              swb_req_valid_o,
    input  logic                              swb_req_ready_i,
    output swb_req_t                          swb_req_o,
    input  logic                              swb_rsp_valid_i,
    output logic                              swb_rsp_ready_o,
    input  swb_rsp_t                          swb_rsp_i,
    output logic            [       SEQS-1:0] strm_task_valid_o,
    input  logic            [       SEQS-1:0] strm_task_ready_i,
    output task_t           [       SEQS-1:0] strm_task_o,
    input  logic                              strm_done_valid_i,
    output logic                              strm_done_ready_o,
    input  done_t                             strm_done_i,
    output logic            [       SEQS-1:0] ntt_task_valid_o,
    input  logic            [       SEQS-1:0] ntt_task_ready_i,
    output task_t           [       SEQS-1:0] ntt_task_o,
    input  logic                              ntt_done_valid_i,
    output logic                              ntt_done_ready_o,
    input  done_t                             ntt_done_i,
    output logic            [       SEQS-1:0] alu_task_valid_o,
    input  logic            [       SEQS-1:0] alu_task_ready_i,
    output task_t           [       SEQS-1:0] alu_task_o,
    input  logic                              alu_done_valid_i,
    output logic                              alu_done_ready_o,
    input  done_t                             alu_done_i,
    output logic            [       SEQS-1:0] perm_task_valid_o,
    input  logic            [       SEQS-1:0] perm_task_ready_i,
    output task_t           [       SEQS-1:0] perm_task_o,
    input  logic                              perm_done_valid_i,
    output logic                              perm_done_ready_o,
    input  done_t                             perm_done_i,
    output logic            [       SEQS-1:0] bconv_task_valid_o,
    input  logic            [       SEQS-1:0] bconv_task_ready_i,
    output task_t           [       SEQS-1:0] bconv_task_o,
    input  logic                              bconv_done_valid_i,
    output logic                              bconv_done_ready_o,
    input  done_t                             bconv_done_i,
    output logic            [       JOBS-1:0] job_abort_o,
    output logic                              job_end_valid_o,
    output agt_job_t                          job_end_o,
    output agt_part_t       [       JOBS-1:0] part_o,
    input  logic                              spad_fault_valid_i,
    input  agt_spad_fault_t                   spad_fault_i,
    input  logic            [       JOBS-1:0] spad_busy_i,
    output logic                              open_valid_o,
    input  logic                              open_ready_i,
    output open_t                             open_o,
    output logic                              discard_valid_o,
    input  logic                              discard_ready_i,
    output discard_t                          discard_o,
    input  logic                              stream_end_valid_i,
    input  end_t                              stream_end_i,
    input  logic            [       JOBS-1:0] load_busy_i,
    input  logic            [       JOBS-1:0] read_busy_i
);

  // Context table and dispatch
  logic [CONTEXTS-1:0] ctx_ready;
  logic desc_rd_en;
  agt_ctx_t desc_rd_ctx;
  logic [DESC_W-1:0] desc_rd_data;
  logic dispatch_valid;
  agt_ctx_t dispatch_ctx;
  logic finish_valid;
  logic finish_ready;
  agt_cmd_finish_t finish_data;

  // Job slots
  logic [JOBS-1:0] job_free;
  logic [JOBS-1:0] job_start;
  agt_cmd_job_t job;
  logic [7:0] job_cause;
  agt_addr_t job_fault_addr;
  agt_ctx_t [JOBS-1:0] job_ctx;
  logic [JOBS-1:0] const_req;
  agt_slot_t [JOBS-1:0] const_slot;
  agt_limb_t [JOBS-1:0] const_limb;
  logic [JOBS-1:0] const_gnt;
  logic [JOBS-1:0] const_rsp_valid;
  logic [JOBS-1:0] end_req;
  agt_cmd_end_t [JOBS-1:0] end_info;
  logic [JOBS-1:0] end_gnt;
  logic [JOBS-1:0] status_wait;
  logic [JOBS-1:0] finish;
  logic [JOBS-1:0] seq_open_valid;
  logic [JOBS-1:0] seq_open_ready;
  open_t [JOBS-1:0] seq_open;
  logic [JOBS-1:0] seq_open_partial;
  logic [JOBS-1:0] seq_discard_valid;
  logic [JOBS-1:0] seq_discard_ready;
  discard_t [JOBS-1:0] seq_discard;

  // Partitions
  logic [PAGE_W-1:0] alloc_pages;
  logic [1:0] alloc_align;
  logic alloc_fit;
  agt_row_t alloc_base;
  logic alloc_valid;
  agt_job_t alloc_job;

  agt_cmd_ring #(
      .dfetch_req_t(dfetch_req_t),
      .dfetch_rsp_t(dfetch_rsp_t)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctx_cfg_i         (ctx_cfg_i),
      .doorbell_valid_i  (doorbell_valid_i),
      .doorbell_i        (doorbell_i),
      .kill_valid_i      (kill_valid_i),
      .kill_ctx_i        (kill_ctx_i),
      .clear_valid_i     (clear_valid_i),
      .clear_ctx_i       (clear_ctx_i),
      .ctx_state_o       (ctx_state_o),
      .ctx_tail_o        (ctx_tail_o),
      .ctx_event_valid_o (ctx_event_valid_o),
      .ctx_event_o       (ctx_event_o),
      .dfetch_req_valid_o(dfetch_req_valid_o),
      .dfetch_req_ready_i(dfetch_req_ready_i),
      .dfetch_req_o      (dfetch_req_o),
      .dfetch_rsp_valid_i(dfetch_rsp_valid_i),
      .dfetch_rsp_ready_o(dfetch_rsp_ready_o),
      .dfetch_rsp_i      (dfetch_rsp_i),
      .ctx_ready_o       (ctx_ready),
      .desc_rd_en_i      (desc_rd_en),
      .desc_rd_ctx_i     (desc_rd_ctx),
      .desc_rd_data_o    (desc_rd_data),
      .dispatch_valid_i  (dispatch_valid),
      .dispatch_ctx_i    (dispatch_ctx),
      .finish_valid_i    (finish_valid),
      .finish_ready_o    (finish_ready),
      .finish_i          (finish_data)
  );

  agt_cmd_disp #(
      .SPAD_PAGES(SPAD_ROWS / PAGE_ROWS)
  ) u_disp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctx_cfg_i       (ctx_cfg_i),
      .ctx_state_i     (ctx_state_o),
      .ctx_ready_i     (ctx_ready),
      .slot_info_i     (slot_info_i),
      .kill_valid_i    (kill_valid_i),
      .kill_ctx_i      (kill_ctx_i),
      .desc_rd_en_o    (desc_rd_en),
      .desc_rd_ctx_o   (desc_rd_ctx),
      .desc_rd_data_i  (desc_rd_data),
      .job_free_i      (job_free),
      .start_o         (job_start),
      .job_o           (job),
      .job_cause_o     (job_cause),
      .job_fault_addr_o(job_fault_addr),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ctx_o  (dispatch_ctx),
      .acquire_valid_o (acquire_valid_o),
      .acquire_slot_o  (acquire_slot_o),
      .alloc_pages_o   (alloc_pages),
      .alloc_align_o   (alloc_align),
      .alloc_fit_i     (alloc_fit),
      .alloc_base_i    (alloc_base),
      .alloc_valid_o   (alloc_valid),
      .alloc_job_o     (alloc_job)
  );

  agt_cmd_alloc #(
      .SPAD_PAGES(SPAD_ROWS / PAGE_ROWS)
  ) u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pages_i      (alloc_pages),
      .align_i      (alloc_align),
      .fit_o        (alloc_fit),
      .base_o       (alloc_base),
      .alloc_valid_i(alloc_valid),
      .alloc_job_i  (alloc_job),
      .free_valid_i (job_end_valid_o),
      .free_job_i   (job_end_o),
      .part_o       (part_o)
  );

  // Sequencers, one per job slot
  for (genvar j = 0; j < JOBS; j++) begin : g_seq
    agt_cmd_seq #(
        .task_t   (task_t),
        .done_t   (done_t),
        .open_t   (open_t),
        .discard_t(discard_t),
        .end_t    (end_t),
        .JOB      (j)
    ) u_seq (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .start_i           (job_start[j]),
        .job_i             (job),
        .job_cause_i       (job_cause),
        .job_fault_addr_i  (job_fault_addr),
        .free_o            (job_free[j]),
        .ctx_o             (job_ctx[j]),
        .kill_valid_i      (kill_valid_i),
        .kill_ctx_i        (kill_ctx_i),
        .spad_fault_valid_i(spad_fault_valid_i && (spad_fault_i.job == agt_job_t'(j))),
        .spad_cause_i      (spad_fault_i.cause),
        .spad_busy_i       (spad_busy_i[j]),
        .const_req_o       (const_req[j]),
        .const_slot_o      (const_slot[j]),
        .const_limb_o      (const_limb[j]),
        .const_gnt_i       (const_gnt[j]),
        .const_rsp_valid_i (const_rsp_valid[j]),
        .const_rsp_i       (const_rsp_i),
        .strm_task_valid_o (strm_task_valid_o[j]),
        .strm_task_ready_i (strm_task_ready_i[j]),
        .strm_task_o       (strm_task_o[j]),
        .strm_done_valid_i (strm_done_valid_i && (strm_done_i.job == agt_job_t'(j))),
        .strm_done_i       (strm_done_i),
        .ntt_task_valid_o  (ntt_task_valid_o[j]),
        .ntt_task_ready_i  (ntt_task_ready_i[j]),
        .ntt_task_o        (ntt_task_o[j]),
        .ntt_done_valid_i  (ntt_done_valid_i && (ntt_done_i.job == agt_job_t'(j))),
        .ntt_done_i        (ntt_done_i),
        .alu_task_valid_o  (alu_task_valid_o[j]),
        .alu_task_ready_i  (alu_task_ready_i[j]),
        .alu_task_o        (alu_task_o[j]),
        .alu_done_valid_i  (alu_done_valid_i && (alu_done_i.job == agt_job_t'(j))),
        .alu_done_i        (alu_done_i),
        .perm_task_valid_o (perm_task_valid_o[j]),
        .perm_task_ready_i (perm_task_ready_i[j]),
        .perm_task_o       (perm_task_o[j]),
        .perm_done_valid_i (perm_done_valid_i && (perm_done_i.job == agt_job_t'(j))),
        .perm_done_i       (perm_done_i),
        .bconv_task_valid_o(bconv_task_valid_o[j]),
        .bconv_task_ready_i(bconv_task_ready_i[j]),
        .bconv_task_o      (bconv_task_o[j]),
        .bconv_done_valid_i(bconv_done_valid_i && (bconv_done_i.job == agt_job_t'(j))),
        .bconv_done_i      (bconv_done_i),
        .job_abort_o       (job_abort_o[j]),
        .end_req_o         (end_req[j]),
        .end_o             (end_info[j]),
        .end_gnt_i         (end_gnt[j]),
        .status_wait_o     (status_wait[j]),
        .finish_i          (finish[j]),
        .open_valid_o      (seq_open_valid[j]),
        .open_ready_i      (seq_open_ready[j]),
        .open_o            (seq_open[j]),
        .open_partial_o    (seq_open_partial[j]),
        .discard_valid_o   (seq_discard_valid[j]),
        .discard_ready_i   (seq_discard_ready[j]),
        .discard_o         (seq_discard[j]),
        .stream_end_valid_i(stream_end_valid_i && (stream_end_i.job == agt_job_t'(j))),
        .stream_end_i      (stream_end_i),
        .load_busy_i       (load_busy_i),
        .read_busy_i       (read_busy_i[j])
    );
  end

  // Completions are always taken
  assign strm_done_ready_o  = 1'b1;
  assign ntt_done_ready_o   = 1'b1;
  assign alu_done_ready_o   = 1'b1;
  assign perm_done_ready_o  = 1'b1;
  assign bconv_done_ready_o = 1'b1;

  agt_cmd_const u_const (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_i            (const_req),
      .slot_i           (const_slot),
      .limb_i           (const_limb),
      .gnt_o            (const_gnt),
      .const_req_valid_o(const_req_valid_o),
      .const_req_ready_i(const_req_ready_i),
      .const_req_slot_o (const_req_slot_o),
      .const_req_limb_o (const_req_limb_o),
      .const_rsp_valid_i(const_rsp_valid_i),
      .rsp_valid_o      (const_rsp_valid)
  );

  agt_cmd_end #(
      .swb_req_t(swb_req_t),
      .swb_rsp_t(swb_rsp_t)
  ) u_end (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .end_req_i      (end_req),
      .end_i          (end_info),
      .end_gnt_o      (end_gnt),
      .status_wait_i  (status_wait),
      .finish_o       (finish),
      .swb_req_valid_o(swb_req_valid_o),
      .swb_req_ready_i(swb_req_ready_i),
      .swb_req_o      (swb_req_o),
      .swb_rsp_valid_i(swb_rsp_valid_i),
      .swb_rsp_ready_o(swb_rsp_ready_o),
      .swb_rsp_i      (swb_rsp_i),
      .finish_valid_o (finish_valid),
      .finish_ready_i (finish_ready),
      .finish_data_o  (finish_data),
      .release_valid_o(release_valid_o),
      .release_slot_o (release_slot_o),
      .job_end_valid_o(job_end_valid_o),
      .job_end_o      (job_end_o)
  );

  // Pass stream openings and discards share one port of agt_strm each
  agt_cmd_open #(
      .open_t(open_t)
  ) u_open (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (seq_open_valid),
      .ready_o  (seq_open_ready),
      .open_i   (seq_open),
      .partial_i(seq_open_partial),
      .valid_o  (open_valid_o),
      .ready_i  (open_ready_i),
      .open_o   (open_o)
  );

  agt_hold_mux #(
      .N     (JOBS),
      .data_t(discard_t)
  ) u_discard_mux (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seq_discard_valid),
      .ready_o(seq_discard_ready),
      .data_i (seq_discard),
      .valid_o(discard_valid_o),
      .ready_i(discard_ready_i),
      .data_o (discard_o)
  );

`ifndef SYNTHESIS
  initial begin
    assert (SPAD_ROWS <= AGT_CFG.bank_depth && SPAD_ROWS % PAGE_ROWS == 0)
    else $fatal(1, "agt_cmd scratchpad rows past the bank depth or not whole pages");
  end

  logic one_job_per_ctx;

  always_comb begin
    one_job_per_ctx = 1'b1;
    for (int unsigned j = 0; j < JOBS; j++) begin
      for (int unsigned k = j + 1; k < JOBS; k++) begin
        if (!job_free[j] && !job_free[k] && (job_ctx[j] == job_ctx[k])) begin
          one_job_per_ctx = 1'b0;
        end
      end
    end
  end

  // At most one job per context, also in the form the formal flow reads
  assert property (@(posedge clk_i) !rst_ni || one_job_per_ctx);
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_job_per_ctx)
  else $error("agt_cmd two jobs of one context in flight");

  // Completions only for job slots in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_done_valid_i |-> !job_free[strm_done_i.job])
  else $error("agt_cmd stream completion for a free job slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ntt_done_valid_i |-> !job_free[ntt_done_i.job])
  else $error("agt_cmd transform completion for a free job slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alu_done_valid_i |-> !job_free[alu_done_i.job])
  else $error("agt_cmd ALU completion for a free job slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perm_done_valid_i |-> !job_free[perm_done_i.job])
  else $error("agt_cmd permutation completion for a free job slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bconv_done_valid_i |-> !job_free[bconv_done_i.job])
  else $error("agt_cmd conversion completion for a free job slot");

  // Stream handshakes hold their request while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_valid_o && !open_ready_i |=> open_valid_o && $stable(
      open_o
  ))
  else $error("agt_cmd stream opening changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   discard_valid_o && !discard_ready_i |=> discard_valid_o && $stable(
      discard_o
  ))
  else $error("agt_cmd stream discard changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stream_end_valid_i |-> !job_free[stream_end_i.job])
  else $error("agt_cmd stream end record for a free job slot");

  // Partition and slot reference follow the job
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acquire_valid_o |-> !slot_info_i[acquire_slot_o].pending)
  else $error("agt_cmd acquire on a pending slot");
`endif

endmodule
