// Sequencer of one job slot
//
// An NTT or INTT job runs limb by limb through NBUF scratchpad buffers taken
// round robin. Each limb reads its constants and loads its buffer, is
// transformed in place and is stored, and every step waits for the step before
// it on that buffer to complete. One limb therefore loads while the one before
// is transformed and an older one is stored. A fault or kill stops issue and
// holds job_abort until every issued task has come back, and the job then ends
// through the same path as a finished one.
module agt_cmd_seq
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter int unsigned JOB = 0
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
    output logic                  job_abort_o,
    output logic                  end_req_o,
    output agt_cmd_end_t          end_o,
    input  logic                  end_gnt_i,
    output logic                  status_wait_o,
    input  logic                  finish_i
);

  localparam int unsigned LIMB9_W = COUNT_W + 4;

  typedef enum logic [2:0] {
    S_FREE,
    S_SPAN,
    S_TRIM,
    S_BOUNDS,
    S_RUN,
    S_END,
    S_STATUS
  } seq_state_e;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NBUF-1:0] buf_set_t;

  seq_state_e state_q;
  agt_cmd_job_t job_q;

  // Byte and row geometry of the job
  logic [LIMB_BYTES_W-1:0] limb_bytes_q;
  logic [SPAN_W-1:0] span_q;
  agt_addr_t load_end_q;
  agt_addr_t store_end_q;
  agt_addr_t load_addr_q;
  agt_addr_t store_addr_q;
  agt_row_t [NBUF-1:0] buf_row_q;
  logic [LOGN_W-1:0] log_rows;
  logic [LIMB9_W-1:0] limbs9;

  assign log_rows = job_q.log_n - LOGN_W'(LOG_ROW_COEFS);
  assign limbs9   = {job_q.limbs, 3'b000} + LIMB9_W'(job_q.limbs);

  // Limb pointers: load, constant request, constant response, transform, store
  count_t load_ptr_q;
  count_t const_ptr_q;
  count_t const_rsp_ptr_q;
  count_t ntt_ptr_q;
  count_t store_ptr_q;
  count_t stored_q;

  // Buffer scoreboard
  buf_set_t in_use_q;
  buf_set_t load_out_q;
  buf_set_t load_done_q;
  buf_set_t const_done_q;
  buf_set_t ntt_out_q;
  buf_set_t ntt_done_q;
  buf_set_t store_out_q;
  count_t [NBUF-1:0] buf_limb_q;
  agt_limb_const_t [NBUF-1:0] consts_q;

  // Fault record
  logic abort_q;
  logic killed_q;
  logic fault_q;
  logic [7:0] cause_q;
  agt_addr_t fault_addr_q;

  // Task registers
  logic strm_valid_q;
  task_t strm_q;
  logic ntt_valid_q;
  task_t ntt_q;

  // Completions
  logic [TAG_W-2:0] strm_limb;
  logic [TAG_W-2:0] ntt_limb;
  logic [BUF_W-1:0] strm_buf;
  logic [BUF_W-1:0] ntt_buf;
  logic strm_is_store;
  logic [BUF_W-1:0] const_rsp_buf;

  assign strm_limb = strm_done_i.tag[TAG_W-2:0];
  assign ntt_limb = ntt_done_i.tag[TAG_W-2:0];
  assign strm_buf = strm_limb[BUF_W-1:0];
  assign ntt_buf = ntt_limb[BUF_W-1:0];
  assign strm_is_store = strm_done_i.tag[TAG_W-1];
  assign const_rsp_buf = const_rsp_ptr_q[BUF_W-1:0];

  // Issue
  logic active;
  logic running;
  logic strm_room;
  logic ntt_room;
  logic [BUF_W-1:0] load_buf;
  logic [BUF_W-1:0] ntt_buf_next;
  logic [BUF_W-1:0] store_buf;
  logic load_go;
  logic ntt_go;
  logic store_go;

  assign active = (state_q == S_SPAN) || (state_q == S_TRIM) || (state_q == S_BOUNDS) ||
      (state_q == S_RUN);
  assign running = (state_q == S_RUN) && !abort_q;
  assign strm_room = !strm_valid_q || strm_task_ready_i;
  assign ntt_room = !ntt_valid_q || ntt_task_ready_i;
  assign load_buf = load_ptr_q[BUF_W-1:0];
  assign ntt_buf_next = ntt_ptr_q[BUF_W-1:0];
  assign store_buf = store_ptr_q[BUF_W-1:0];

  // Stores go first, they free buffers
  assign store_go = running && (store_ptr_q != ntt_ptr_q) && ntt_done_q[store_buf] && strm_room;
  assign load_go = running && (load_ptr_q != job_q.limbs) && !in_use_q[load_buf] && strm_room &&
      !store_go;
  assign ntt_go = running && (ntt_ptr_q != load_ptr_q) && load_done_q[ntt_buf_next] &&
      const_done_q[ntt_buf_next] && ntt_room;

  assign const_req_o = running && (const_ptr_q != load_ptr_q);
  assign const_slot_o = job_q.slot;
  assign const_limb_o = agt_limb_t'(const_ptr_q);

  // Task payloads
  task_t load_task;
  task_t store_task;
  task_t ntt_task;

  always_comb begin
    load_task = '0;
    load_task.job = agt_job_t'(JOB);
    load_task.ctx = job_q.ctx;
    load_task.epoch = job_q.epoch;
    load_task.tag = {1'b0, (TAG_W - 1)'(load_ptr_q)};
    load_task.op = TASK_LOAD;
    load_task.log_n = job_q.log_n;
    load_task.limb = agt_limb_t'(load_ptr_q);
    load_task.dst_row = buf_row_q[load_buf];
    load_task.mem_addr = load_addr_q;
    load_task.oper_end = load_end_q;

    store_task = '0;
    store_task.job = agt_job_t'(JOB);
    store_task.ctx = job_q.ctx;
    store_task.epoch = job_q.epoch;
    store_task.tag = {1'b1, (TAG_W - 1)'(store_ptr_q)};
    store_task.op = TASK_STORE;
    store_task.log_n = job_q.log_n;
    store_task.limb = agt_limb_t'(store_ptr_q);
    store_task.src_row = buf_row_q[store_buf];
    store_task.mem_addr = store_addr_q;
    store_task.oper_end = store_end_q;

    ntt_task = '0;
    ntt_task.job = agt_job_t'(JOB);
    ntt_task.ctx = job_q.ctx;
    ntt_task.epoch = job_q.epoch;
    ntt_task.tag = {1'b0, (TAG_W - 1)'(ntt_ptr_q)};
    ntt_task.op = job_q.op;
    ntt_task.log_n = job_q.log_n;
    ntt_task.limb = agt_limb_t'(ntt_ptr_q);
    ntt_task.consts = consts_q[ntt_buf_next];
    ntt_task.src_row = buf_row_q[ntt_buf_next];
    ntt_task.dst_row = buf_row_q[ntt_buf_next];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strm_valid_q <= 1'b0;
      ntt_valid_q  <= 1'b0;
    end else begin
      if (store_go || load_go) begin
        strm_valid_q <= 1'b1;
      end else if (strm_task_ready_i) begin
        strm_valid_q <= 1'b0;
      end
      if (ntt_go) begin
        ntt_valid_q <= 1'b1;
      end else if (ntt_task_ready_i) begin
        ntt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_go) begin
      strm_q <= store_task;
    end else if (load_go) begin
      strm_q <= load_task;
    end
    if (ntt_go) begin
      ntt_q <= ntt_task;
    end
  end

  assign strm_task_valid_o = strm_valid_q;
  assign strm_task_o = strm_q;
  assign ntt_task_valid_o = ntt_valid_q;
  assign ntt_task_o = ntt_q;

  // Faults and kill
  logic kill_hit;
  logic strm_err;
  logic ntt_err;
  logic spad_hit;

  assign kill_hit = active && kill_valid_i && (kill_ctx_i == job_q.ctx);
  assign strm_err = active && strm_done_valid_i && strm_done_i.err;
  assign ntt_err  = active && ntt_done_valid_i && ntt_done_i.err;
  assign spad_hit = active && spad_fault_valid_i;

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
      if (kill_hit || strm_err || ntt_err || spad_hit) begin
        abort_q <= 1'b1;
      end
      if (kill_hit) begin
        killed_q <= 1'b1;
      end
      // The first cause is kept
      if (!fault_q) begin
        if (strm_err) begin
          fault_q <= 1'b1;
          cause_q <= strm_done_i.cause;
          fault_addr_q <= strm_done_i.err_addr;
        end else if (ntt_err) begin
          fault_q <= 1'b1;
          cause_q <= ntt_done_i.cause;
          fault_addr_q <= ntt_done_i.err_addr;
        end else if (spad_hit) begin
          fault_q <= 1'b1;
          cause_q <= spad_cause_i;
          fault_addr_q <= '0;
        end
      end
    end
  end

  // Scoreboard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ptr_q <= '0;
      const_ptr_q <= '0;
      const_rsp_ptr_q <= '0;
      ntt_ptr_q <= '0;
      store_ptr_q <= '0;
      stored_q <= '0;
      in_use_q <= '0;
      load_out_q <= '0;
      load_done_q <= '0;
      const_done_q <= '0;
      ntt_out_q <= '0;
      ntt_done_q <= '0;
      store_out_q <= '0;
    end else if (start_i) begin
      load_ptr_q <= '0;
      const_ptr_q <= '0;
      const_rsp_ptr_q <= '0;
      ntt_ptr_q <= '0;
      store_ptr_q <= '0;
      stored_q <= '0;
      in_use_q <= '0;
      load_out_q <= '0;
      load_done_q <= '0;
      const_done_q <= '0;
      ntt_out_q <= '0;
      ntt_done_q <= '0;
      store_out_q <= '0;
    end else begin
      // Completions
      if (strm_done_valid_i && strm_is_store) begin
        store_out_q[strm_buf] <= 1'b0;
        in_use_q[strm_buf] <= 1'b0;
        stored_q <= stored_q + 1'b1;
      end
      if (strm_done_valid_i && !strm_is_store) begin
        load_out_q[strm_buf]  <= 1'b0;
        load_done_q[strm_buf] <= 1'b1;
      end
      if (ntt_done_valid_i) begin
        ntt_out_q[ntt_buf]  <= 1'b0;
        ntt_done_q[ntt_buf] <= 1'b1;
      end
      if (const_rsp_valid_i) begin
        const_done_q[const_rsp_buf] <= 1'b1;
        const_rsp_ptr_q <= const_rsp_ptr_q + 1'b1;
      end

      // Issues
      if (load_go) begin
        in_use_q[load_buf] <= 1'b1;
        load_out_q[load_buf] <= 1'b1;
        load_done_q[load_buf] <= 1'b0;
        const_done_q[load_buf] <= 1'b0;
        ntt_done_q[load_buf] <= 1'b0;
        load_ptr_q <= load_ptr_q + 1'b1;
      end
      if (const_gnt_i) begin
        const_ptr_q <= const_ptr_q + 1'b1;
      end
      if (ntt_go) begin
        ntt_out_q[ntt_buf_next] <= 1'b1;
        ntt_ptr_q <= ntt_ptr_q + 1'b1;
      end
      if (store_go) begin
        store_out_q[store_buf] <= 1'b1;
        store_ptr_q <= store_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_go) begin
      buf_limb_q[load_buf] <= load_ptr_q;
    end
    if (const_rsp_valid_i) begin
      consts_q[const_rsp_buf] <= const_rsp_i;
    end
  end

  // Geometry, one add per cycle during setup
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
      load_addr_q <= job_i.src_addr;
      store_addr_q <= job_i.dst_addr;
    end
    if (state_q == S_SPAN) begin
      limb_bytes_q <= LIMB_BYTES_W'(9) << (job_q.log_n - 1'b1);
      span_q <= SPAN_W'(limbs9) << (job_q.log_n - 1'b1);
      for (int unsigned b = 0; b < NBUF; b++) begin
        buf_row_q[b] <= job_q.part_base + (agt_row_t'(b) << log_rows);
      end
    end
    if (state_q == S_TRIM) begin
      span_q <= span_q - SPAN_W'(BLOCK_BYTES);
    end
    if (state_q == S_BOUNDS) begin
      load_end_q  <= job_q.src_addr + AXI_ADDR_W'(span_q);
      store_end_q <= job_q.dst_addr + AXI_ADDR_W'(span_q);
    end
    if (load_go) begin
      load_addr_q <= load_addr_q + AXI_ADDR_W'(limb_bytes_q);
    end
    if (store_go) begin
      store_addr_q <= store_addr_q + AXI_ADDR_W'(limb_bytes_q);
    end
  end

  // Job sequence
  logic outstanding;
  logic complete;

  assign outstanding = ((load_out_q | ntt_out_q | store_out_q) != '0) || strm_valid_q ||
      ntt_valid_q || (const_ptr_q != const_rsp_ptr_q);
  assign complete = (stored_q == job_q.limbs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_FREE;
    end else begin
      unique case (state_q)
        S_FREE: begin
          if (start_i) begin
            state_q <= (job_cause_i != CAUSE_NONE) ? S_END : S_SPAN;
          end
        end
        S_SPAN: begin
          state_q <= S_TRIM;
        end
        S_TRIM: begin
          state_q <= S_BOUNDS;
        end
        S_BOUNDS: begin
          state_q <= S_RUN;
        end
        S_RUN: begin
          if (!outstanding && (abort_q || complete)) begin
            state_q <= S_END;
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
  // Task handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_task_valid_o && !strm_task_ready_i |=>
                   strm_task_valid_o && $stable(
      strm_task_o
  ))
  else $error("agt_cmd_seq %0d stream task changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ntt_task_valid_o && !ntt_task_ready_i |=>
                   ntt_task_valid_o && $stable(
      ntt_task_o
  ))
  else $error("agt_cmd_seq %0d transform task changed while stalled", JOB);

  // Completions match issued tasks
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_done_valid_i && strm_is_store |->
                   store_out_q[strm_buf] && (buf_limb_q[strm_buf][TAG_W-2:0] == strm_limb))
  else $error("agt_cmd_seq %0d store completion without its task", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_done_valid_i && !strm_is_store |->
                   load_out_q[strm_buf] && (buf_limb_q[strm_buf][TAG_W-2:0] == strm_limb))
  else $error("agt_cmd_seq %0d load completion without its task", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ntt_done_valid_i |->
                   ntt_out_q[ntt_buf] && (buf_limb_q[ntt_buf][TAG_W-2:0] == ntt_limb))
  else $error("agt_cmd_seq %0d transform completion without its task", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (strm_done_valid_i |-> strm_done_i.job == agt_job_t'(JOB)) and
                   (ntt_done_valid_i |-> ntt_done_i.job == agt_job_t'(JOB)))
  else $error("agt_cmd_seq %0d completion routed to the wrong job slot", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   const_rsp_valid_i |-> (const_ptr_q != const_rsp_ptr_q))
  else $error("agt_cmd_seq %0d constants without a request", JOB);

  // Sequence
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> free_o)
  else $error("agt_cmd_seq %0d started while busy", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_gnt_i |-> end_req_o)
  else $error("agt_cmd_seq %0d end granted without a request", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> status_wait_o)
  else $error("agt_cmd_seq %0d status response without a write", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_gnt_i |-> const_req_o)
  else $error("agt_cmd_seq %0d constant grant without a request", JOB);
`endif

endmodule
