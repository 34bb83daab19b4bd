// Sequencer of one job slot
//
// A job runs as a list of phases, and each phase as a run of threads, one per
// limb, that each walk a short limb program of tasks on agt_strm and the units.
// Most opcodes take one to three phases planned by agt_cmd_plan, and a key
// switch takes many, planned by agt_ksw, whose ALU passes stream their key and
// accumulator limbs through agt_ksw_pass. Up to THREADS threads are in flight
// in a ring of slots, and a thread issues its next task only when the one
// before has completed, or its next LOAD while its LOAD is in flight. A phase
// starts when every thread and pass of the phase before has ended, except that
// agt_ksw may let the next phase start once the current one has started its
// last thread. A fault or kill stops issue, waits for every issued task and
// opened stream and then ends the job, once agt_spad holds no access of its
// slot and agt_strm no read burst of it.
module agt_cmd_seq
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter type open_t = agt_stream_open_t,
    parameter type discard_t = agt_stream_discard_t,
    parameter type end_t = agt_stream_end_t,
    parameter int unsigned JOB = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  agt_cmd_job_t               job_i,
    input  logic            [     7:0] job_cause_i,
    input  agt_addr_t                  job_fault_addr_i,
    output logic                       free_o,
    output agt_ctx_t                   ctx_o,
    input  logic                       kill_valid_i,
    input  agt_ctx_t                   kill_ctx_i,
    input  logic                       spad_fault_valid_i,
    input  logic            [     7:0] spad_cause_i,
    input  logic                       spad_busy_i,
    output logic                       const_req_o,
    output agt_slot_t                  const_slot_o,
    output agt_limb_t                  const_limb_o,
    input  logic                       const_gnt_i,
    input  logic                       const_rsp_valid_i,
    input  agt_limb_const_t            const_rsp_i,
    output logic                       strm_task_valid_o,
    input  logic                       strm_task_ready_i,
    output task_t                      strm_task_o,
    input  logic                       strm_done_valid_i,
    input  done_t                      strm_done_i,
    output logic                       ntt_task_valid_o,
    input  logic                       ntt_task_ready_i,
    output task_t                      ntt_task_o,
    input  logic                       ntt_done_valid_i,
    input  done_t                      ntt_done_i,
    output logic                       alu_task_valid_o,
    input  logic                       alu_task_ready_i,
    output task_t                      alu_task_o,
    input  logic                       alu_done_valid_i,
    input  done_t                      alu_done_i,
    output logic                       perm_task_valid_o,
    input  logic                       perm_task_ready_i,
    output task_t                      perm_task_o,
    input  logic                       perm_done_valid_i,
    input  done_t                      perm_done_i,
    output logic                       bconv_task_valid_o,
    input  logic                       bconv_task_ready_i,
    output task_t                      bconv_task_o,
    input  logic                       bconv_done_valid_i,
    input  done_t                      bconv_done_i,
    output logic                       job_abort_o,
    output logic                       end_req_o,
    output agt_cmd_end_t               end_o,
    input  logic                       end_gnt_i,
    output logic                       status_wait_o,
    input  logic                       finish_i,
    output logic                       open_valid_o,
    input  logic                       open_ready_i,
    output open_t                      open_o,
    output logic                       open_partial_o,
    output logic                       discard_valid_o,
    input  logic                       discard_ready_i,
    output discard_t                   discard_o,
    input  logic                       stream_end_valid_i,
    input  end_t                       stream_end_i,
    input  logic            [SEQS-1:0] load_busy_i,
    input  logic                       read_busy_i
);

  localparam int unsigned UNITS = 5;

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

  seq_state_e state_q;
  agt_cmd_job_t job_q;

  // Fault record
  logic abort_q;
  logic [7:0] status_code;
  logic [7:0] status_cause;
  agt_addr_t status_fault_addr;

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
  logic ksw_step_ok;
  logic ksw_yield;
  logic ksw_inputs;
  logic ksw_acc_wait;
  logic [7:0] ksw_phase;
  logic ksw_started_all;
  logic ksw_ended_all;
  logic ksw_older_idle;
  logic ksw_convs_done;
  logic ksw_special_done;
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
  logic ksw_next_late;
  agt_addr_t [MEMS-1:0] ksw_next_addr;
  logic ksw_advance;
  logic thread_go;
  logic pass_idle;
  logic pass_earlier_idle;
  logic pass_special_idle;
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
      .JOB(JOB)
  ) u_ksw (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_q),
      .start_i          (start_i),
      .setup_i          ((state_q == S_SPAN) && ksw_job),
      .advance_i        (ksw_advance),
      .thread_go_i      (thread_go && ksw_job),
      .started_all_i    (ksw_started_all),
      .ended_all_i      (ksw_ended_all),
      .older_idle_i     (ksw_older_idle),
      .convs_done_i     (ksw_convs_done),
      .special_done_i   (ksw_special_done),
      .passes_idle_i    (pass_idle),
      .earlier_idle_i   (pass_earlier_idle),
      .ready_o          (ksw_ready),
      .overlap_o        (ksw_overlap),
      .step_ok_o        (ksw_step_ok),
      .yield_o          (ksw_yield),
      .inputs_o         (ksw_inputs),
      .acc_wait_o       (ksw_acc_wait),
      .phase_o          (ksw_phase),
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
      .next_late_o      (ksw_next_late),
      .next_addr_o      (ksw_next_addr)
  );

  // Thread slots
  agt_cmd_slot_t [THREADS-1:0] slot_q;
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
  thread_t in_tail_q;
  thread_t new_slot;
  logic in_ring;
  logic running;

  assign running = (state_q == S_RUN) && !abort_q;
  assign in_ring = ksw_job && (phase_prog inside {PROG_BC_TABLE, PROG_KS_IN, PROG_KS_MIN});

  agt_cmd_seq_data u_data (
      .clk_i           (clk_i),
      .phase_i         (state_q == S_PHASE),
      .go_i            (thread_go),
      .slot_i          (new_slot),
      .started_i       (started_q),
      .ksw_job_i       (ksw_job),
      .prog_i          (phase_prog),
      .count_i         (phase_count),
      .per_i           (phase_per),
      .by_index_i      (phase_by_index),
      .buf_base_i      (phase_buf_base),
      .part_base_i     (job_q.part_base),
      .log_rows_i      (log_rows),
      .limb_bytes_i    (limb_bytes_q),
      .limb_off_i      (limb_off_q),
      .idx_off_i       (idx_off_q),
      .start0_i        (start0),
      .addr1_i         (job_q.addr1),
      .addr2_i         (job_q.addr2),
      .ksw_limb_i      (ksw_next_limb),
      .ksw_table_idx_i (ksw_next_index),
      .ksw_table_idx2_i(ksw_next_index2),
      .ksw_group_last_i(ksw_next_group_last),
      .ksw_addr_i      (ksw_next_addr),
      .limb_o          (slot_limb_q),
      .table_idx_o     (slot_table_idx_q),
      .table_idx2_o    (slot_table_idx2_q),
      .group_last_o    (slot_group_last_q),
      .row_a_o         (slot_row_a_q),
      .row_b_o         (slot_row_b_q),
      .row_c_o         (slot_row_c_q),
      .addr_o          (slot_addr_q)
  );

  // Completions, one per unit
  logic [UNITS-1:0] unit_done;
  done_t [UNITS-1:0] unit_done_data;
  thread_t alu_slot;
  agt_cmd_step_t [THREADS-1:0] next_step;
  thread_set_t follow;
  logic issue_valid;
  thread_t issue_slot;
  logic load_busy;
  logic store_busy;
  thread_t const_pick;
  thread_t const_rsp_slot;

  assign unit_done = {
    bconv_done_valid_i, perm_done_valid_i, alu_done_valid_i, ntt_done_valid_i, strm_done_valid_i
  };
  assign unit_done_data = {bconv_done_i, perm_done_i, alu_done_i, ntt_done_i, strm_done_i};
  assign alu_slot = alu_done_i.tag[PC_W+THREAD_W-1:PC_W];

  agt_cmd_seq_slots #(
      .done_t(done_t),
      .UNITS (UNITS),
      .JOB   (JOB)
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .running_i        (running),
      .hold_i           (ksw_job && !ksw_next_valid),
      .ksw_i            (ksw_job),
      .in_ring_i        (in_ring),
      .prog_i           (phase_prog),
      .count_i          (phase_count),
      .width_i          (phase_width),
      .phase_step_i     (phase_step),
      .done_valid_i     (unit_done),
      .done_i           (unit_done_data),
      .issue_valid_i    (issue_valid),
      .issue_slot_i     (issue_slot),
      .const_gnt_i      (const_gnt_i),
      .const_pick_i     (const_pick),
      .const_rsp_valid_i(const_rsp_valid_i),
      .const_rsp_slot_i (const_rsp_slot),
      .slot_o           (slot_q),
      .next_step_o      (next_step),
      .follow_o         (follow),
      .go_o             (thread_go),
      .tail_o           (tail_q),
      .in_tail_o        (in_tail_q),
      .new_slot_o       (new_slot),
      .started_o        (started_q),
      .ended_o          (ended_q),
      .old_left_o       (old_left_q),
      .load_busy_o      (load_busy),
      .store_busy_o     (store_busy)
  );

  // Task issue
  thread_set_t slot_ready;
  thread_set_t input_pending;
  thread_set_t ntt_held;
  thread_set_t group_armed;
  thread_set_t slot_run;
  thread_set_t group_finish;

  agt_cmd_step_t [THREADS-1:0] offer_step;
  logic [THREADS-1:0][PC_W-1:0] offer_pc;
  logic [THREADS-1:0][PC_W-1:0] slot_pc;
  thread_set_t slot_busy;
  thread_set_t pass_ready;
  logic [THREADS-1:0][PASS_W-1:0] slot_pass;

  // Step a thread offers, its current one or a LOAD behind its LOAD in flight
  for (genvar s = 0; s < THREADS; s++) begin : g_ready
    assign offer_step[s] = follow[s] ? next_step[s] : slot_q[s].step;
    assign offer_pc[s] = follow[s] ? slot_pc[s] + 1'b1 : slot_pc[s];
    assign slot_pc[s] = slot_q[s].pc;
    assign slot_busy[s] = slot_q[s].busy;
    assign slot_run[s] = running && slot_q[s].active && (!slot_q[s].busy || follow[s]) &&
        (offer_step[s].unit != UNIT_NONE) && (!offer_step[s].consts || slot_q[s].const_ok) &&
        (!offer_step[s].pass || pass_ready[s]) && !ntt_held[s];
    assign slot_ready[s] = (slot_run[s] && ((offer_step[s].unit != UNIT_BCONV) || group_armed[s])) ||
        group_finish[s];
  end

  // Conversion groups
  //
  // agt_bconv holds a group open, with its arbiter on this sequencer, until the
  // group's last BCONV task. A kill or fault between two tasks of a group would
  // leave the group open and the issued tasks without completion. A group's
  // first BCONV therefore issues only once every member has started and holds
  // its constants, and after an abort the members of a group that has begun
  // still issue their BCONV tasks, so the group always closes.
  localparam int unsigned GROUP_IDS = 4;
  typedef logic [$clog2(GROUP_IDS)-1:0] group_id_t;

  group_id_t [THREADS-1:0] slot_group_q;
  group_id_t group_next_q;
  logic [GROUP_IDS-1:0] group_started_q;
  logic [GROUP_IDS-1:0] group_begun_q;
  logic [GROUP_IDS-1:0] group_waiting;
  logic go_group_last;
  logic bconv_issue;

  assign go_group_last = ksw_job ? ksw_next_group_last :
      ((started_q[1:0] == 2'd3) || (started_q + 1'b1 == phase_count));
  assign bconv_issue = issue_valid && (offer_step[issue_slot].unit == UNIT_BCONV);

  always_comb begin
    group_waiting = '0;
    for (int unsigned t = 0; t < THREADS; t++) begin
      if (slot_q[t].active && !slot_q[t].busy && (slot_q[t].step.unit == UNIT_BCONV) &&
          slot_q[t].step.consts && !slot_q[t].const_ok) begin
        group_waiting[slot_group_q[t]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < THREADS; s++) begin : g_group
    assign group_armed[s] = group_started_q[slot_group_q[s]] && !group_waiting[slot_group_q[s]];
    assign group_finish[s] = (state_q == S_RUN) && abort_q && slot_q[s].active &&
        !slot_q[s].busy && (slot_q[s].step.unit == UNIT_BCONV) &&
        group_begun_q[slot_group_q[s]] && (!slot_q[s].step.consts || slot_q[s].const_ok);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_next_q <= '0;
      group_started_q <= '0;
      group_begun_q <= '0;
    end else if (start_i) begin
      group_next_q <= '0;
      group_started_q <= '0;
      group_begun_q <= '0;
    end else begin
      if (bconv_issue) begin
        group_begun_q[slot_group_q[issue_slot]] <= 1'b1;
      end
      if (thread_go) begin
        group_started_q[group_next_q] <= go_group_last;
        group_begun_q[group_next_q]   <= 1'b0;
        if (go_group_last) begin
          group_next_q <= group_next_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (thread_go) begin
      slot_group_q[new_slot] <= group_next_q;
    end
  end

  // Late transforms of a key switch. An older thread's forward transform waits
  // while a thread of the current input phase has not yet issued its inverse
  // transform. A held thread never blocks the input threads, so once those
  // that could start are past their transforms the hold lifts.
  //
  // A thread of a late group holds its forward transform from its start
  // until the input phase after its own has issued its last inverse
  // transform. Input threads have their own ring of slots, so that phase
  // never waits for a slot the held threads keep.
  thread_set_t slot_late_q;
  logic late_release;

  assign late_release = ksw_yield && ksw_started_all && (input_pending == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_late_q <= '0;
    end else if (thread_go) begin
      slot_late_q[new_slot] <= ksw_job && ksw_next_late;
    end
  end

  for (genvar s = 0; s < THREADS; s++) begin : g_yield
    logic forward;
    logic late_held;

    assign forward = (offer_step[s].unit == UNIT_NTT) && (offer_step[s].op == TASK_NTT);
    assign input_pending[s] = slot_q[s].active && !slot_q[s].older &&
        (slot_q[s].prog inside {PROG_KS_IN, PROG_KS_MIN}) &&
        ((slot_q[s].step.unit == UNIT_LOAD) ||
         ((slot_q[s].step.unit == UNIT_NTT) && !slot_q[s].busy));
    assign late_held = slot_late_q[s] && (!slot_q[s].older || (ksw_inputs && !late_release));
    assign ntt_held[s] = ksw_job && forward &&
        ((ksw_yield && slot_q[s].older && (input_pending != '0)) || late_held);
  end


  agt_cmd_issue #(
      .task_t(task_t),
      .JOB   (JOB)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (slot_ready),
      .oldest_i          (tail_q),
      .in_oldest_i       (in_tail_q),
      .load_busy_i       (load_busy),
      .store_busy_i      (store_busy),
      .step_i            (offer_step),
      .pc_i              (offer_pc),
      .limb_i            (slot_limb_q),
      .table_idx_i       (slot_table_idx_q),
      .table_idx2_i      (slot_table_idx2_q),
      .group_last_i      (slot_group_last_q),
      .row_a_i           (slot_row_a_q),
      .row_b_i           (slot_row_b_q),
      .row_c_i           (slot_row_c_q),
      .addr_i            (slot_addr_q),
      .consts_i          (slot_consts),
      .pass_i            (slot_pass),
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
      .in_oldest_i      (in_tail_q),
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

  // Pass streams of a key switch. A thread asks for the pass of its current
  // step, or of its next one once the producer of its operand is issued.
  thread_set_t pass_want;
  logic [THREADS-1:0][PC_W-1:0] pass_want_pc;
  agt_cmd_step_t [THREADS-1:0] pass_want_step;
  logic pass_issue;
  logic pass_done;
  logic pass_hold;
  logic pass_fault_valid;
  logic [7:0] pass_fault_cause;
  agt_addr_t pass_fault_addr;

  // Dependency state of the key switch phases
  thread_set_t slot_older;
  thread_set_t slot_special;
  thread_set_t slot_converting;
  thread_set_t slot_special_run;

  for (genvar s = 0; s < THREADS; s++) begin : g_depend
    assign slot_older[s] = slot_q[s].older;
    assign slot_special[s] = (slot_limb_q[s] >= agt_limb_t'(job_q.q_limbs));
    assign slot_converting[s] = slot_q[s].active && !slot_q[s].older &&
        (slot_q[s].step.unit == UNIT_BCONV);
    assign slot_special_run[s] = slot_q[s].active && !slot_q[s].older && slot_special[s];
  end

  assign ksw_started_all = (started_q == phase_count);
  assign ksw_ended_all = (ended_q == phase_count);
  assign ksw_older_idle = (old_left_q == '0);
  assign ksw_convs_done = (slot_converting == '0);
  assign ksw_special_done = (slot_special_run == '0) && pass_special_idle;

  // A phase that started behind older output threads opens no pass until
  // they and every earlier pass have ended, because its passes read
  // accumulator limbs those may still write.
  thread_set_t acc_hold;

  for (genvar s = 0; s < THREADS; s++) begin : g_acc_hold
    assign acc_hold[s] = ksw_job && ksw_acc_wait && !slot_q[s].older &&
        (!ksw_older_idle || !pass_earlier_idle);
  end

  for (genvar s = 0; s < THREADS; s++) begin : g_pass_want
    logic here;

    assign here = slot_q[s].step.pass && !slot_q[s].busy;
    // A pass behind a load opens only once the load has completed. Its caps
    // would otherwise hold landing slots that the load may still wait for.
    assign pass_want[s] = running && slot_q[s].active && !acc_hold[s] &&
        (here || (slot_q[s].busy && next_step[s].pass && (slot_q[s].step.unit != UNIT_LOAD)));
    assign pass_want_pc[s] = here ? slot_q[s].pc : slot_q[s].pc + 1'b1;
    assign pass_want_step[s] = here ? slot_q[s].step : next_step[s];
  end

  assign pass_issue = issue_valid && (slot_q[issue_slot].step.unit == UNIT_ALU) &&
      slot_q[issue_slot].step.pass;
  assign pass_done = alu_done_valid_i && slot_q[alu_slot].step.pass;

  agt_ksw_pass #(
      .open_t   (open_t),
      .discard_t(discard_t),
      .end_t    (end_t),
      .JOB      (JOB)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .ctx_i          (job_q.ctx),
      .epoch_i        (job_q.epoch),
      .log_n_i        (job_q.log_n),
      .job_i          (job_q),
      .abort_i        (abort_q),
      .want_i         (pass_want),
      .older_i        (slot_older),
      .special_i      (slot_special),
      .want_pc_i      (pass_want_pc),
      .want_step_i    (pass_want_step),
      .addr_i         (slot_addr_q),
      .oldest_i       (tail_q),
      .in_oldest_i    (in_tail_q),
      .pc_i           (slot_pc),
      .ready_o        (pass_ready),
      .pass_o         (slot_pass),
      .issue_i        (pass_issue),
      .issue_thread_i (issue_slot),
      .done_i         (pass_done),
      .done_thread_i  (alu_slot),
      .done_err_i     (alu_done_i.err),
      .done_cause_i   (alu_done_i.cause),
      .load_busy_i    (load_busy_i),
      .open_valid_o   (open_valid_o),
      .open_ready_i   (open_ready_i),
      .open_o         (open_o),
      .open_partial_o (open_partial_o),
      .discard_valid_o(discard_valid_o),
      .discard_ready_i(discard_ready_i),
      .discard_o      (discard_o),
      .end_valid_i    (stream_end_valid_i),
      .end_i          (stream_end_i),
      .phase_step_i   (phase_step),
      .idle_o         (pass_idle),
      .earlier_idle_o (pass_earlier_idle),
      .special_idle_o (pass_special_idle),
      .fault_hold_o   (pass_hold),
      .fault_valid_o  (pass_fault_valid),
      .fault_cause_o  (pass_fault_cause),
      .fault_addr_o   (pass_fault_addr)
  );

  // Faults and kill
  logic overlap_fault;
  logic active;
  logic [UNITS-1:0] done_pass;

  assign active = (state_q != S_FREE) && (state_q != S_END) && (state_q != S_STATUS);
  assign overlap_fault = (state_q == S_PHASE) && ((ksw_job && ksw_ready && ksw_overlap) ||
                                                  bconv_overlap);
  assign done_pass = {2'b00, pass_done, 2'b00};

  agt_cmd_seq_fault #(
      .done_t(done_t),
      .UNITS (UNITS),
      .JOB   (JOB)
  ) u_fault (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .job_cause_i       (job_cause_i),
      .job_fault_addr_i  (job_fault_addr_i),
      .active_i          (active),
      .kill_i            (kill_valid_i && (kill_ctx_i == job_q.ctx)),
      .spad_fault_valid_i(spad_fault_valid_i),
      .spad_cause_i      (spad_cause_i),
      .overlap_i         (overlap_fault),
      .done_valid_i      (unit_done),
      .done_i            (unit_done_data),
      .done_pass_i       (done_pass),
      .pass_hold_i       (pass_hold),
      .pass_fault_valid_i(pass_fault_valid),
      .pass_cause_i      (pass_fault_cause),
      .pass_addr_i       (pass_fault_addr),
      .abort_o           (abort_q),
      .code_o            (status_code),
      .cause_o           (status_cause),
      .fault_addr_o      (status_fault_addr)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end
  end

  // Job sequence
  logic outstanding;
  logic phase_done;

  assign outstanding = (slot_busy != '0) || const_pending || !pass_idle;

  assign phase_done = (started_q == phase_count) && (ended_q == phase_count) && (old_left_q == '0) &&
      pass_idle;
  assign phase_step = (state_q == S_RUN) && !abort_q && (ksw_job ? ksw_step_ok : phase_done) &&
      !phase_last;

  // The phase code is the testbench's probe
  logic unused_ksw_phase;
  assign unused_ksw_phase = ^ksw_phase;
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
          // Only an aborted job waits for its read bursts. A normal end would wait
          // forever, since unclaimed landed prefetches stay until the end drops them.
          if (abort_q) begin
            if (!outstanding && !spad_busy_i && !read_busy_i) begin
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
  assign end_req_o = (state_q == S_END);
  assign end_o = '{
          ctx: job_q.ctx,
          slot: job_q.slot,
          desc_addr: job_q.desc_addr,
          status: '{reserved: '0, epoch: job_q.epoch, cause: status_cause, code: status_code},
          fault_addr: status_fault_addr
      };

  assign free_o = (state_q == S_FREE);
  assign ctx_o = job_q.ctx;
  assign status_wait_o = (state_q == S_STATUS);
  assign job_abort_o = abort_q && active;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid |-> slot_ready[issue_slot])
  else $error("agt_cmd_seq %0d issue from a thread that is not ready", JOB);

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_req_o |-> pass_idle)
  else $error("agt_cmd_seq %0d ends before every pass stream has ended", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_req_o && abort_q |-> !read_busy_i)
  else $error("agt_cmd_seq %0d aborted job ends with read bursts in flight", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && slot_q[issue_slot].step.pass |-> pass_ready[issue_slot])
  else $error("agt_cmd_seq %0d pass issued before its streams were open", JOB);

  // Key switch hazards of phases in flight at once
  thread_set_t source_reader;
  thread_set_t slot_reading_inputs;
  thread_set_t special_writer;
  logic dest_written_q;

  for (genvar s = 0; s < THREADS; s++) begin : g_source_reader
    assign source_reader[s] = slot_q[s].active && (slot_q[s].prog == PROG_KS_IN);
    assign slot_reading_inputs[s] = slot_q[s].active && (slot_q[s].step.unit == UNIT_BCONV);
    assign special_writer[s] = slot_q[s].active && slot_special[s] &&
        (slot_q[s].prog inside {PROG_KS_OUT_MUL, PROG_KS_OUT_MAC});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_written_q <= 1'b0;
    end else if (start_i) begin
      dest_written_q <= 1'b0;
    end else if (pass_issue && (slot_q[issue_slot].prog == PROG_KS_MOD_LAST)) begin
      dest_written_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && ksw_job && (slot_q[issue_slot].step.unit == UNIT_LOAD) &&
                   (slot_q[issue_slot].prog inside {PROG_KS_IN, PROG_KS_MIN}) |->
                   (slot_reading_inputs == '0))
  else $error("agt_cmd_seq %0d input buffer loaded while a conversion may read it", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_issue && (slot_q[issue_slot].prog == PROG_KS_MOD_LAST) |->
                   (source_reader == '0))
  else $error("agt_cmd_seq %0d destination written while a source limb is unread", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && ksw_job && (slot_q[issue_slot].step.unit == UNIT_LOAD) &&
                   (slot_q[issue_slot].step.mem == MEM_0) |-> !dest_written_q)
  else $error("agt_cmd_seq %0d source read after a destination write", JOB);
  // Pass streams open at once, from the openings and end records
  localparam int unsigned SIDS = 2 ** $bits(agt_sid_t);
  logic [SIDS-1:0] sid_open_q;
  logic [SIDS-1:0] sid_write_q;
  agt_addr_t [SIDS-1:0] sid_addr_q;
  logic open_fire;
  logic read_on_open_write;
  logic in_workspace;
  int unsigned writes_open;

  // A destination may partly overlap the source, which leaves its contents
  // undefined, so only workspace limbs are checked
  assign open_fire = open_valid_o && open_ready_i;
  assign in_workspace = (open_o.addr >= job_q.addr5) && (open_o.addr < ksw_end[MEM_2]);

  always_comb begin
    read_on_open_write = 1'b0;
    writes_open = 0;
    for (int unsigned i = 0; i < SIDS; i++) begin
      if (sid_open_q[i] && sid_write_q[i]) begin
        writes_open = writes_open + 1;
        if (!open_o.write && (open_o.addr == sid_addr_q[i]) && in_workspace) begin
          read_on_open_write = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_open_q <= '0;
    end else begin
      if (stream_end_valid_i) begin
        sid_open_q[stream_end_i.sid] <= 1'b0;
      end
      if (open_fire) begin
        sid_open_q[open_o.sid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_fire) begin
      sid_write_q[open_o.sid] <= open_o.write;
      sid_addr_q[open_o.sid]  <= open_o.addr;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) open_fire |-> !sid_open_q[open_o.sid])
  else $error("agt_cmd_seq %0d stream %0d opened again before its end record", JOB, open_o.sid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_fire |-> !read_on_open_write)
  else $error("agt_cmd_seq %0d limb read while a write stream to it has not ended", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_open <= 2)
  else $error("agt_cmd_seq %0d more than two passes hold a write stream", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(sid_open_q) <= 6)
  else $error("agt_cmd_seq %0d more pass streams open than two passes have", JOB);

  // Conversion groups close
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bconv_issue |-> group_started_q[slot_group_q[issue_slot]])
  else $error("agt_cmd_seq %0d conversion issued before its group has started", JOB);
  for (genvar s = 0; s < THREADS; s++) begin : g_group_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     end_req_o |-> !(slot_q[s].active && (slot_q[s].step.unit == UNIT_BCONV) &&
                                     group_begun_q[slot_group_q[s]]))
    else $error("agt_cmd_seq %0d job ends with a conversion group open", JOB);
  end

  // Rule 2 and the accumulator wait
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && ksw_job && slot_q[issue_slot].older &&
                   (slot_q[issue_slot].step.unit == UNIT_NTT) && ksw_yield |->
                   (input_pending == '0))
  else $error("agt_cmd_seq %0d late transform ahead of an inverse transform", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && ksw_job && slot_late_q[issue_slot] &&
                   (offer_step[issue_slot].unit == UNIT_NTT) &&
                   (offer_step[issue_slot].op == TASK_NTT) |->
                   slot_q[issue_slot].older && (!ksw_inputs || late_release))
  else $error("agt_cmd_seq %0d late group transformed before the next inputs", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ksw_job && (state_q == S_RUN) && (phase_prog == PROG_KS_MIN) &&
                   (started_q != '0) |-> (special_writer == '0) && pass_special_idle)
  else $error("agt_cmd_seq %0d special limb loaded before its last write", JOB);
`endif

endmodule
