// Task issue of one sequencer
//
// Each cycle the oldest thread whose next step is ready and whose unit has a
// free task register issues one task. The task payload is built from the
// thread's buffers, operand addresses, constants and pass streams and held in
// the unit's register until the unit takes it. A load or a store is issued only while the sequencer's load or
// store stream in agt_strm has room, so the shared stream register never waits
// behind the other kind. The partial sums of a sliced BCONV go to two buffers
// shared by the threads of each parity, and a thread loads into one only after
// the thread before it has finished adding from it.
module agt_cmd_issue
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type task_t = agt_task_t,
    parameter int unsigned JOB = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic            [ THREADS-1:0]                  ready_i,
    input  logic            [THREAD_W-1:0]                  oldest_i,
    input  logic            [THREAD_W-1:0]                  in_oldest_i,
    input  logic                                            load_busy_i,
    input  logic                                            store_busy_i,
    input  agt_cmd_step_t   [ THREADS-1:0]                  step_i,
    input  logic            [ THREADS-1:0][       PC_W-1:0] pc_i,
    input  agt_limb_t       [ THREADS-1:0]                  limb_i,
    input  logic            [ THREADS-1:0][TABLE_IDX_W-1:0] table_idx_i,
    input  logic            [ THREADS-1:0][TABLE_IDX_W-1:0] table_idx2_i,
    input  logic            [ THREADS-1:0]                  group_last_i,
    input  agt_row_t        [ THREADS-1:0]                  row_a_i,
    input  agt_row_t        [ THREADS-1:0]                  row_b_i,
    input  agt_row_t        [ THREADS-1:0]                  row_c_i,
    input  agt_addr_t       [ THREADS-1:0][       MEMS-1:0] addr_i,
    input  agt_limb_const_t [ THREADS-1:0]                  consts_i,
    input  logic            [ THREADS-1:0][     PASS_W-1:0] pass_i,
    input  agt_ctx_t                                        ctx_i,
    input  agt_epoch_t                                      epoch_i,
    input  agt_logn_t                                       log_n_i,
    input  logic            [ COUNT_W-1:0]                  bconv_count_i,
    input  logic            [        31:0]                  galois_i,
    input  logic                                            eval_i,
    input  agt_alu_op_e                                     sub_main_i,
    input  agt_alu_op_e                                     sub_last_i,
    input  agt_row_t                                        row_table_i,
    input  agt_row_t                                        row_last_i,
    input  agt_row_t                                        row_source_i,
    input  agt_addr_t       [    MEMS-1:0]                  end_i,
    output logic                                            issue_valid_o,
    output logic            [THREAD_W-1:0]                  issue_slot_o,
    output logic                                            strm_task_valid_o,
    input  logic                                            strm_task_ready_i,
    output task_t                                           strm_task_o,
    output logic                                            ntt_task_valid_o,
    input  logic                                            ntt_task_ready_i,
    output task_t                                           ntt_task_o,
    output logic                                            alu_task_valid_o,
    input  logic                                            alu_task_ready_i,
    output task_t                                           alu_task_o,
    output logic                                            perm_task_valid_o,
    input  logic                                            perm_task_ready_i,
    output task_t                                           perm_task_o,
    output logic                                            bconv_task_valid_o,
    input  logic                                            bconv_task_ready_i,
    output task_t                                           bconv_task_o
);

  typedef logic [THREAD_W-1:0] thread_t;

  // Task registers, a new task only into an empty one
  logic  strm_valid_q;
  logic  ntt_valid_q;
  logic  alu_valid_q;
  logic  perm_valid_q;
  logic  bconv_valid_q;
  task_t strm_q;
  task_t ntt_q;
  task_t alu_q;
  task_t perm_q;
  task_t bconv_q;

  // Shared partial-sum buffers, held from the load until the add completes
  localparam int unsigned SHARED = BCONV_SUM_BUFS;

  logic [SHARED-1:0] shared_busy_q;
  thread_t [SHARED-1:0] shared_owner_q;
  logic [THREADS-1:0] shared_wait;

  for (genvar s = 0; s < THREADS; s++) begin : g_shared_wait
    assign shared_wait[s] = step_i[s].shared && shared_busy_q[s%SHARED];
  end

  // Oldest eligible thread
  logic [THREADS-1:0] eligible;
  logic pick_any;
  thread_t pick;

  always_comb begin
    for (int unsigned s = 0; s < THREADS; s++) begin
      unique case (step_i[s].unit)
        UNIT_LOAD: eligible[s] = ready_i[s] && !strm_valid_q && !load_busy_i && !shared_wait[s];
        UNIT_STORE: eligible[s] = ready_i[s] && !strm_valid_q && !store_busy_i;
        UNIT_NTT: eligible[s] = ready_i[s] && !ntt_valid_q;
        UNIT_ALU: eligible[s] = ready_i[s] && !alu_valid_q;
        UNIT_PERM: eligible[s] = ready_i[s] && !perm_valid_q;
        UNIT_BCONV: eligible[s] = ready_i[s] && !bconv_valid_q;
        default: eligible[s] = 1'b0;
      endcase
    end
  end

  // The pick is the first eligible thread in ring order: the input ring from
  // its tail, then the output ring from its tail. We split the order into four
  // groups, each searched from its lowest thread, so that the tails only shape
  // masks and the search from the readies stays a few gates deep.
  localparam int unsigned GROUPS = 4;

  logic [GROUPS-1:0][THREADS-1:0] group_mask;
  logic [GROUPS-1:0][THREADS-1:0] group_want;
  logic [GROUPS-1:0][THREADS-1:0] group_first;
  logic [GROUPS-2:0] group_any;
  thread_t [GROUPS-1:0] group_pick;
  logic [THREADS-1:0] pick_hot;

  // Group masks, from the ring tails
  for (genvar s = 0; s < THREADS; s++) begin : g_mask
    if (s >= OUT_THREADS) begin : g_in
      assign group_mask[0][s] = (thread_t'(s) >= in_oldest_i);
      assign group_mask[1][s] = 1'b1;
      assign group_mask[2][s] = 1'b0;
      assign group_mask[3][s] = 1'b0;
    end else begin : g_out
      assign group_mask[0][s] = 1'b0;
      assign group_mask[1][s] = 1'b0;
      assign group_mask[2][s] = (thread_t'(s) >= oldest_i);
      assign group_mask[3][s] = 1'b1;
    end
  end

  // Lowest eligible thread of each group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_want[g] = eligible & group_mask[g];
    if (g < GROUPS - 1) begin : g_any
      assign group_any[g] = |group_want[g];
    end

    assign group_first[g][0] = group_want[g][0];
    for (genvar s = 1; s < THREADS; s++) begin : g_first
      assign group_first[g][s] = group_want[g][s] && !(|group_want[g][s-1:0]);
    end

    for (genvar b = 0; b < THREAD_W; b++) begin : g_bit
      logic [THREADS-1:0] has_bit;

      for (genvar s = 0; s < THREADS; s++) begin : g_has
        assign has_bit[s] = group_first[g][s] && ((s >> b) & 1) == 1;
      end
      assign group_pick[g][b] = |has_bit;
    end
  end

  assign pick_any = |eligible;

  // First group with an eligible thread
  always_comb begin
    if (group_any[0]) begin
      pick = group_pick[0];
    end else if (group_any[1]) begin
      pick = group_pick[1];
    end else if (group_any[2]) begin
      pick = group_pick[2];
    end else begin
      pick = group_pick[3];
    end
  end

  assign pick_hot = group_first[0] | (group_any[0] ? '0 : group_first[1]) |
      ((group_any[0] || group_any[1]) ? '0 : group_first[2]) |
      ((group_any[0] || group_any[1] || group_any[2]) ? '0 : group_first[3]);

  assign issue_valid_o = pick_any;
  assign issue_slot_o = pick;

  // Inputs of the picked thread. The payload selects them with the one-hot
  // pick, so that the slot number drives only the port and a few registers
  // and is not slowed by the buffer tree of the payload's selects.
  agt_cmd_step_t step;
  logic [PC_W-1:0] step_pc;
  agt_limb_t pick_limb;
  logic [TABLE_IDX_W-1:0] pick_table_idx;
  logic [TABLE_IDX_W-1:0] pick_table_idx2;
  logic pick_group_last;
  agt_row_t pick_row_a;
  agt_row_t pick_row_b;
  agt_row_t pick_row_c;
  agt_addr_t [MEMS-1:0] pick_addr;
  agt_limb_const_t pick_consts;
  logic [PASS_W-1:0] pick_pass;
  task_t payload;

  always_comb begin
    step = '0;
    step_pc = '0;
    pick_limb = '0;
    pick_table_idx = '0;
    pick_table_idx2 = '0;
    pick_group_last = 1'b0;
    pick_row_a = '0;
    pick_row_b = '0;
    pick_row_c = '0;
    pick_addr = '0;
    pick_consts = '0;
    pick_pass = '0;
    for (int unsigned s = 0; s < THREADS; s++) begin
      step |= pick_hot[s] ? step_i[s] : '0;
      step_pc |= pick_hot[s] ? pc_i[s] : '0;
      pick_limb |= pick_hot[s] ? limb_i[s] : '0;
      pick_table_idx |= pick_hot[s] ? table_idx_i[s] : '0;
      pick_table_idx2 |= pick_hot[s] ? table_idx2_i[s] : '0;
      pick_group_last |= pick_hot[s] && group_last_i[s];
      pick_row_a |= pick_hot[s] ? row_a_i[s] : '0;
      pick_row_b |= pick_hot[s] ? row_b_i[s] : '0;
      pick_row_c |= pick_hot[s] ? row_c_i[s] : '0;
      pick_addr |= pick_hot[s] ? addr_i[s] : '0;
      pick_consts |= pick_hot[s] ? consts_i[s] : '0;
      pick_pass |= pick_hot[s] ? pass_i[s] : '0;
    end
  end

  // Stream addresses of a pass are agt_ksw_pass's
  logic unused_step;
  assign unused_step = ^{step.mem1, step.mem2};

  function automatic agt_row_t pick_row(
      input agt_cmd_buf_e sel, input agt_row_t row_a, input agt_row_t row_b, input agt_row_t row_c,
      input agt_row_t row_table, input agt_row_t row_last, input agt_row_t row_source);
    unique case (sel)
      BUF_B: return row_b;
      BUF_C: return row_c;
      BUF_TABLE: return row_table;
      BUF_LAST: return row_last;
      BUF_SOURCE: return row_source;
      default: return row_a;
    endcase
  endfunction

  // Selector of a pass stream, by the stream's place in its pass
  function automatic agt_sel_t pass_sel(input agt_cmd_buf_e sel, input logic [PASS_W-1:0] pass);
    agt_sel_t stream;
    stream.on  = (sel == BUF_READ0) || (sel == BUF_READ1);
    stream.sid = agt_sid_t'(3 * 32'(pass) + ((sel == BUF_READ1) ? 1 : 0));
    return stream;
  endfunction

  always_comb begin
    payload = '0;
    payload.job = agt_job_t'(JOB);
    payload.ctx = ctx_i;
    payload.epoch = epoch_i;
    payload.tag = {(step.unit == UNIT_STORE), pick, step_pc};
    payload.op = step.op;
    payload.log_n = log_n_i;
    payload.limb = pick_limb;
    payload.src_row = pick_row(step.src, pick_row_a, pick_row_b, pick_row_c, row_table_i,
                               row_last_i, row_source_i);
    payload.src1_row = pick_row(step.src1, pick_row_a, pick_row_b, pick_row_c, row_table_i,
                                row_last_i, row_source_i);
    payload.src2_row = pick_row(step.src2, pick_row_a, pick_row_b, pick_row_c, row_table_i,
                                row_last_i, row_source_i);
    payload.dst_row = pick_row(step.dst, pick_row_a, pick_row_b, pick_row_c, row_table_i,
                               row_last_i, row_source_i);
    if (step.consts) begin
      payload.consts = pick_consts;
    end

    // Unit specific fields
    unique case (step.unit)
      UNIT_LOAD, UNIT_STORE: begin
        payload.mem_addr = pick_addr[step.mem];
        payload.oper_end = end_i[step.mem];
      end
      UNIT_ALU: begin
        unique case (step.sub_sel)
          SUB_JOB_MAIN: payload.subop = sub_main_i;
          SUB_JOB_LAST: payload.subop = sub_last_i;
          default: payload.subop = step.alu;
        endcase
        payload.table_row = row_table_i;
        payload.table_idx = step.table2 ? pick_table_idx2 : pick_table_idx;
        if (step.pass) begin
          payload.src_sel  = pass_sel(step.src, pick_pass);
          payload.src1_sel = pass_sel(step.src1, pick_pass);
          payload.src2_sel = pass_sel(step.src2, pick_pass);
          payload.dst_sel  = '{on: !step.to_rows, sid: agt_sid_t'(3 * 32'(pick_pass) + 2)};
        end
      end
      UNIT_PERM: begin
        payload.subop[SUBOP_EVAL] = eval_i;
        payload.galois = galois_i;
      end
      UNIT_BCONV: begin
        payload.subop[SUBOP_GROUP_LAST] = pick_group_last;
        payload.table_row = row_table_i;
        payload.table_idx = pick_table_idx;
        payload.count = bconv_count_i;
      end
      default: begin
      end
    endcase
  end

  // A holder releases its buffer when its step after the add is issued or its thread is gone
  logic shared_take;

  assign shared_take = pick_any && step.shared && (step.unit == UNIT_LOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_busy_q  <= '0;
      shared_owner_q <= '0;
    end else begin
      for (int unsigned b = 0; b < SHARED; b++) begin
        if (shared_take && (32'(pick) % SHARED == b)) begin
          shared_busy_q[b]  <= 1'b1;
          shared_owner_q[b] <= pick;
        end else if (!step_i[shared_owner_q[b]].shared) begin
          shared_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // Registers
  logic take_strm;
  logic take_ntt;
  logic take_alu;
  logic take_perm;
  logic take_bconv;

  assign take_strm  = pick_any && (step.unit inside {UNIT_LOAD, UNIT_STORE});
  assign take_ntt   = pick_any && (step.unit == UNIT_NTT);
  assign take_alu   = pick_any && (step.unit == UNIT_ALU);
  assign take_perm  = pick_any && (step.unit == UNIT_PERM);
  assign take_bconv = pick_any && (step.unit == UNIT_BCONV);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strm_valid_q  <= 1'b0;
      ntt_valid_q   <= 1'b0;
      alu_valid_q   <= 1'b0;
      perm_valid_q  <= 1'b0;
      bconv_valid_q <= 1'b0;
    end else begin
      strm_valid_q  <= take_strm || (strm_valid_q && !strm_task_ready_i);
      ntt_valid_q   <= take_ntt || (ntt_valid_q && !ntt_task_ready_i);
      alu_valid_q   <= take_alu || (alu_valid_q && !alu_task_ready_i);
      perm_valid_q  <= take_perm || (perm_valid_q && !perm_task_ready_i);
      bconv_valid_q <= take_bconv || (bconv_valid_q && !bconv_task_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_strm) begin
      strm_q <= payload;
    end
    if (take_ntt) begin
      ntt_q <= payload;
    end
    if (take_alu) begin
      alu_q <= payload;
    end
    if (take_perm) begin
      perm_q <= payload;
    end
    if (take_bconv) begin
      bconv_q <= payload;
    end
  end

  assign strm_task_valid_o  = strm_valid_q;
  assign strm_task_o        = strm_q;
  assign ntt_task_valid_o   = ntt_valid_q;
  assign ntt_task_o         = ntt_q;
  assign alu_task_valid_o   = alu_valid_q;
  assign alu_task_o         = alu_q;
  assign perm_task_valid_o  = perm_valid_q;
  assign perm_task_o        = perm_q;
  assign bconv_task_valid_o = bconv_valid_q;
  assign bconv_task_o       = bconv_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strm_task_valid_o && !strm_task_ready_i |=>
                   strm_task_valid_o && $stable(
      strm_task_o
  ))
  else $error("agt_cmd_issue %0d stream task changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ntt_task_valid_o && !ntt_task_ready_i |=>
                   ntt_task_valid_o && $stable(
      ntt_task_o
  ))
  else $error("agt_cmd_issue %0d transform task changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alu_task_valid_o && !alu_task_ready_i |=>
                   alu_task_valid_o && $stable(
      alu_task_o
  ))
  else $error("agt_cmd_issue %0d ALU task changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   perm_task_valid_o && !perm_task_ready_i |=>
                   perm_task_valid_o && $stable(
      perm_task_o
  ))
  else $error("agt_cmd_issue %0d permutation task changed while stalled", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bconv_task_valid_o && !bconv_task_ready_i |=>
                   bconv_task_valid_o && $stable(
      bconv_task_o
  ))
  else $error("agt_cmd_issue %0d conversion task changed while stalled", JOB);
  for (genvar b = 0; b < SHARED; b++) begin : g_shared_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     shared_take && (32'(pick) % SHARED == b) |-> !shared_busy_q[b])
    else $error("agt_cmd_issue %0d partial sum loaded into a held buffer", JOB);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) {pick_any, pick} == oldest_pick(
      eligible, oldest_i, in_oldest_i
  ))
  else $error("agt_cmd_issue %0d pick out of ring order", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      pick_hot
  ) && ((pick_hot != '0) == pick_any) && (!pick_any || pick_hot[pick]))
  else $error("agt_cmd_issue %0d payload of another thread than the slot number", JOB);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_strm, take_ntt, take_alu, take_perm, take_bconv}
  ))
  else $error("agt_cmd_issue %0d two tasks in one cycle", JOB);
`endif

endmodule
