// Pass streams of one sequencer
//
// An ALU pass of a key switch reads its key and accumulator limbs from read
// streams and writes its result to a write stream. Up to two passes of the job
// slot are open at a time, each owning three stream ids, and we open a pass for
// the oldest thread whose producer task has started. A pass issues only once
// all its streams are open, and it stays open until its ALU task has completed
// and every stream has sent its end record. We open the streams of one pass
// before those of the next, and tell agt_cmd while a pass is partly open so
// that no other job slot opens meanwhile. On an abort we open no more streams
// and discard those of the passes that were never issued, and the cause of a
// failed pass comes from its end records.
module agt_ksw_pass
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type open_t = agt_stream_open_t,
    parameter type discard_t = agt_stream_discard_t,
    parameter type end_t = agt_stream_end_t,
    parameter int unsigned JOB = 0,
    localparam int unsigned JOBS = AGT_CFG.job_slots
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  agt_ctx_t                                 ctx_i,
    input  agt_epoch_t                               epoch_i,
    input  agt_logn_t                                log_n_i,
    input  agt_cmd_job_t                             job_i,
    input  logic                                     abort_i,
    input  logic          [ THREADS-1:0]             want_i,
    input  logic          [ THREADS-1:0]             older_i,
    input  logic          [ THREADS-1:0]             special_i,
    input  logic          [ THREADS-1:0][  PC_W-1:0] want_pc_i,
    input  agt_cmd_step_t [ THREADS-1:0]             want_step_i,
    input  agt_addr_t     [ THREADS-1:0][  MEMS-1:0] addr_i,
    input  logic          [THREAD_W-1:0]             oldest_i,
    input  logic          [THREAD_W-1:0]             in_oldest_i,
    input  logic          [ THREADS-1:0][  PC_W-1:0] pc_i,
    output logic          [ THREADS-1:0]             ready_o,
    output logic          [ THREADS-1:0][PASS_W-1:0] pass_o,
    input  logic                                     issue_i,
    input  logic          [THREAD_W-1:0]             issue_thread_i,
    input  logic                                     done_i,
    input  logic          [THREAD_W-1:0]             done_thread_i,
    input  logic                                     done_err_i,
    input  logic          [         7:0]             done_cause_i,
    input  logic          [    JOBS-1:0]             load_busy_i,
    output logic                                     open_valid_o,
    input  logic                                     open_ready_i,
    output open_t                                    open_o,
    output logic                                     open_partial_o,
    output logic                                     discard_valid_o,
    input  logic                                     discard_ready_i,
    output discard_t                                 discard_o,
    input  logic                                     end_valid_i,
    input  end_t                                     end_i,
    input  logic                                     phase_step_i,
    output logic                                     idle_o,
    output logic                                     earlier_idle_o,
    output logic                                     special_idle_o,
    output logic                                     fault_hold_o,
    output logic                                     fault_valid_o,
    output logic          [         7:0]             fault_cause_o,
    output agt_addr_t                                fault_addr_o
);

  localparam int unsigned ROLES = 3;
  localparam int unsigned ROLE_WRITE = 2;

  typedef logic [THREAD_W-1:0] thread_t;
  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [ROLES-1:0] roles_t;

  typedef struct packed {
    logic valid;
    logic earlier;
    logic special;
    thread_t owner;
    logic [PC_W-1:0] pc;
    logic issued;
    logic completed;
    roles_t need;
    roles_t to_open;
    roles_t opened;
    roles_t ended;
    roles_t discarded;
    logic read_err;
    agt_addr_t read_addr;
    logic write_err;
    agt_addr_t write_addr;
    logic alu_err;
    logic [7:0] alu_cause;
    logic [STREAM_CAP_W-1:0] cap;
  } pass_ctl_t;

  pass_ctl_t [PASSES-1:0] pass_q;
  pass_ctl_t [PASSES-1:0] pass_d;
  agt_addr_t [PASSES-1:0][ROLES-1:0] pass_addr_q;

  // Stream id of a role of a pass, and back
  function automatic agt_sid_t sid_of(input pass_t pass, input logic [1:0] role);
    return agt_sid_t'(3 * 32'(pass) + 32'(role));
  endfunction

  function automatic pass_t pass_of(input agt_sid_t sid);
    return pass_t'(sid >= agt_sid_t'(ROLES));
  endfunction

  function automatic logic [1:0] role_of(input agt_sid_t sid);
    return (sid >= agt_sid_t'(ROLES)) ? 2'(sid - agt_sid_t'(ROLES)) : 2'(sid);
  endfunction

  // Passes of each thread's current step
  always_comb begin
    for (int unsigned s = 0; s < THREADS; s++) begin
      ready_o[s] = 1'b0;
      pass_o[s]  = '0;
      for (int unsigned p = 0; p < PASSES; p++) begin
        if (pass_q[p].valid && (pass_q[p].owner == thread_t'(s)) && (pass_q[p].pc == pc_i[s])) begin
          ready_o[s] = (pass_q[p].to_open == '0) && (pass_q[p].opened == pass_q[p].need) &&
              !pass_q[p].issued;
          pass_o[s] = pass_t'(p);
        end
      end
    end
  end

  // Oldest thread that wants a pass it does not hold
  logic [THREADS-1:0] asking;
  logic ask_any;
  thread_t ask;
  logic free_any;
  pass_t free_pass;
  logic grant;

  always_comb begin
    for (int unsigned s = 0; s < THREADS; s++) begin
      asking[s] = want_i[s];
      for (int unsigned p = 0; p < PASSES; p++) begin
        if (pass_q[p].valid && (pass_q[p].owner == thread_t'(s)) &&
            (pass_q[p].pc == want_pc_i[s])) begin
          asking[s] = 1'b0;
        end
      end
    end
    {ask_any, ask} = oldest_pick(asking, oldest_i, in_oldest_i);
    free_any = 1'b0;
    free_pass = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      if (!free_any && !pass_q[p].valid) begin
        free_any  = 1'b1;
        free_pass = pass_t'(p);
      end
    end
  end

  assign grant = ask_any && free_any && !abort_i;

  // Caps from the other job slots' load streams at the opening
  logic [JOB_W:0] others;
  roles_t ask_need;

  always_comb begin
    others = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      if ((j != JOB) && load_busy_i[j]) begin
        others = others + 1'b1;
      end
    end
  end

  // Roles of the asked pass. Every pass has at least one stream, and a pass
  // whose result stays in the rows has no write stream.
  assign ask_need[0] = pass_reads(
      want_step_i[ask].alu,
      want_step_i[ask].src,
      want_step_i[ask].src1,
      want_step_i[ask].src2,
      BUF_READ0
  );
  assign ask_need[1] = pass_reads(
      want_step_i[ask].alu,
      want_step_i[ask].src,
      want_step_i[ask].src1,
      want_step_i[ask].src2,
      BUF_READ1
  );
  assign ask_need[ROLE_WRITE] = !want_step_i[ask].to_rows;

  // Opening, one stream at a time and never while aborting
  logic open_any;
  pass_t open_pass;
  logic [1:0] open_role;
  logic open_load;
  logic open_take;
  logic [STREAM_BLOCKS_W-1:0] blocks;
  logic [PASSES-1:0] to_open;
  logic [PASSES-1:0] begun;
  logic [PASSES-1:0] open_pick;
  logic open_first;
  logic [STREAM_CAP_W-1:0] open_cap_now;
  logic [STREAM_CAP_W-1:0] open_cap;

  assign blocks = STREAM_BLOCKS_W'(LIMB_BLOCKS_UNIT) << (log_n_i - agt_logn_t'(LIMB_BLOCKS_SHIFT));

  // A pass whose opening has begun goes before the other one
  always_comb begin
    for (int unsigned p = 0; p < PASSES; p++) begin
      to_open[p] = pass_q[p].valid && (pass_q[p].to_open != '0);
      begun[p]   = to_open[p] && (pass_q[p].to_open != pass_q[p].need);
    end
    open_pick = (begun != '0) ? begun : to_open;
    open_any  = 1'b0;
    open_pass = '0;
    open_role = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      if (!open_any && open_pick[p]) begin
        open_any  = 1'b1;
        open_pass = pass_t'(p);
        open_role = pass_q[p].to_open[0] ? 2'd0 : (pass_q[p].to_open[1] ? 2'd1 : 2'd2);
      end
    end
  end

  // A pass takes its caps when its first stream opens, and keeps them for the rest
  assign open_first = (pass_q[open_pass].to_open == pass_q[open_pass].need);
  assign open_cap_now = pass_q[open_pass].need[1] ? (pass_cap(others) >> 1) : pass_cap(others);
  assign open_cap = open_first ? open_cap_now : pass_q[open_pass].cap;

  assign open_take = open_valid_o && open_ready_i;
  assign open_load = open_any && !abort_i && (!open_valid_o || open_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_o <= 1'b0;
    end else if (open_load) begin
      open_valid_o <= 1'b1;
    end else if (open_ready_i) begin
      open_valid_o <= 1'b0;
    end
  end

  // Partly open, some streams of a pass taken by agt_strm and others not.
  // The flag is registered from the next pass table, because agt_cmd_open
  // gates its arbiter with it and has no time left for our compare.
  logic [PASSES-1:0] partial_now;
  logic [PASSES-1:0] partial_next;
  logic partial_q;

  always_comb begin
    for (int unsigned p = 0; p < PASSES; p++) begin
      logic flight_next;

      flight_next = open_load ? (open_pass == pass_t'(p)) :
          (open_valid_o && !open_ready_i && (pass_of(open_o.sid) == pass_t'(p)));

      partial_now[p] = pass_q[p].valid && (pass_q[p].opened != '0) &&
          ((pass_q[p].to_open != '0) || (open_valid_o && (pass_of(open_o.sid) == pass_t'(p))));
      partial_next[p] = pass_d[p].valid && (pass_d[p].opened != '0) &&
          ((pass_d[p].to_open != '0) || flight_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
    end else begin
      partial_q <= (partial_next != '0);
    end
  end

  assign open_partial_o = partial_q;

  always_ff @(posedge clk_i) begin
    if (open_load) begin
      open_o <= '{
          job: agt_job_t'(JOB),
          ctx: ctx_i,
          epoch: epoch_i,
          sid: sid_of(open_pass, open_role),
          write: (open_role == 2'(ROLE_WRITE)),
          addr: pass_addr_q[open_pass][open_role],
          blocks: blocks,
          cap: (open_role == 2'(ROLE_WRITE)) ? '0 : open_cap
      };
    end
  end

  // Discards of the passes that were never issued, once no opening is in flight
  logic [PASS_STREAMS-1:0] discard_sids;
  logic discard_load;

  always_comb begin
    discard_sids = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      for (int unsigned r = 0; r < ROLES; r++) begin
        discard_sids[3*p+r] = pass_q[p].valid && !pass_q[p].issued && pass_q[p].opened[r] &&
            !pass_q[p].ended[r] && !pass_q[p].discarded[r];
      end
    end
  end

  assign discard_load = abort_i && !open_valid_o && !discard_valid_o && (discard_sids != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_valid_o <= 1'b0;
    end else if (discard_load) begin
      discard_valid_o <= 1'b1;
    end else if (discard_ready_i) begin
      discard_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (discard_load) begin
      discard_o <= '{job: agt_job_t'(JOB), sids: discard_sids};
    end
  end

  // End records and completions
  pass_t end_pass;
  logic [1:0] end_role;
  logic [PASSES-1:0] done_hit;
  logic [PASSES-1:0] issue_hit;
  logic [PASSES-1:0] retire;

  assign end_pass = pass_of(end_i.sid);
  assign end_role = role_of(end_i.sid);

  always_comb begin
    for (int unsigned p = 0; p < PASSES; p++) begin
      done_hit[p] = done_i && pass_q[p].valid && (pass_q[p].owner == done_thread_i) &&
          pass_q[p].issued && !pass_q[p].completed;
      issue_hit[p] = issue_i && pass_q[p].valid && (pass_q[p].owner == issue_thread_i) &&
          (pass_q[p].pc == pc_i[issue_thread_i]);
      retire[p] = pass_q[p].valid && (pass_q[p].to_open == '0) && (pass_q[p].ended == pass_q[p].opened) &&
          (pass_q[p].completed || (abort_i && !pass_q[p].issued)) &&
          !(open_valid_o && (pass_of(open_o.sid) == pass_t'(p)));
    end
  end

  // Cause of the first pass whose ALU task failed, else of a failed write stream
  logic claim_q;
  pass_t claim_pass_q;
  logic [PASSES-1:0] report;

  always_comb begin
    fault_valid_o = 1'b0;
    fault_cause_o = CAUSE_NONE;
    fault_addr_o  = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      report[p] = retire[p] && pass_q[p].issued &&
          (pass_q[p].read_err || pass_q[p].write_err || pass_q[p].alu_err) &&
          (!claim_q || (claim_pass_q == pass_t'(p)));
      if (report[p] && !fault_valid_o) begin
        fault_valid_o = 1'b1;
        if (pass_q[p].read_err) begin
          fault_cause_o = CAUSE_READ;
          fault_addr_o  = pass_q[p].read_addr;
        end else if (pass_q[p].write_err) begin
          fault_cause_o = CAUSE_WRITE;
          fault_addr_o  = pass_q[p].write_addr;
        end else begin
          fault_cause_o = pass_q[p].alu_cause;
        end
      end
    end
  end

  // Next pass table
  always_comb begin
    pass_d = pass_q;
    for (int unsigned p = 0; p < PASSES; p++) begin
      if (abort_i && !pass_q[p].issued) begin
        pass_d[p].to_open = '0;
      end
      if (open_load && (open_pass == pass_t'(p))) begin
        pass_d[p].to_open[open_role] = 1'b0;
        if (open_first) begin
          pass_d[p].cap = open_cap_now;
        end
      end
      if (open_take && (pass_of(open_o.sid) == pass_t'(p))) begin
        pass_d[p].opened[role_of(open_o.sid)] = 1'b1;
      end
      if (discard_load) begin
        pass_d[p].discarded = pass_q[p].discarded | discard_sids[3*p+:ROLES];
      end
      if (issue_hit[p]) begin
        pass_d[p].issued = 1'b1;
      end
      if (done_hit[p]) begin
        pass_d[p].completed = 1'b1;
        pass_d[p].alu_err   = done_err_i;
        pass_d[p].alu_cause = done_cause_i;
      end
      if (end_valid_i && (end_pass == pass_t'(p))) begin
        pass_d[p].ended[end_role] = 1'b1;
        if (end_i.err && (end_role == 2'(ROLE_WRITE)) && !pass_q[p].write_err) begin
          pass_d[p].write_err  = 1'b1;
          pass_d[p].write_addr = end_i.err_addr;
        end else if (end_i.err && (end_role != 2'(ROLE_WRITE)) && !pass_q[p].read_err) begin
          pass_d[p].read_err  = 1'b1;
          pass_d[p].read_addr = end_i.err_addr;
        end
      end
      if (phase_step_i) begin
        pass_d[p].earlier = 1'b1;
      end
      if (retire[p]) begin
        pass_d[p].valid = 1'b0;
      end
    end

    if (grant) begin
      pass_d[free_pass] = '{
          valid: 1'b1,
          earlier: older_i[ask] || phase_step_i,
          special: special_i[ask],
          owner: ask,
          pc: want_pc_i[ask],
          issued: 1'b0,
          completed: 1'b0,
          need: ask_need,
          to_open: ask_need,
          opened: '0,
          ended: '0,
          discarded: '0,
          read_err: 1'b0,
          read_addr: '0,
          write_err: 1'b0,
          write_addr: '0,
          alu_err: 1'b0,
          alu_cause: CAUSE_NONE,
          cap: '0
      };
    end

    if (start_i) begin
      pass_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
    end else begin
      pass_q <= pass_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      claim_pass_q <= '0;
    end else if (start_i) begin
      claim_q <= 1'b0;
      claim_pass_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PASSES; p++) begin
        if (done_hit[p] && done_err_i && !claim_q) begin
          claim_q <= 1'b1;
          claim_pass_q <= pass_t'(p);
        end
      end
      if (fault_valid_o) begin
        claim_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      pass_addr_q[free_pass][0] <= addr_i[ask][want_step_i[ask].mem];
      pass_addr_q[free_pass][1] <= addr_i[ask][want_step_i[ask].mem1];
      pass_addr_q[free_pass][2] <= addr_i[ask][want_step_i[ask].mem2];
    end
  end

  // A pass belongs to the phase of its thread, so one that a thread of an
  // earlier phase opens counts as earlier from the start. A pass granted in
  // the cycle of a phase step is marked earlier too, because its thread
  // becomes older only a cycle later and the grant overwrites the step's mark.
  logic [PASSES-1:0] pass_valid;
  logic [PASSES-1:0] pass_earlier;
  logic [PASSES-1:0] pass_special;

  for (genvar p = 0; p < PASSES; p++) begin : g_valid
    assign pass_valid[p]   = pass_q[p].valid;
    assign pass_earlier[p] = pass_q[p].valid && pass_q[p].earlier;
    assign pass_special[p] = pass_q[p].valid && pass_q[p].special;
  end

  assign idle_o = (pass_valid == '0) && !open_valid_o && !discard_valid_o;
  assign earlier_idle_o = (pass_earlier == '0);
  assign special_idle_o = (pass_special == '0);
  assign fault_hold_o = claim_q;

`ifndef SYNTHESIS
  // Stream handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_valid_o && !open_ready_i |=> open_valid_o && $stable(
      open_o
  ))
  else $error("agt_ksw_pass %0d opening changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   discard_valid_o && !discard_ready_i |=> discard_valid_o && $stable(
      discard_o
  ))
  else $error("agt_ksw_pass %0d discard changed while stalled", JOB);

  // Issue only with every stream of the pass open
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> ready_o[issue_thread_i])
  else $error("agt_ksw_pass %0d pass issued before its streams were open", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> (done_hit != '0))
  else $error("agt_ksw_pass %0d completion of a pass that was not issued", JOB);

  // Every opened stream ends once, and no stream id is opened twice before its end
  for (genvar p = 0; p < PASSES; p++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     end_valid_i && (end_pass == pass_t'(p)) |->
                     pass_q[p].valid && pass_q[p].opened[end_role] && !pass_q[p].ended[end_role])
    else $error("agt_ksw_pass %0d end record of stream %0d that is not open", JOB, end_i.sid);
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_take && (pass_of(
        open_o.sid
    ) == pass_t'(p)) |-> !pass_q[p].opened[role_of(
        open_o.sid
    )])
    else $error("agt_ksw_pass %0d stream %0d opened again before its end", JOB, open_o.sid);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pass_q[p].valid |-> ((pass_q[p].opened | pass_q[p].to_open) & ~pass_q[p].need) == '0)
    else $error("agt_ksw_pass %0d stream opened that its pass does not use", JOB);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant && phase_step_i && !start_i |=> pass_q[$past(
      free_pass
  )].earlier)
  else $error("agt_ksw_pass %0d pass granted in a phase step does not count as earlier", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> !pass_q[free_pass].valid)
  else $error("agt_ksw_pass %0d more passes opened than the job slot holds", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_partial_o == (partial_now != '0))
  else $error("agt_ksw_pass %0d partial flag disagrees with the pass state", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(begun))
  else $error("agt_ksw_pass %0d two passes partly opened", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o)
  else $error("agt_ksw_pass %0d job started with streams open", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid_i |-> (end_i.job == agt_job_t'(JOB)))
  else $error("agt_ksw_pass %0d end record of another job slot", JOB);

  // Limb order of a key switch, by limb index into its operands. A ModDown
  // writes destination limb i only after a pass has read source limb i, and a
  // workspace limb is read only after the end record of a write to it.
  localparam int unsigned ORDER_LIMBS = 256;

  typedef logic [7:0] order_limb_t;

  longint unsigned limb_bytes;
  longint unsigned source_bytes;
  longint unsigned work_bytes;
  int unsigned source_reads[ORDER_LIMBS];
  int unsigned dest_writes[ORDER_LIMBS];
  bit work_written[ORDER_LIMBS];
  agt_addr_t [1:0] dest_base;
  logic dest_early;
  logic work_unwritten;
  logic unused_job;

  assign dest_base = {job_i.addr3, job_i.addr2};
  assign unused_job = ^job_i;

  assign limb_bytes = longint'(9) << (job_i.log_n - 1);
  assign source_bytes = limb_bytes * longint'(job_i.limbs);
  assign work_bytes = limb_bytes * 2 * (longint'(job_i.limbs) + longint'(job_i.p_limbs));

  function automatic logic in_range(input agt_addr_t addr, input agt_addr_t base,
                                    input longint unsigned bytes);
    return (longint'(addr) >= longint'(base)) && (longint'(addr) < longint'(base) + bytes);
  endfunction

  function automatic order_limb_t limb_of(input agt_addr_t addr, input agt_addr_t base,
                                          input longint unsigned bytes);
    return order_limb_t'((longint'(addr) - longint'(base)) / bytes);
  endfunction

  always_comb begin
    order_limb_t limb;
    limb = '0;
    dest_early = 1'b0;
    work_unwritten = 1'b0;
    if (job_i.opcode == OP_KEYSWITCH) begin
      for (int unsigned p = 0; p < PASSES; p++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          if (issue_hit[p] && pass_q[p].need[ROLE_WRITE] && in_range(
                  pass_addr_q[p][ROLE_WRITE], dest_base[c], source_bytes
              )) begin
            limb = limb_of(pass_addr_q[p][ROLE_WRITE], dest_base[c], limb_bytes);
            dest_early = dest_early || (source_reads[limb] <= dest_writes[limb]);
          end
        end
      end
      if (open_load && (open_role != 2'(ROLE_WRITE)) && in_range(
              pass_addr_q[open_pass][open_role], job_i.addr5, work_bytes
          )) begin
        limb = limb_of(pass_addr_q[open_pass][open_role], job_i.addr5, limb_bytes);
        work_unwritten = !work_written[limb];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    order_limb_t limb;
    if (start_i) begin
      for (int unsigned i = 0; i < ORDER_LIMBS; i++) begin
        source_reads[i] <= 0;
        dest_writes[i]  <= 0;
        work_written[i] <= 1'b0;
      end
    end else if (job_i.opcode == OP_KEYSWITCH) begin
      for (int unsigned p = 0; p < PASSES; p++) begin
        for (int unsigned r = 0; r < ROLE_WRITE; r++) begin
          if (done_hit[p] && pass_q[p].need[r] && in_range(
                  pass_addr_q[p][r], job_i.addr0, source_bytes
              )) begin
            limb = limb_of(pass_addr_q[p][r], job_i.addr0, limb_bytes);
            source_reads[limb] <= source_reads[limb] + 1;
          end
        end
        for (int unsigned c = 0; c < 2; c++) begin
          if (issue_hit[p] && pass_q[p].need[ROLE_WRITE] && in_range(
                  pass_addr_q[p][ROLE_WRITE], dest_base[c], source_bytes
              )) begin
            limb = limb_of(pass_addr_q[p][ROLE_WRITE], dest_base[c], limb_bytes);
            dest_writes[limb] <= dest_writes[limb] + 1;
          end
        end
        if (end_valid_i && (end_pass == pass_t'(p)) && (end_role == 2'(ROLE_WRITE)) && in_range(
                pass_addr_q[p][ROLE_WRITE], job_i.addr5, work_bytes
            )) begin
          limb = limb_of(pass_addr_q[p][ROLE_WRITE], job_i.addr5, limb_bytes);
          work_written[limb] <= 1'b1;
        end
      end
    end
  end

  // An accumulator limb is read only after the write stream of the pass
  // before it on that limb has ended, which with phases in flight at once
  // depends on the sequencer's step rules rather than on a barrier. Source
  // reads are left out, because a destination that partly overlaps the
  // source is allowed and only leaves the destination undefined.
  logic open_work;

  assign open_work = (job_i.opcode != OP_KEYSWITCH) || in_range(
      pass_addr_q[open_pass][open_role], job_i.addr5, work_bytes
  );

  for (genvar p = 0; p < PASSES; p++) begin : g_hazard
    for (genvar q = 0; q < PASSES; q++) begin : g_other
      if (p != q) begin : g_pair
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         open_load && (open_pass == pass_t'(p)) &&
                         (open_role != 2'(ROLE_WRITE)) && open_work &&
                         pass_q[q].valid && pass_q[q].need[ROLE_WRITE] &&
                         !pass_q[q].ended[ROLE_WRITE] |->
                         (pass_addr_q[p][open_role] != pass_addr_q[q][ROLE_WRITE]))
        else
          $error(
              "agt_ksw_pass %0d read of limb 0x%0h whose write stream is still open",
              JOB,
              pass_addr_q[p][open_role]
          );
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !dest_early)
  else $error("agt_ksw_pass %0d destination limb written before its source limb was read", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !work_unwritten)
  else $error("agt_ksw_pass %0d workspace limb read before its first write ended", JOB);
`endif

endmodule
