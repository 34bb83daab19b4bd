// Sequencer of one job slot
//
// A job runs as a list of phases, and each phase as a run of threads, one per
// limb, that each walk a short limb program of tasks on agt_strm and the units.
// Most opcodes take one to three phases planned by agt_cmd_plan, and a key
// switch takes many, planned by agt_ksw. Up to THREADS threads are in flight
// in a ring of slots, each with its own buffers, and a thread issues its next
// task only when the one before has completed, so one limb loads while older
// ones compute and store. A key switch output thread also loads its first
// operands ahead of its program. A phase starts when every thread of the phase
// before has ended, except that agt_ksw may let the next phase start once the
// current one has started its last thread, with a barrier after that phase.
// A fault or kill stops issue, waits for every issued task and then
// ends the job. A job ends only once agt_spad holds no access of its slot, so a
// scratchpad fault of its last read reaches it before the status.
module agt_cmd_seq
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter int unsigned JOB = 0,
    parameter int unsigned SPAD_PAGES = PAGES
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  agt_cmd_job_t          job_i,
    input  logic            [7:0] job_cause_i,
    input  agt_addr_t             job_fault_addr_i,
    output logic                  free_o,
    output agt_ctx_t              ctx_o,
    input  logic                  kill_valid_i,
    input  agt_ctx_t              kill_ctx_i,
    input  logic                  spad_fault_valid_i,
    input  logic            [7:0] spad_cause_i,
    input  logic                  spad_busy_i,
    output logic                  const_req_o,
    output agt_slot_t             const_slot_o,
    output agt_limb_t             const_limb_o,
    input  logic                  const_gnt_i,
    input  logic                  const_rsp_valid_i,
    input  agt_limb_const_t       const_rsp_i,
    output logic                  strm_task_valid_o,
    input  logic                  strm_task_ready_i,
    output task_t                 strm_task_o,
    input  logic                  strm_done_valid_i,
    input  done_t                 strm_done_i,
    output logic                  ntt_task_valid_o,
    input  logic                  ntt_task_ready_i,
    output task_t                 ntt_task_o,
    input  logic                  ntt_done_valid_i,
    input  done_t                 ntt_done_i,
    output logic                  alu_task_valid_o,
    input  logic                  alu_task_ready_i,
    output task_t                 alu_task_o,
    input  logic                  alu_done_valid_i,
    input  done_t                 alu_done_i,
    output logic                  perm_task_valid_o,
    input  logic                  perm_task_ready_i,
    output task_t                 perm_task_o,
    input  logic                  perm_done_valid_i,
    input  done_t                 perm_done_i,
    output logic                  bconv_task_valid_o,
    input  logic                  bconv_task_ready_i,
    output task_t                 bconv_task_o,
    input  logic                  bconv_done_valid_i,
    input  done_t                 bconv_done_i,
    output logic                  job_abort_o,
    output logic                  end_req_o,
    output agt_cmd_end_t          end_o,
    input  logic                  end_gnt_i,
    output logic                  status_wait_o,
    input  logic                  finish_i
);

  localparam int unsigned UNITS = 5;
  localparam int unsigned DONE_CNT_W = $clog2(UNITS + 1);

  typedef enum logic [2:0] {
    S_FREE,
    S_SPAN,
    S_TRIM,
    S_BOUNDS,
    S_PHASE,
    S_RUN,
    S_END,
    S_STATUS
  } seq_state_e;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [THREAD_W-1:0] thread_t;
  typedef logic [THREADS-1:0] thread_set_t;
  typedef logic [BUF_IDX_W-1:0] buf_idx_t;

  // Control of a thread slot
  typedef struct packed {
    logic active;
    logic busy;
    agt_cmd_prog_e prog;
    logic [PC_W-1:0] pc;
    agt_cmd_step_t step;
    logic const_need;
    logic const_asked;
    logic const_ok;
    logic [1:0] early_left;
    logic early_busy;
    logic [PC_W-1:0] early_pc;
    logic older;
  } slot_ctl_t;

  seq_state_e state_q;
  agt_cmd_job_t job_q;

  // Fault record
  logic abort_q;
  logic killed_q;
  logic fault_q;
  logic [7:0] cause_q;
  agt_addr_t fault_addr_q;

  // Job plan
  logic [LOGN_W-1:0] log_rows;
  logic [LIMB_BYTES_W-1:0] limb_bytes_q;
  agt_addr_t end0_q;
  agt_addr_t end1_q;
  agt_addr_t end2_q;
  agt_addr_t start0;
  agt_row_t row_table_q;
  agt_row_t row_last_q;
  agt_row_t row_source_q;
  agt_alu_op_e sub_main_q;
  agt_alu_op_e sub_last_q;
  logic [PHASE_W-1:0] phase_q;
  count_t limb_off_q;
  count_t idx_off_q;
  count_t bconv_count;
  logic [PHASE_W-1:0] next_phase;
  logic bconv_overlap;

  // Phase plan, from agt_cmd_plan or for a key switch from agt_ksw
  logic ksw_job;
  logic phase_last;
  agt_cmd_prog_e phase_prog;
  count_t phase_count;
  logic [THREAD_W:0] phase_width;
  logic [1:0] phase_per;
  logic phase_by_index;
  buf_idx_t phase_buf_base;
  logic plan_last;
  agt_cmd_prog_e plan_prog;
  count_t plan_count;
  logic [THREAD_W:0] plan_width;
  logic [1:0] plan_per;
  logic plan_by_index;
  buf_idx_t plan_buf_base;
  logic ksw_ready;
  logic ksw_overlap;
  logic ksw_chain;
  logic ksw_last;
  agt_cmd_prog_e ksw_prog;
  count_t ksw_count;
  logic [THREAD_W:0] ksw_width;
  logic [1:0] ksw_per;
  logic ksw_by_index;
  buf_idx_t ksw_buf_base;
  logic [7:0] ksw_bconv_count;
  agt_addr_t [MEMS-1:0] ksw_end;
  logic ksw_next_valid;
  agt_limb_t ksw_next_limb;
  logic [TABLE_IDX_W-1:0] ksw_next_index;
  logic [TABLE_IDX_W-1:0] ksw_next_index2;
  logic ksw_next_group_last;
  agt_addr_t [MEMS-1:0] ksw_next_addr;
  logic ksw_advance;
  logic thread_go;
  agt_addr_t [MEMS-1:0] end_addr;

  assign ksw_job = (job_q.opcode == OP_KEYSWITCH);
  assign phase_last = ksw_job ? ksw_last : plan_last;
  assign phase_prog = ksw_job ? ksw_prog : plan_prog;
  assign phase_count = ksw_job ? ksw_count : plan_count;
  assign phase_width = ksw_job ? ksw_width : plan_width;
  assign phase_per = ksw_job ? ksw_per : plan_per;
  assign phase_by_index = ksw_job ? ksw_by_index : plan_by_index;
  assign phase_buf_base = ksw_job ? ksw_buf_base : plan_buf_base;
  assign end_addr = ksw_job ? ksw_end : {end2_q, end2_q, end2_q, end1_q, end0_q};

  agt_cmd_plan u_plan (
      .clk_i        (clk_i),
      .job_i        (job_q),
      .phase_i      (phase_q),
      .span_i       (state_q == S_SPAN),
      .trim_i       (state_q == S_TRIM),
      .bounds_i     (state_q == S_BOUNDS),
      .load_i       (state_q == S_PHASE),
      .log_rows_o   (log_rows),
      .limb_bytes_o (limb_bytes_q),
      .end0_o       (end0_q),
      .end1_o       (end1_q),
      .end2_o       (end2_q),
      .start0_o     (start0),
      .row_table_o  (row_table_q),
      .row_last_o   (row_last_q),
      .row_source_o (row_source_q),
      .sub_main_o   (sub_main_q),
      .sub_last_o   (sub_last_q),
      .prog_o       (plan_prog),
      .count_o      (plan_count),
      .width_o      (plan_width),
      .per_o        (plan_per),
      .by_index_o   (plan_by_index),
      .buf_base_o   (plan_buf_base),
      .limb_off_o   (limb_off_q),
      .idx_off_o    (idx_off_q),
      .bconv_count_o(bconv_count),
      .next_phase_o (next_phase),
      .overlap_o    (bconv_overlap),
      .last_o       (plan_last)
  );

  agt_ksw #(
      .JOB       (JOB),
      .SPAD_PAGES(SPAD_PAGES)
  ) u_ksw (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_q),
      .start_i          (start_i),
      .setup_i          ((state_q == S_SPAN) && ksw_job),
      .advance_i        (ksw_advance),
      .thread_go_i      (thread_go && ksw_job),
      .ready_o          (ksw_ready),
      .overlap_o        (ksw_overlap),
      .chain_o          (ksw_chain),
      .prog_o           (ksw_prog),
      .count_o          (ksw_count),
      .width_o          (ksw_width),
      .per_o            (ksw_per),
      .by_index_o       (ksw_by_index),
      .buf_base_o       (ksw_buf_base),
      .last_o           (ksw_last),
      .bconv_count_o    (ksw_bconv_count),
      .end_o            (ksw_end),
      .next_valid_o     (ksw_next_valid),
      .next_limb_o      (ksw_next_limb),
      .next_table_idx_o (ksw_next_index),
      .next_table_idx2_o(ksw_next_index2),
      .next_group_last_o(ksw_next_group_last),
      .next_addr_o      (ksw_next_addr)
  );

  // Thread slots
  slot_ctl_t [THREADS-1:0] slot_q;
  agt_limb_t [THREADS-1:0] slot_limb_q;
  logic [THREADS-1:0][TABLE_IDX_W-1:0] slot_table_idx_q;
  logic [THREADS-1:0][TABLE_IDX_W-1:0] slot_table_idx2_q;
  logic [THREADS-1:0] slot_group_last_q;
  agt_row_t [THREADS-1:0] slot_row_a_q;
  agt_row_t [THREADS-1:0] slot_row_b_q;
  agt_row_t [THREADS-1:0] slot_row_c_q;
  agt_addr_t [THREADS-1:0][MEMS-1:0] slot_addr_q;
  agt_limb_const_t [THREADS-1:0] slot_consts;

  // Thread start
  count_t started_q;
  count_t ended_q;
  count_t old_left_q;
  logic phase_step;
  thread_t tail_q;
  agt_addr_t ptr0_q;
  agt_addr_t ptr1_q;
  agt_addr_t ptr2_q;
  logic running;
  buf_idx_t new_buf;
  agt_limb_t new_limb;
  agt_cmd_prog_e new_prog;
  buf_idx_t slot_offset;

  assign running = (state_q == S_RUN) && !abort_q;
  assign thread_go = running && (started_q != phase_count) && !slot_q[tail_q].active &&
      (!ksw_job || ksw_next_valid);
  assign new_prog = phase_prog;
  assign new_limb = ksw_job ? ksw_next_limb : agt_limb_t'(started_q + limb_off_q);

  always_comb begin
    unique case (phase_per)
      2'd0: slot_offset = '0;
      2'd1: slot_offset = buf_idx_t'(tail_q);
      2'd2: slot_offset = buf_idx_t'(tail_q) << 1;
      default: slot_offset = (buf_idx_t'(tail_q) << 1) + buf_idx_t'(tail_q);
    endcase
    if (phase_by_index) begin
      new_buf = phase_buf_base + buf_idx_t'(started_q);
    end else begin
      new_buf = phase_buf_base + slot_offset;
    end
  end

  function automatic agt_row_t buf_row(input agt_row_t base, input buf_idx_t index,
                                       input logic [LOGN_W-1:0] shift);
    return base + (agt_row_t'(index) << shift);
  endfunction

  // Completions, one per unit
  logic [UNITS-1:0] unit_done;
  done_t [UNITS-1:0] unit_done_data;
  thread_t [UNITS-1:0] unit_slot;
  thread_set_t slot_done;
  thread_set_t early_done;
  thread_set_t slot_ends;
  logic [DONE_CNT_W-1:0] end_count;
  logic [DONE_CNT_W-1:0] end_old_count;
  logic strm_is_store;
  logic strm_is_early;

  assign unit_done = {
    bconv_done_valid_i, perm_done_valid_i, alu_done_valid_i, ntt_done_valid_i, strm_done_valid_i
  };
  assign unit_done_data = {bconv_done_i, perm_done_i, alu_done_i, ntt_done_i, strm_done_i};
  assign strm_is_store = strm_done_i.tag[TAG_W-1];
  assign strm_is_early = (strm_done_i.tag[PC_W-1:0] >= EARLY_PC);

  always_comb begin
    slot_done  = '0;
    early_done = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      unit_slot[u] = unit_done_data[u].tag[PC_W+THREAD_W-1:PC_W];
      if (unit_done[u]) begin
        if ((u == 0) && strm_is_early) begin
          early_done[unit_slot[u]] = 1'b1;
        end else begin
          slot_done[unit_slot[u]] = 1'b1;
        end
      end
    end
  end

  // A thread ends when its next step is the end of its program
  agt_cmd_step_t [THREADS-1:0] next_step;

  always_comb begin
    end_count = '0;
    end_old_count = '0;
    for (int unsigned s = 0; s < THREADS; s++) begin
      next_step[s] = prog_step(slot_q[s].prog, slot_q[s].pc + 1'b1);
      slot_ends[s] = slot_done[s] && (next_step[s].unit == UNIT_NONE);
      if (slot_q[s].older) begin
        end_old_count = end_old_count + DONE_CNT_W'(slot_ends[s]);
      end else begin
        end_count = end_count + DONE_CNT_W'(slot_ends[s]);
      end
    end
  end

  // Task issue
  thread_set_t slot_ready;
  thread_set_t early_ready;
  agt_cmd_step_t [THREADS-1:0] early_step;
  logic [THREADS-1:0][PC_W-1:0] early_pc;
  logic issue_valid;
  thread_t issue_slot;
  logic issue_early;
  logic issue_load;
  logic [1:0] loads_q;
  logic load_busy;

  // Two loads in flight, the second queued in agt_strm while the first drains
  localparam logic [1:0] LOADS_MAX = 2'd2;

  assign load_busy = (loads_q == LOADS_MAX);
  logic store_busy_q;

  agt_cmd_step_t [THREADS-1:0] slot_step;
  logic [THREADS-1:0][PC_W-1:0] slot_pc;
  thread_set_t slot_busy;
  thread_set_t slot_early_busy;

  for (genvar s = 0; s < THREADS; s++) begin : g_ready
    assign slot_step[s] = slot_q[s].step;
    assign slot_pc[s] = slot_q[s].pc;
    assign slot_busy[s] = slot_q[s].busy;
    assign slot_early_busy[s] = slot_q[s].early_busy;
    // The gate step waits for the loads that ran ahead
    assign slot_ready[s] = running && slot_q[s].active && !slot_q[s].busy &&
        (slot_q[s].step.unit != UNIT_NONE) && (!slot_q[s].step.consts || slot_q[s].const_ok) &&
        ((slot_q[s].pc != EARLY_GATE) || (slot_q[s].early_left == '0));
    assign early_ready[s] = running && slot_q[s].active && (slot_q[s].early_left != '0) &&
        !slot_q[s].early_busy;
    assign early_step[s] = prog_early_step(slot_q[s].prog, slot_q[s].early_pc);
    assign early_pc[s] = slot_q[s].early_pc;
  end

  assign issue_load = issue_early || (slot_q[issue_slot].step.unit == UNIT_LOAD);

  agt_cmd_issue #(
      .task_t(task_t),
      .JOB   (JOB)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (slot_ready),
      .early_ready_i     (early_ready),
      .early_step_i      (early_step),
      .early_pc_i        (early_pc),
      .oldest_i          (tail_q),
      .load_busy_i       (load_busy),
      .store_busy_i      (store_busy_q),
      .step_i            (slot_step),
      .pc_i              (slot_pc),
      .limb_i            (slot_limb_q),
      .table_idx_i       (slot_table_idx_q),
      .table_idx2_i      (slot_table_idx2_q),
      .group_last_i      (slot_group_last_q),
      .row_a_i           (slot_row_a_q),
      .row_b_i           (slot_row_b_q),
      .row_c_i           (slot_row_c_q),
      .addr_i            (slot_addr_q),
      .consts_i          (slot_consts),
      .ctx_i             (job_q.ctx),
      .epoch_i           (job_q.epoch),
      .log_n_i           (job_q.log_n),
      .bconv_count_i     (ksw_job ? ksw_bconv_count : bconv_count),
      .galois_i          (job_q.galois),
      .eval_i            (job_q.eval),
      .sub_main_i        (sub_main_q),
      .sub_last_i        (sub_last_q),
      .row_table_i       (row_table_q),
      .row_last_i        (row_last_q),
      .row_source_i      (row_source_q),
      .end_i             (end_addr),
      .issue_valid_o     (issue_valid),
      .issue_slot_o      (issue_slot),
      .issue_early_o     (issue_early),
      .strm_task_valid_o (strm_task_valid_o),
      .strm_task_ready_i (strm_task_ready_i),
      .strm_task_o       (strm_task_o),
      .ntt_task_valid_o  (ntt_task_valid_o),
      .ntt_task_ready_i  (ntt_task_ready_i),
      .ntt_task_o        (ntt_task_o),
      .alu_task_valid_o  (alu_task_valid_o),
      .alu_task_ready_i  (alu_task_ready_i),
      .alu_task_o        (alu_task_o),
      .perm_task_valid_o (perm_task_valid_o),
      .perm_task_ready_i (perm_task_ready_i),
      .perm_task_o       (perm_task_o),
      .bconv_task_valid_o(bconv_task_valid_o),
      .bconv_task_ready_i(bconv_task_ready_i),
      .bconv_task_o      (bconv_task_o)
  );


  // Constant requests go out oldest first and come back in order
  thread_set_t const_want;
  thread_t const_pick;
  thread_t const_rsp_slot;
  logic const_pending;

  for (genvar s = 0; s < THREADS; s++) begin : g_want
    assign const_want[s] = running && slot_q[s].active && slot_q[s].const_need &&
        !slot_q[s].const_asked;
  end

  agt_cmd_seq_const #(
      .JOB(JOB)
  ) u_const (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .want_i           (const_want),
      .oldest_i         (tail_q),
      .slot_i           (job_q.slot),
      .limb_i           (slot_limb_q),
      .const_req_o      (const_req_o),
      .const_slot_o     (const_slot_o),
      .const_limb_o     (const_limb_o),
      .const_gnt_i      (const_gnt_i),
      .const_rsp_valid_i(const_rsp_valid_i),
      .const_rsp_i      (const_rsp_i),
      .pick_o           (const_pick),
      .rsp_thread_o     (const_rsp_slot),
      .pending_o        (const_pending),
      .consts_o         (slot_consts)
  );

  // Faults and kill
  logic overlap_fault;
  logic active;
  logic kill_hit;
  logic spad_hit;
  logic [UNITS-1:0] unit_err;
  logic err_any;
  logic [7:0] err_cause;
  agt_addr_t err_addr;

  assign active = (state_q != S_FREE) && (state_q != S_END) && (state_q != S_STATUS);
  assign kill_hit = active && kill_valid_i && (kill_ctx_i == job_q.ctx);
  assign spad_hit = active && spad_fault_valid_i;
  assign overlap_fault = (state_q == S_PHASE) && ((ksw_job && ksw_ready && ksw_overlap) ||
                                                  bconv_overlap);

  always_comb begin
    err_any   = 1'b0;
    err_cause = unit_done_data[0].cause;
    err_addr  = unit_done_data[0].err_addr;
    for (int unsigned u = 0; u < UNITS; u++) begin
      unit_err[u] = active && unit_done[u] && unit_done_data[u].err;
      if (unit_err[u] && !err_any) begin
        err_any   = 1'b1;
        err_cause = unit_done_data[u].cause;
        err_addr  = unit_done_data[u].err_addr;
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
      if (kill_hit || err_any || spad_hit || overlap_fault) begin
        abort_q <= 1'b1;
      end
      if (kill_hit) begin
        killed_q <= 1'b1;
      end
      // The first cause is kept
      if (!fault_q) begin
        if (err_any) begin
          fault_q <= 1'b1;
          cause_q <= err_cause;
          fault_addr_q <= err_addr;
        end else if (spad_hit) begin
          fault_q <= 1'b1;
          cause_q <= spad_cause_i;
          fault_addr_q <= '0;
        end else if (overlap_fault) begin
          fault_q <= 1'b1;
          cause_q <= CAUSE_FIELD;
          fault_addr_q <= '0;
        end
      end
    end
  end

  // Scoreboard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      started_q <= '0;
      ended_q <= '0;
      old_left_q <= '0;
      tail_q <= '0;
      loads_q <= '0;
      store_busy_q <= 1'b0;
    end else if (start_i) begin
      slot_q <= '0;
      started_q <= '0;
      ended_q <= '0;
      old_left_q <= '0;
      tail_q <= '0;
      loads_q <= '0;
      store_busy_q <= 1'b0;
    end else begin
      // Completions
      for (int unsigned s = 0; s < THREADS; s++) begin
        if (slot_done[s]) begin
          slot_q[s].busy <= 1'b0;
          slot_q[s].pc   <= slot_q[s].pc + 1'b1;
          slot_q[s].step <= next_step[s];
        end
        if (slot_ends[s]) begin
          slot_q[s].active <= 1'b0;
        end
        if (early_done[s]) begin
          slot_q[s].early_busy <= 1'b0;
          slot_q[s].early_left <= slot_q[s].early_left - 1'b1;
          slot_q[s].early_pc   <= slot_q[s].early_pc + 1'b1;
        end
      end
      ended_q <= ended_q + count_t'(end_count);
      old_left_q <= old_left_q - count_t'(end_old_count);
      if (strm_done_valid_i && strm_is_store) begin
        store_busy_q <= 1'b0;
      end
      // Loads in flight
      loads_q <= loads_q + 2'(issue_valid && issue_load) - 2'(strm_done_valid_i && !strm_is_store);

      // Constants
      if (const_gnt_i) begin
        slot_q[const_pick].const_asked <= 1'b1;
      end
      if (const_rsp_valid_i) begin
        slot_q[const_rsp_slot].const_ok <= 1'b1;
      end

      // Issue
      if (issue_valid && issue_early) begin
        slot_q[issue_slot].early_busy <= 1'b1;
      end else if (issue_valid) begin
        slot_q[issue_slot].busy <= 1'b1;
        if (slot_q[issue_slot].step.unit == UNIT_STORE) begin
          store_busy_q <= 1'b1;
        end
      end

      // A new thread
      if (thread_go) begin
        slot_q[tail_q] <= '{
            active: 1'b1,
            busy: 1'b0,
            prog: new_prog,
            pc: '0,
            step: prog_step(new_prog, '0),
            const_need: (new_prog != PROG_BC_TABLE),
            const_asked: 1'b0,
            const_ok: 1'b0,
            early_left: prog_early_count(new_prog),
            early_busy: 1'b0,
            early_pc: EARLY_PC,
            older: 1'b0
        };
        started_q <= started_q + 1'b1;
        tail_q <= (32'(tail_q) + 1 == 32'(phase_width)) ? '0 : tail_q + 1'b1;
      end

      // Next phase; threads still running finish as older ones
      if (phase_step) begin
        started_q  <= '0;
        ended_q    <= '0;
        old_left_q <= started_q - ended_q - count_t'(end_count);
        if (started_q - ended_q == count_t'(end_count)) begin
          tail_q <= '0;
        end
        for (int unsigned s = 0; s < THREADS; s++) begin
          slot_q[s].older <= slot_q[s].active && !slot_ends[s];
        end
      end
    end
  end

  // Thread data
  always_ff @(posedge clk_i) begin
    if (thread_go) begin
      slot_limb_q[tail_q] <= new_limb;
      if (ksw_job) begin
        slot_table_idx_q[tail_q] <= ksw_next_index;
      end else if (new_prog inside {PROG_BC_OUTPUT, PROG_BC_OUT_ADD}) begin
        slot_table_idx_q[tail_q] <= ((TABLE_IDX_W'(started_q) + 1'b1) << $clog2(TABLE_RECORD)) +
            TABLE_IDX_W'(idx_off_q);
      end else begin
        slot_table_idx_q[tail_q] <= TABLE_IDX_W'(started_q + idx_off_q);
      end
      slot_table_idx2_q[tail_q] <= ksw_next_index2;
      if (ksw_job) begin
        slot_group_last_q[tail_q] <= ksw_next_group_last;
      end else begin
        slot_group_last_q[tail_q] <= (started_q[1:0] == 2'd3) || (started_q + 1'b1 == phase_count);
      end
      slot_row_a_q[tail_q] <= buf_row(job_q.part_base, new_buf, log_rows);
      // A partial sum goes to the shared buffer of the thread's parity
      slot_row_b_q[tail_q] <= buf_row(
          job_q.part_base,
          (new_prog == PROG_BC_OUT_ADD) ?
                                      phase_buf_base + buf_idx_t'(BCONV_OUT_BUFS + 32'(tail_q[0])) :
                                      new_buf + buf_idx_t'(1),
          log_rows
      );
      slot_row_c_q[tail_q] <= buf_row(job_q.part_base, new_buf + buf_idx_t'(2), log_rows);
      slot_addr_q[tail_q] <= ksw_job ? ksw_next_addr : {ptr2_q, ptr2_q, ptr2_q, ptr1_q, ptr0_q};
    end
  end

  // Operand pointers advance one limb per thread
  always_ff @(posedge clk_i) begin
    if (state_q == S_PHASE) begin
      ptr0_q <= start0;
      ptr1_q <= job_q.addr1;
      ptr2_q <= job_q.addr2;
    end else if (thread_go) begin
      ptr0_q <= ptr0_q + AXI_ADDR_W'(limb_bytes_q);
      ptr1_q <= ptr1_q + AXI_ADDR_W'(limb_bytes_q);
      ptr2_q <= ptr2_q + AXI_ADDR_W'(limb_bytes_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end
  end

  // Job sequence
  logic outstanding;
  logic phase_done;

  assign outstanding = (slot_busy != '0) || (slot_early_busy != '0) || const_pending;
  logic phase_chain;

  assign phase_done  = (started_q == phase_count) && (ended_q == phase_count) && (old_left_q == '0);
  assign phase_chain = ksw_job && ksw_chain && (started_q == phase_count) && (old_left_q == '0);
  assign phase_step  = (state_q == S_RUN) && !abort_q && (phase_done || phase_chain) && !phase_last;
  assign ksw_advance = phase_step && ksw_job;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_FREE;
      phase_q <= '0;
    end else begin
      unique case (state_q)
        S_FREE: begin
          if (start_i) begin
            state_q <= (job_cause_i != CAUSE_NONE) ? S_END : S_SPAN;
            phase_q <= '0;
          end
        end
        S_SPAN: begin
          state_q <= S_TRIM;
        end
        S_TRIM: begin
          state_q <= S_BOUNDS;
        end
        S_BOUNDS: begin
          state_q <= S_PHASE;
        end
        S_PHASE: begin
          if (!ksw_job || ksw_ready) begin
            state_q <= S_RUN;
          end
        end
        S_RUN: begin
          if (abort_q) begin
            if (!outstanding && !spad_busy_i) begin
              state_q <= S_END;
            end
          end else if (phase_done && phase_last && !spad_busy_i) begin
            state_q <= S_END;
          end else if (phase_step) begin
            state_q <= S_PHASE;
            phase_q <= next_phase;
          end
        end
        S_END: begin
          if (end_gnt_i) begin
            state_q <= S_STATUS;
          end
        end
        S_STATUS: begin
          if (finish_i) begin
            state_q <= S_FREE;
          end
        end
        default: begin
          state_q <= S_FREE;
        end
      endcase
    end
  end

  // Status of the ended job
  logic [7:0] code;
  logic [7:0] cause;

  always_comb begin
    if (killed_q) begin
      code  = CODE_KILLED;
      cause = CAUSE_KILL;
    end else if (fault_q) begin
      code  = CODE_FAULT;
      cause = cause_q;
    end else begin
      code  = CODE_DONE;
      cause = CAUSE_NONE;
    end
  end

  assign end_req_o = (state_q == S_END);
  assign end_o = '{
          ctx: job_q.ctx,
          slot: job_q.slot,
          desc_addr: job_q.desc_addr,
          status: '{reserved: '0, epoch: job_q.epoch, cause: cause, code: code},
          fault_addr: (fault_q && !killed_q) ? fault_addr_q : '0
      };

  assign free_o = (state_q == S_FREE);
  assign ctx_o = job_q.ctx;
  assign status_wait_o = (state_q == S_STATUS);
  assign job_abort_o = abort_q && active;

`ifndef SYNTHESIS
  // Completions match issued tasks
  for (genvar u = 0; u < UNITS; u++) begin : g_done_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     unit_done[u] && !((u == 0) && strm_is_early) |->
                     slot_q[unit_slot[u]].busy &&
                     (unit_done_data[u].tag[PC_W-1:0] == slot_q[unit_slot[u]].pc) &&
                     (unit_done_data[u].job == agt_job_t'(JOB)))
    else $error("agt_cmd_seq %0d completion of unit %0d without its task", JOB, u);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_done_valid_i && strm_is_early |->
                   slot_q[unit_slot[0]].early_busy && !strm_is_store &&
                   (strm_done_i.tag[PC_W-1:0] == slot_q[unit_slot[0]].early_pc) &&
                   (strm_done_i.job == agt_job_t'(JOB)))
  else $error("agt_cmd_seq %0d early load completion without its task", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_done_valid_i && !strm_is_early |->
                   (slot_q[unit_slot[0]].step.unit == (strm_is_store ? UNIT_STORE : UNIT_LOAD)))
  else $error("agt_cmd_seq %0d stream completion of the wrong kind", JOB);
  for (genvar s = 0; s < THREADS; s++) begin : g_early_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_ends[s] |-> (slot_q[s].early_left == '0) && !slot_q[s].early_busy)
    else $error("agt_cmd_seq %0d thread %0d ended with loads ahead outstanding", JOB, s);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ntt_done_valid_i |-> (slot_q[unit_slot[1]].step.unit == UNIT_NTT))
  else $error("agt_cmd_seq %0d transform completion for another step", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alu_done_valid_i |-> (slot_q[unit_slot[2]].step.unit == UNIT_ALU))
  else $error("agt_cmd_seq %0d ALU completion for another step", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perm_done_valid_i |-> (slot_q[unit_slot[3]].step.unit == UNIT_PERM))
  else $error("agt_cmd_seq %0d permutation completion for another step", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bconv_done_valid_i |-> (slot_q[unit_slot[4]].step.unit == UNIT_BCONV))
  else $error("agt_cmd_seq %0d conversion completion for another step", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   const_rsp_valid_i |-> slot_q[const_rsp_slot].const_asked)
  else $error("agt_cmd_seq %0d constants without a request", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid |-> (issue_early ? early_ready[issue_slot] : slot_ready[issue_slot]))
  else $error("agt_cmd_seq %0d issue from a thread that is not ready", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == S_RUN) |-> (started_q <= phase_count) && (ended_q <= started_q))
  else $error("agt_cmd_seq %0d thread counts out of range", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) loads_q <= LOADS_MAX)
  else $error("agt_cmd_seq %0d more loads in flight than agt_strm takes", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(old_left_q) <= THREADS)
  else $error("agt_cmd_seq %0d older threads out of range", JOB);

  // Sequence
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> free_o)
  else $error("agt_cmd_seq %0d started while busy", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_gnt_i |-> end_req_o)
  else $error("agt_cmd_seq %0d end granted without a request", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> status_wait_o)
  else $error("agt_cmd_seq %0d status response without a write", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_req_o |-> !outstanding)
  else $error("agt_cmd_seq %0d ends with tasks outstanding", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_req_o |-> !spad_busy_i)
  else $error("agt_cmd_seq %0d ends with scratchpad accesses in flight", JOB);
`endif

endmodule
