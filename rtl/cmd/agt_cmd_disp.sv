// Job dispatch
//
// We pick a context round robin among those whose next descriptor is fetched,
// read the descriptor, run the job checks and then issue the job to a free job
// slot. Issue takes the slot reference, the slot epoch and a scratchpad
// partition in one cycle, after checking again that nothing changed. A job
// whose partition does not fit goes back to the pick, and the first such job
// becomes the waiting job. Jobs of other contexts pass it while they fit, and
// once it has waited WAIT_AGE_MAX cycles they pass only below its reserved top
// range and with a second job slot free, so the range drains and it cannot starve.
module agt_cmd_disp
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter int unsigned SPAD_PAGES = PAGES,
    localparam int unsigned CONTEXTS = AGT_CFG.contexts,
    localparam int unsigned JOBS = AGT_CFG.job_slots,
    localparam int unsigned PARAM_SLOTS = AGT_CFG.param_slots
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  agt_ctx_cfg_t   [   CONTEXTS-1:0] ctx_cfg_i,
    input  agt_ctx_state_t [   CONTEXTS-1:0] ctx_state_i,
    input  logic           [   CONTEXTS-1:0] ctx_ready_i,
    input  agt_slot_info_t [PARAM_SLOTS-1:0] slot_info_i,
    input  logic                             kill_valid_i,
    input  agt_ctx_t                         kill_ctx_i,
    output logic                             desc_rd_en_o,
    output agt_ctx_t                         desc_rd_ctx_o,
    input  logic           [     DESC_W-1:0] desc_rd_data_i,
    input  logic           [       JOBS-1:0] job_free_i,
    output logic           [       JOBS-1:0] start_o,
    output agt_cmd_job_t                     job_o,
    output logic           [            7:0] job_cause_o,
    output agt_addr_t                        job_fault_addr_o,
    output logic                             dispatch_valid_o,
    output agt_ctx_t                         dispatch_ctx_o,
    output logic                             acquire_valid_o,
    output agt_slot_t                        acquire_slot_o,
    output logic           [     PAGE_W-1:0] alloc_pages_o,
    output logic           [            1:0] alloc_align_o,
    input  logic                             alloc_fit_i,
    input  agt_row_t                         alloc_base_i,
    output logic                             alloc_valid_o,
    output agt_job_t                         alloc_job_o
);

  localparam int unsigned CTX_BASE_W = AXI_ADDR_W - 6;
  localparam int unsigned ENTRY_W = 12;
  localparam int unsigned ROWS_W = 36;
  localparam int unsigned TOTAL_W = 9;
  localparam int unsigned WAIT_AGE_MAX = 1024;
  localparam int unsigned AGE_W = $clog2(WAIT_AGE_MAX + 1);
  localparam int unsigned ALIGN_PAGES = 1 << ALIGN_LOG2_MAX;

  typedef enum logic [2:0] {
    D_PICK,
    D_READ,
    D_CHECK,
    D_ISSUE,
    D_SIZE
  } disp_state_e;

  disp_state_e state_q;
  agt_ctx_t ctx_q;
  agt_slot_t slot_q;
  logic info_valid_q;
  agt_epoch_t info_epoch_q;
  agt_logn_t log_n_q;
  agt_addr_t desc_addr_q;
  logic [7:0] cause_q;
  agt_addr_t fault_addr_q;
  agt_opcode_e opcode_q;
  logic [COUNT_W-1:0] limbs_q;
  logic [COUNT_W-1:0] alpha_q;
  logic eval_q;
  logic [31:0] galois_q;
  logic [2:0] table_limbs_q;
  logic [COUNT_W-1:0] q_limbs_q;
  logic [COUNT_W-1:0] p_limbs_q;
  logic [COUNT_W-1:0] in_bufs_q;
  agt_addr_t addr0_q;
  agt_addr_t addr1_q;
  agt_addr_t addr2_q;
  agt_addr_t addr3_q;
  agt_addr_t addr4_q;
  agt_addr_t addr5_q;
  logic [PAGE_W-1:0] pages_q;
  logic [1:0] align_q;

  // Eligible contexts
  logic [CONTEXTS-1:0] ctx_elig;
  logic [CONTEXTS-1:0] unused_pick_gnt;
  agt_ctx_t pick_ctx;
  logic pick_any;
  logic pick_fire;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_elig
    assign ctx_elig[c] = ctx_ready_i[c] && !slot_info_i[ctx_cfg_i[c].slot].pending;
  end

  assign pick_fire = (state_q == D_PICK) && pick_any && (job_free_i != '0);

  agt_rr_arb #(
      .N(CONTEXTS)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_elig),
      .advance_i(pick_fire),
      .gnt_o    (unused_pick_gnt),
      .gnt_idx_o(pick_ctx),
      .valid_o  (pick_any)
  );

  // Descriptor read and its ring address
  logic [ENTRY_W-1:0] head_entry;

  assign desc_rd_en_o = (state_q == D_READ);
  assign desc_rd_ctx_o = ctx_q;
  assign head_entry = ENTRY_W'(ctx_state_i[ctx_q].head) &
      ~({ENTRY_W{1'b1}} << ctx_cfg_i[ctx_q].ring_log2);

  // Job checks
  agt_desc_t desc;
  logic info_valid;
  agt_logn_t info_log_n;
  agt_epoch_t info_epoch;
  logic [TOTAL_W-1:0] q_limbs;
  logic [TOTAL_W-1:0] total_limbs;
  logic opcode_ok;
  logic field_ok;
  logic uses_addr1;
  logic addr0_ok;
  logic addr1_ok;
  logic addr2_ok;
  logic addr3_ok;
  logic addr4_ok;
  logic addr5_ok;
  logic [LOGN_W-1:0] log_rows;
  logic [ROWS_W-1:0] rows;
  logic [ROWS_W-1:0] pages;
  logic [1:0] align;
  logic capacity_ok;
  logic [7:0] cause;
  agt_addr_t fault_addr;

  assign desc = agt_desc_t'({64'b0, desc_rd_data_i});

  logic unused_desc;
  assign unused_desc = ^desc.status;
  assign info_valid = slot_info_i[slot_q].valid;
  assign info_log_n = slot_info_i[slot_q].log_n;
  assign info_epoch = slot_info_i[slot_q].epoch;
  assign q_limbs = TOTAL_W'(slot_info_i[slot_q].q_limbs);
  assign total_limbs = q_limbs + TOTAL_W'(slot_info_i[slot_q].p_limbs);

  // Field rules of each opcode
  logic limbs_in_slot;
  logic plain_fields;
  logic galois_ok;
  logic [TOTAL_W-1:0] bconv_src_end;
  logic [TOTAL_W-1:0] bconv_dst_end;
  logic bconv_ok;
  logic [TOTAL_W+1:0] alpha_times4;
  logic ksw_ok;

  assign limbs_in_slot = (desc.limbs != '0) && (TOTAL_W'(desc.limbs) <= total_limbs);
  assign plain_fields = (desc.flags == '0) && (desc.alpha == '0) && (desc.galois == '0);
  assign galois_ok = desc.galois[0] && ((33'(desc.galois) >> (info_log_n + 1'b1)) == '0);
  assign bconv_src_end = TOTAL_W'(desc.galois[7:0]) + TOTAL_W'(desc.limbs);
  assign bconv_dst_end = TOTAL_W'(desc.galois[15:8]) + TOTAL_W'(desc.alpha);
  assign bconv_ok = (desc.limbs != '0) && (desc.limbs <= 8'(BCONV_LIMBS_MAX)) &&
      (desc.alpha != '0) && (bconv_src_end <= total_limbs) && (bconv_dst_end <= total_limbs) &&
      ((bconv_src_end <= TOTAL_W'(desc.galois[15:8])) ||
       (bconv_dst_end <= TOTAL_W'(desc.galois[7:0]))) &&
      (desc.flags == '0) && (desc.galois[31:16] == '0);

  // Key switch shape, with at most four key digits
  assign alpha_times4 = (TOTAL_W + 2)'(desc.alpha) << 2;
  assign ksw_ok = (desc.limbs != '0) && (TOTAL_W'(desc.limbs) <= q_limbs) &&
      (desc.alpha != '0) && (desc.alpha <= slot_info_i[slot_q].p_limbs) &&
      ((TOTAL_W + 2)'(q_limbs) <= alpha_times4) && (desc.flags == '0) && (desc.galois == '0);

  logic uses_addr3;

  always_comb begin
    opcode_ok  = 1'b1;
    field_ok   = 1'b0;
    uses_addr1 = 1'b1;
    uses_addr3 = 1'b0;
    unique case (desc.opcode)
      OP_NTT, OP_INTT: begin
        field_ok   = limbs_in_slot && plain_fields;
        uses_addr1 = 1'b0;
      end
      OP_ADD, OP_SUB, OP_MUL, OP_MAC: begin
        field_ok = limbs_in_slot && plain_fields;
      end
      OP_AUTOMORPH: begin
        field_ok   = limbs_in_slot && galois_ok && (desc.flags <= 8'd1) && (desc.alpha == '0);
        uses_addr1 = 1'b0;
      end
      OP_RESCALE, OP_MODSWITCH: begin
        field_ok = (desc.limbs >= 8'd2) && (TOTAL_W'(desc.limbs) <= q_limbs) &&
            (desc.flags <= 8'd1) && (desc.alpha == '0) && (desc.galois == '0);
      end
      OP_BCONV: begin
        field_ok = bconv_ok;
      end
      OP_KEYSWITCH: begin
        field_ok   = ksw_ok;
        uses_addr3 = 1'b1;
      end
      default: begin
        opcode_ok = 1'b0;
      end
    endcase
  end

  assign addr0_ok = (desc.addr0[BLOCK_SHIFT-1:0] == '0) && (desc.addr0[63:AXI_ADDR_W] == '0);
  assign addr1_ok = !uses_addr1 ||
      ((desc.addr1[BLOCK_SHIFT-1:0] == '0) && (desc.addr1[63:AXI_ADDR_W] == '0));
  assign addr2_ok = (desc.addr2[BLOCK_SHIFT-1:0] == '0) && (desc.addr2[63:AXI_ADDR_W] == '0);
  assign addr3_ok = !uses_addr3 ||
      ((desc.addr3[BLOCK_SHIFT-1:0] == '0) && (desc.addr3[63:AXI_ADDR_W] == '0));
  assign addr4_ok = !uses_addr3 ||
      ((desc.addr4[BLOCK_SHIFT-1:0] == '0) && (desc.addr4[63:AXI_ADDR_W] == '0));
  assign addr5_ok = !uses_addr3 ||
      ((desc.addr5[BLOCK_SHIFT-1:0] == '0) && (desc.addr5[63:AXI_ADDR_W] == '0));

  // Constant table of a BCONV, ceil(64(ALPHA + 1) / N) = floor(ALPHA / (N / 64)) + 1 limbs
  logic [LOGN_W-1:0] record_shift;
  logic [2:0] table_limbs;

  assign record_shift = info_log_n - LOGN_W'($clog2(TABLE_RECORD));
  assign table_limbs  = 3'(desc.alpha >> record_shift) + 1'b1;

  // Partition of the opcode's limb buffers of N/W rows, in pages, aligned to min(N/W, 64) rows
  always_comb begin
    log_rows = (info_log_n > LOGN_W'(LOG_ROW_COEFS)) ? info_log_n - LOGN_W'(LOG_ROW_COEFS) : '0;
    rows = ROWS_W'(job_buffers(desc.opcode, desc.limbs, table_limbs)) << log_rows;
    pages = (rows + ROWS_W'(PAGE_ROWS - 1)) >> PAGE_SHIFT;
    if (log_rows >= LOGN_W'(PAGE_SHIFT + ALIGN_LOG2_MAX)) begin
      align = 2'(ALIGN_LOG2_MAX);
    end else if (log_rows > LOGN_W'(PAGE_SHIFT)) begin
      align = 2'(log_rows - LOGN_W'(PAGE_SHIFT));
    end else begin
      align = '0;
    end
  end

  assign capacity_ok = (pages <= ROWS_W'(SPAD_PAGES));

  always_comb begin
    fault_addr = '0;
    if (!opcode_ok) begin
      cause = CAUSE_OPCODE;
    end else if (!info_valid) begin
      cause = CAUSE_SLOT;
    end else if (!field_ok) begin
      cause = CAUSE_FIELD;
    end else if (!addr0_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr0[AXI_ADDR_W-1:0];
    end else if (!addr1_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr1[AXI_ADDR_W-1:0];
    end else if (!addr2_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr2[AXI_ADDR_W-1:0];
    end else if (!addr3_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr3[AXI_ADDR_W-1:0];
    end else if (!addr4_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr4[AXI_ADDR_W-1:0];
    end else if (!addr5_ok) begin
      cause = CAUSE_ALIGN;
      fault_addr = desc.addr5[AXI_ADDR_W-1:0];
    end else if (!capacity_ok) begin
      cause = CAUSE_CAPACITY;
    end else begin
      cause = CAUSE_NONE;
    end
  end

  // Key switch partition, sized over several cycles from the held fields
  logic [3:0] size_count_q;
  logic size_done;
  logic [2:0] ksw_table_limbs;
  logic [COUNT_W-1:0] ksw_in_bufs;
  logic [PAGE_W-1:0] ksw_pages;
  logic ksw_room_ok;

  assign size_done = (state_q == D_SIZE) && (size_count_q == 4'(KSW_SIZE_CYCLES));

  agt_ksw_size #(
      .SPAD_PAGES(SPAD_PAGES)
  ) u_ksw_size (
      .clk_i        (clk_i),
      .limbs_i      (limbs_q),
      .alpha_i      (alpha_q),
      .p_limbs_i    (p_limbs_q),
      .log_n_i      (log_n_q),
      .table_limbs_o(ksw_table_limbs),
      .in_bufs_o    (ksw_in_bufs),
      .pages_o      (ksw_pages),
      .room_ok_o    (ksw_room_ok)
  );

  // Issue, after checking that the context, its slot and its binding still hold
  logic still_valid;
  logic runs;
  logic issue;
  logic [JOBS-1:0] job_pick;

  assign still_valid = ctx_ready_i[ctx_q] && !(kill_valid_i && (kill_ctx_i == ctx_q)) &&
      (ctx_cfg_i[ctx_q].slot == slot_q) && !slot_info_i[slot_q].pending &&
      (slot_info_i[slot_q].valid == info_valid_q) && (slot_info_i[slot_q].epoch == info_epoch_q);
  assign runs = (cause_q == CAUSE_NONE);

  // Waiting job and its reserved range
  logic wait_valid_q;
  agt_ctx_t wait_ctx_q;
  logic [AGE_W-1:0] wait_age_q;
  logic [PAGE_W-1:0] wait_limit_q;
  logic wait_aged;
  logic wait_own;
  logic reserved;
  logic spare_job;
  logic [PAGE_W-1:0] room;
  logic below_limit;
  logic fits;
  logic refused;
  logic wait_start;
  logic wait_done;
  logic [PAGE_W-1:0] limit;

  assign wait_aged = wait_valid_q && (wait_age_q == AGE_W'(WAIT_AGE_MAX));
  assign wait_own = wait_valid_q && (ctx_q == wait_ctx_q);
  assign reserved = wait_aged && !wait_own;
  assign spare_job = (job_free_i & (job_free_i - 1'b1)) != '0;
  assign room = wait_limit_q - pages_q;
  assign below_limit = (pages_q <= wait_limit_q) && (PAGE_W'(alloc_base_i >> PAGE_SHIFT) <= room);
  assign fits = alloc_fit_i && (!reserved || below_limit);

  // Transforms leave the ports idle, so when every other job slot runs one, a
  // transform does not take the last free slot until the pick has gone once
  // round the contexts without finding another kind of job.
  logic [JOBS-1:0] xform_q;
  logic is_xform;
  logic last_free;
  logic others_xform;
  logic defer_valid_q;
  agt_ctx_t defer_ctx_q;
  logic defer;

  assign is_xform = (opcode_q == OP_NTT) || (opcode_q == OP_INTT);
  assign last_free = (job_free_i != '0) && !spare_job;
  assign others_xform = (~job_free_i & ~xform_q) == '0;
  assign defer = (JOBS > 1) && runs && is_xform && last_free && others_xform &&
      !(defer_valid_q && (ctx_q == defer_ctx_q));

  assign issue = (state_q == D_ISSUE) && still_valid && (!reserved || spare_job) && !defer &&
      (!runs || fits);
  assign refused = (state_q == D_ISSUE) && still_valid && !issue;

  // Top range the waiting job needs, its lower end aligned for any partition
  assign limit = (PAGE_W'(SPAD_PAGES) - pages_q) & ~PAGE_W'(ALIGN_PAGES - 1);
  assign wait_start = refused && runs && !alloc_fit_i && !wait_valid_q;
  assign wait_done = wait_valid_q && ((issue && wait_own) || !ctx_ready_i[wait_ctx_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_ctx_q   <= '0;
      wait_age_q   <= '0;
      wait_limit_q <= '0;
    end else if (wait_done) begin
      wait_valid_q <= 1'b0;
      wait_age_q   <= '0;
    end else if (wait_start) begin
      wait_valid_q <= 1'b1;
      wait_ctx_q   <= ctx_q;
      wait_age_q   <= '0;
      wait_limit_q <= limit;
    end else begin
      if (wait_valid_q && !wait_aged) begin
        wait_age_q <= wait_age_q + 1'b1;
      end
      if (refused && wait_own) begin
        wait_limit_q <= limit;
      end
    end
  end

  // Lowest free job slot
  always_comb begin
    job_pick = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (job_free_i[j] && (job_pick == '0)) begin
        job_pick[j] = 1'b1;
      end
    end
  end

  always_comb begin
    alloc_job_o = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (job_pick[j]) begin
        alloc_job_o = agt_job_t'(j);
      end
    end
  end

  assign start_o = issue ? job_pick : '0;

  // Kind of each slot's job, and the first deferred context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xform_q <= '0;
      defer_valid_q <= 1'b0;
      defer_ctx_q <= '0;
    end else begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        if (start_o[j]) begin
          xform_q[j] <= is_xform;
        end
      end

      // The lap ends at the first deferred context's next turn, issued or not
      if (issue || !last_free || (defer_valid_q && (state_q == D_ISSUE) && (ctx_q == defer_ctx_q)) ||
          (defer_valid_q && !ctx_ready_i[defer_ctx_q])) begin
        defer_valid_q <= 1'b0;
      end else if ((state_q == D_ISSUE) && still_valid && defer && !defer_valid_q) begin
        defer_valid_q <= 1'b1;
        defer_ctx_q   <= ctx_q;
      end
    end
  end

  assign dispatch_valid_o = issue;
  assign dispatch_ctx_o = ctx_q;
  assign acquire_valid_o = issue;
  assign acquire_slot_o = slot_q;
  assign alloc_valid_o = issue && runs;
  assign alloc_pages_o = pages_q;
  assign alloc_align_o = align_q;

  assign job_o = '{
          ctx: ctx_q,
          slot: slot_q,
          epoch: slot_info_i[slot_q].epoch,
          opcode: opcode_q,
          limbs: limbs_q,
          alpha: alpha_q,
          eval: eval_q,
          galois: galois_q,
          table_limbs: table_limbs_q,
          q_limbs: q_limbs_q,
          p_limbs: p_limbs_q,
          in_bufs: in_bufs_q,
          log_n: log_n_q,
          addr0: addr0_q,
          addr1: addr1_q,
          addr2: addr2_q,
          addr3: addr3_q,
          addr4: addr4_q,
          addr5: addr5_q,
          desc_addr: desc_addr_q,
          part_base: runs ? alloc_base_i : '0
      };
  assign job_cause_o = cause_q;
  assign job_fault_addr_o = fault_addr_q;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= D_PICK;
    end else begin
      unique case (state_q)
        D_PICK: begin
          if (pick_fire) begin
            state_q <= D_READ;
          end
        end
        D_READ: begin
          state_q <= D_CHECK;
        end
        D_CHECK: begin
          state_q <= (desc.opcode == OP_KEYSWITCH) ? D_SIZE : D_ISSUE;
        end
        D_SIZE: begin
          if (size_done) begin
            state_q <= D_ISSUE;
          end
        end
        D_ISSUE: begin
          state_q <= D_PICK;
        end
        default: begin
          state_q <= D_PICK;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fire) begin
      ctx_q <= pick_ctx;
    end
    if (state_q == D_READ) begin
      slot_q <= ctx_cfg_i[ctx_q].slot;
      desc_addr_q <= {ctx_cfg_i[ctx_q].ring_base + CTX_BASE_W'(head_entry), 6'b0};
    end
    if (state_q == D_CHECK) begin
      info_valid_q <= info_valid;
      info_epoch_q <= info_epoch;
      log_n_q <= info_log_n;
      cause_q <= cause;
      fault_addr_q <= fault_addr;
      opcode_q <= agt_opcode_e'(desc.opcode);
      limbs_q <= desc.limbs;
      alpha_q <= desc.alpha;
      eval_q <= desc.flags[0];
      galois_q <= desc.galois;
      table_limbs_q <= table_limbs;
      q_limbs_q <= slot_info_i[slot_q].q_limbs;
      p_limbs_q <= slot_info_i[slot_q].p_limbs;
      in_bufs_q <= '0;
      addr0_q <= desc.addr0[AXI_ADDR_W-1:0];
      addr1_q <= desc.addr1[AXI_ADDR_W-1:0];
      addr2_q <= desc.addr2[AXI_ADDR_W-1:0];
      addr3_q <= desc.addr3[AXI_ADDR_W-1:0];
      addr4_q <= desc.addr4[AXI_ADDR_W-1:0];
      addr5_q <= desc.addr5[AXI_ADDR_W-1:0];
      pages_q <= PAGE_W'(pages);
      align_q <= align;
    end
    if (size_done) begin
      table_limbs_q <= ksw_table_limbs;
      in_bufs_q <= ksw_in_bufs;
      pages_q <= ksw_pages;
    end
    if (state_q == D_SIZE) begin
      size_count_q <= size_count_q + 1'b1;
    end else begin
      size_count_q <= '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acquire_valid_o |-> !slot_info_i[acquire_slot_o].pending)
  else $error("agt_cmd_disp acquire on a pending slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (job_free_i != '0))
  else $error("agt_cmd_disp issue without a free job slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && reserved |-> spare_job)
  else $error("agt_cmd_disp took the job slot kept for the waiting job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_o && reserved |->
                   32'(alloc_base_i >> PAGE_SHIFT) + 32'(pages_q) <= 32'(wait_limit_q))
  else $error("agt_cmd_disp allocated in the range kept for the waiting job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_valid_q |-> (wait_limit_q & PAGE_W'(ALIGN_PAGES - 1)) == '0)
  else $error("agt_cmd_disp reserved range not aligned");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == D_ISSUE) && runs |-> 32'(pages_q) <= SPAD_PAGES)
  else $error("agt_cmd_disp partition larger than the scratchpad passed the checks");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   size_done && (cause_q == CAUSE_NONE) |-> ksw_room_ok)
  else $error("agt_cmd_disp key switch without an input buffer");
`endif

endmodule
