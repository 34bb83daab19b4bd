// Parameter slots with active and shadow copies
//
// Each slot keeps two copies of its parameter set and one pointer bit that
// names the active copy. Software writes the shadow copy through register
// requests, and a commit flips the pointer once the slot's reference count is
// zero. Scalar fields live in flops because agt_cmd sees every slot's active
// copy each cycle. The per-limb constants live in one RAM per field, addressed
// by {limb, slot, copy}, whose read port serves agt_cmd and register reads.
module agt_param
  import agt_pkg::*;
#(
    parameter type req_t = agt_param_req_t,
    parameter type rsp_t = agt_param_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      req_valid_i,
    output logic                                      req_ready_o,
    input  req_t                                      req_i,
    output logic                                      rsp_valid_o,
    output rsp_t                                      rsp_o,
    output logic                                      commit_done_valid_o,
    output agt_slot_t                                 commit_done_slot_o,
    output agt_slot_info_t  [AGT_CFG.param_slots-1:0] slot_info_o,
    input  logic                                      acquire_valid_i,
    input  agt_slot_t                                 acquire_slot_i,
    input  logic                                      release_valid_i,
    input  agt_slot_t                                 release_slot_i,
    input  logic                                      const_req_valid_i,
    output logic                                      const_req_ready_o,
    input  agt_slot_t                                 const_req_slot_i,
    input  agt_limb_t                                 const_req_limb_i,
    output logic                                      const_rsp_valid_o,
    output agt_limb_const_t                           const_rsp_o
);

  localparam int unsigned SLOTS = AGT_CFG.param_slots;
  localparam int unsigned JOBS = AGT_CFG.job_slots;
  localparam int unsigned REF_W = $clog2(JOBS + 1);
  localparam int unsigned COPIES = 2;
  localparam int unsigned FIELDS = 5;
  localparam int unsigned RAM_DEPTH = LIMBS_MAX * SLOTS * COPIES;
  localparam int unsigned RAM_ADDR_W = LIMB_W + SLOT_W + 1;
  localparam int unsigned FIELD_MAX_W = MU_W;

  typedef logic [REF_W-1:0] refcount_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [FIELD_MAX_W-1:0] field_word_t;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_EXEC,
    REQ_READ,
    REQ_RESP
  } req_state_e;

  // Slot state
  logic        [ SLOTS-1:0]                   ptr_q;
  logic        [ SLOTS-1:0]                   valid_q;
  logic        [ SLOTS-1:0]                   pending_q;
  agt_epoch_t  [ SLOTS-1:0]                   epoch_q;
  refcount_t   [ SLOTS-1:0]                   refcount_q;
  agt_logn_t   [ SLOTS-1:0][COPIES-1:0]       log_n_q;
  logic        [ SLOTS-1:0][COPIES-1:0][ 7:0] q_limbs_q;
  logic        [ SLOTS-1:0][COPIES-1:0][ 7:0] p_limbs_q;
  logic        [ SLOTS-1:0][COPIES-1:0][63:0] plain_t_q;

  // Register request pipeline
  req_state_e                                 state_q;
  req_t                                       req_q;
  logic        [      63:0]                   rsp_data_q;
  logic                                       rsp_err_q;
  logic                                       rsp_from_ram_q;
  ram_addr_t                                  csr_addr_q;

  // Constant read pipeline
  logic                                       const_rd_q;
  ram_addr_t                                  const_addr_q;
  logic                                       const_rsp_valid_q;

  // Commit selection
  logic        [ SLOTS-1:0]                   acquire_hit;
  logic        [ SLOTS-1:0]                   commit_ready;
  logic        [ SLOTS-1:0]                   commit_grant;
  logic                                       commit_granted;
  logic                                       commit_cancel;
  logic        [ SLOTS-1:0]                   commit_fire;
  agt_slot_t                                  commit_idx;
  logic                                       commit_any;

  // Constant RAMs
  logic                                       ram_rd_en;
  ram_addr_t                                  ram_rd_addr;
  field_word_t [FIELDS-1:0]                   ram_rd_data;
  logic        [FIELDS-1:0]                   ram_wr_en;
  ram_addr_t                                  ram_wr_addr;
  field_word_t                                ram_wr_data;

  // Request decode
  agt_slot_t                                  exec_slot;
  logic                                       exec_shadow;
  logic                                       exec_active_sel;
  logic                                       exec_limb_kind;
  logic                                       exec_err;
  logic                                       exec_ram_read;
  logic        [      63:0]                   exec_data;
  logic                                       exec_commit;
  logic                                       exec_log_n_ok;
  logic                                       exec_limbs_ok;
  logic                                       exec_limb_ok;
  agt_logn_t                                  exec_write_log_n;
  logic        [       7:0]                   exec_write_q_limbs;
  logic        [       7:0]                   exec_write_p_limbs;

  assign exec_slot = req_q.slot;
  assign exec_shadow = !ptr_q[exec_slot];
  assign exec_active_sel = req_q.limb[0];
  assign exec_limb_kind = (req_q.kind inside {PKIND_Q, PKIND_MU, PKIND_PSI, PKIND_PSI_INV,
                                              PKIND_N_INV});
  assign exec_write_log_n = req_q.data[LOGN_W-1:0];
  assign exec_write_q_limbs = req_q.data[7:0];
  assign exec_write_p_limbs = req_q.data[15:8];
  assign exec_log_n_ok = (32'(exec_write_log_n) >= AGT_CFG.log_n_min)
      && (32'(exec_write_log_n) <= AGT_CFG.log_n_max);
  assign exec_limbs_ok = (exec_write_q_limbs != '0) && (32'(exec_write_q_limbs) <= AGT_CFG.q_limbs)
      && (32'(exec_write_p_limbs) <= AGT_CFG.p_limbs);
  assign exec_limb_ok = (32'(req_q.limb) < LIMBS_MAX);

  // Request check and read data
  always_comb begin
    exec_err = 1'b0;
    exec_ram_read = 1'b0;
    exec_data = '0;
    exec_commit = 1'b0;
    unique case (req_q.kind)
      PKIND_Q, PKIND_MU, PKIND_PSI, PKIND_PSI_INV, PKIND_N_INV: begin
        exec_err = !exec_limb_ok || (req_q.write && pending_q[exec_slot]);
        exec_ram_read = !req_q.write && exec_limb_ok;
      end
      PKIND_LOG_N: begin
        if (req_q.write) begin
          exec_err = exec_active_sel || pending_q[exec_slot] || !exec_log_n_ok;
        end else begin
          exec_data = 64'(log_n_q[exec_slot][exec_active_sel?ptr_q[exec_slot] : exec_shadow]);
        end
      end
      PKIND_LIMBS: begin
        if (req_q.write) begin
          exec_err = exec_active_sel || pending_q[exec_slot] || !exec_limbs_ok;
        end else if (exec_active_sel) begin
          exec_data = {
            48'b0, p_limbs_q[exec_slot][ptr_q[exec_slot]], q_limbs_q[exec_slot][ptr_q[exec_slot]]
          };
        end else begin
          exec_data = {48'b0, p_limbs_q[exec_slot][exec_shadow], q_limbs_q[exec_slot][exec_shadow]};
        end
      end
      PKIND_PLAIN_T: begin
        exec_err  = req_q.write && pending_q[exec_slot];
        exec_data = plain_t_q[exec_slot][exec_shadow];
      end
      PKIND_REFCOUNT: begin
        exec_err  = req_q.write;
        exec_data = 64'(refcount_q[exec_slot]);
      end
      PKIND_COMMIT: begin
        exec_commit = req_q.write && req_q.data[0] && !pending_q[exec_slot];
        exec_data   = {62'b0, valid_q[exec_slot], pending_q[exec_slot]};
      end
      PKIND_EPOCH: begin
        exec_err  = req_q.write;
        exec_data = 64'(epoch_q[exec_slot]);
      end
      default: begin
        exec_err = 1'b1;
      end
    endcase
  end

  // Register request sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= REQ_IDLE;
      req_q <= '0;
      rsp_data_q <= '0;
      rsp_err_q <= 1'b0;
      rsp_from_ram_q <= 1'b0;
      csr_addr_q <= '0;
    end else begin
      unique case (state_q)
        REQ_IDLE: begin
          if (req_valid_i) begin
            req_q   <= req_i;
            state_q <= REQ_EXEC;
          end
        end
        REQ_EXEC: begin
          rsp_err_q <= exec_err;
          rsp_data_q <= (req_q.write || exec_err) ? '0 : exec_data;
          rsp_from_ram_q <= exec_ram_read;
          csr_addr_q <= {req_q.limb, exec_slot, exec_shadow};
          state_q <= exec_ram_read ? REQ_READ : REQ_RESP;
        end
        REQ_READ: begin
          state_q <= REQ_RESP;
        end
        REQ_RESP: begin
          state_q <= REQ_IDLE;
        end
        default: begin
          state_q <= REQ_IDLE;
        end
      endcase
    end
  end

  assign req_ready_o = (state_q == REQ_IDLE);
  assign rsp_valid_o = (state_q == REQ_RESP);

  // Response data
  always_comb begin
    rsp_o = '0;
    rsp_o.err = rsp_err_q;
    rsp_o.data = rsp_data_q;
    if (rsp_from_ram_q) begin
      unique case (req_q.kind)
        PKIND_Q: rsp_o.data = 64'(ram_rd_data[LIMB_Q][COEF_W-1:0]);
        PKIND_MU: rsp_o.data = 64'(ram_rd_data[LIMB_MU][MU_W-1:0]);
        PKIND_PSI: rsp_o.data = 64'(ram_rd_data[LIMB_PSI][COEF_W-1:0]);
        PKIND_PSI_INV: rsp_o.data = 64'(ram_rd_data[LIMB_PSI_INV][COEF_W-1:0]);
        PKIND_N_INV: rsp_o.data = 64'(ram_rd_data[LIMB_N_INV][COEF_W-1:0]);
        default: rsp_o.data = '0;
      endcase
    end
  end

  // Shadow scalar writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_n_q   <= '0;
      q_limbs_q <= '0;
      p_limbs_q <= '0;
      plain_t_q <= '0;
    end else if (state_q == REQ_EXEC && req_q.write && !exec_err) begin
      unique case (req_q.kind)
        PKIND_LOG_N: begin
          log_n_q[exec_slot][exec_shadow] <= exec_write_log_n;
        end
        PKIND_LIMBS: begin
          q_limbs_q[exec_slot][exec_shadow] <= exec_write_q_limbs;
          p_limbs_q[exec_slot][exec_shadow] <= exec_write_p_limbs;
        end
        PKIND_PLAIN_T: begin
          plain_t_q[exec_slot][exec_shadow] <= req_q.data;
        end
        default: begin
        end
      endcase
    end
  end

  // Shadow constant writes
  always_comb begin
    ram_wr_en = '0;
    if (state_q == REQ_EXEC && req_q.write && !exec_err && exec_limb_kind) begin
      ram_wr_en[req_q.kind[2:0]] = 1'b1;
    end
  end

  assign ram_wr_addr = {req_q.limb, exec_slot, exec_shadow};
  assign ram_wr_data = req_q.data[FIELD_MAX_W-1:0];

  // Constant reads take the RAM port in the cycle after acceptance, so a
  // register read that will use the port next cycle holds them off now.
  assign const_req_ready_o = !(state_q == REQ_EXEC && exec_ram_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_rd_q <= 1'b0;
      const_addr_q <= '0;
      const_rsp_valid_q <= 1'b0;
    end else begin
      const_rd_q <= const_req_valid_i && const_req_ready_o;
      const_addr_q <= {const_req_limb_i, const_req_slot_i, ptr_q[const_req_slot_i]};
      const_rsp_valid_q <= const_rd_q;
    end
  end

  assign ram_rd_en = const_rd_q || (state_q == REQ_READ);
  assign ram_rd_addr = (state_q == REQ_READ) ? csr_addr_q : const_addr_q;

  assign const_rsp_valid_o = const_rsp_valid_q;
  assign const_rsp_o.q = ram_rd_data[LIMB_Q][COEF_W-1:0];
  assign const_rsp_o.mu = ram_rd_data[LIMB_MU][MU_W-1:0];
  assign const_rsp_o.psi = ram_rd_data[LIMB_PSI][COEF_W-1:0];
  assign const_rsp_o.psi_inv = ram_rd_data[LIMB_PSI_INV][COEF_W-1:0];
  assign const_rsp_o.n_inv = ram_rd_data[LIMB_N_INV][COEF_W-1:0];

  for (genvar field = 0; field < FIELDS; field++) begin : g_field_ram
    localparam int unsigned FIELD_W = (field == LIMB_MU) ? MU_W : COEF_W;
    logic [FIELD_W-1:0] rd_data;

    agt_ram_1r1w #(
        .WIDTH(FIELD_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (ram_wr_en[field]),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data[FIELD_W-1:0])
    );

    assign ram_rd_data[field] = FIELD_MAX_W'(rd_data);
  end

  // Commit, one slot per cycle
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_commit_ready
    assign acquire_hit[slot]  = acquire_valid_i && (acquire_slot_i == agt_slot_t'(slot));
    assign commit_ready[slot] = pending_q[slot] && (refcount_q[slot] == '0);
  end

  // The arbiter sees registered state only, because the acquire arrives late
  // in the cycle. A grant to the slot being acquired is cancelled and the
  // pointer stays, so that slot keeps its turn.
  agt_rr_arb #(
      .N(SLOTS)
  ) u_commit_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (commit_ready),
      .advance_i(!commit_cancel),
      .gnt_o    (commit_grant),
      .gnt_idx_o(commit_idx),
      .valid_o  (commit_granted)
  );

  assign commit_cancel = commit_granted && acquire_valid_i && (acquire_slot_i == commit_idx);
  assign commit_fire = commit_grant & ~acquire_hit;
  assign commit_any = commit_granted && !commit_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_valid_o <= 1'b0;
      commit_done_slot_o  <= '0;
    end else begin
      commit_done_valid_o <= commit_any;
      commit_done_slot_o  <= commit_idx;
    end
  end

  // Slot state update
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic acquire;
    logic release_ref;
    logic ptr;
    logic valid;
    logic pending;
    agt_epoch_t epoch;
    refcount_t refcount;

    assign acquire = acquire_hit[slot];
    assign release_ref = release_valid_i && (release_slot_i == agt_slot_t'(slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refcount <= '0;
      end else if (acquire && !release_ref) begin
        refcount <= refcount + 1'b1;
      end else if (release_ref && !acquire) begin
        refcount <= refcount - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr <= 1'b0;
        valid <= 1'b0;
        pending <= 1'b0;
        epoch <= '0;
      end else if (commit_fire[slot]) begin
        ptr <= !ptr;
        valid <= 1'b1;
        pending <= 1'b0;
        epoch <= epoch + 1'b1;
      end else if (state_q == REQ_EXEC && exec_commit && exec_slot == agt_slot_t'(slot)) begin
        pending <= 1'b1;
      end
    end

    assign ptr_q[slot] = ptr;
    assign valid_q[slot] = valid;
    assign pending_q[slot] = pending;
    assign epoch_q[slot] = epoch;
    assign refcount_q[slot] = refcount;

    assign slot_info_o[slot].valid = valid_q[slot];
    assign slot_info_o[slot].pending = pending_q[slot];
    assign slot_info_o[slot].log_n = log_n_q[slot][ptr_q[slot]];
    assign slot_info_o[slot].q_limbs = q_limbs_q[slot][ptr_q[slot]];
    assign slot_info_o[slot].p_limbs = p_limbs_q[slot][ptr_q[slot]];
    assign slot_info_o[slot].plain_t = plain_t_q[slot][ptr_q[slot]];
    assign slot_info_o[slot].epoch = epoch_q[slot];
  end

`ifndef SYNTHESIS
  // Register request handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("agt_param request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(
      state_q
  ) != REQ_IDLE)
  else $error("agt_param response without request");

  // Constant reads
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   const_req_valid_i |-> 32'(const_req_limb_i) < LIMBS_MAX)
  else $error("agt_param constant limb out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   const_req_valid_i && !const_req_ready_o
                   |=> const_req_valid_i && $stable(
      const_req_slot_i
  ) && $stable(
      const_req_limb_i
  ))
  else $error("agt_param constant request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(const_rd_q && state_q == REQ_READ))
  else $error("agt_param RAM read port taken twice");

  // Reference counts and commits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_i |-> refcount_q[release_slot_i] != '0)
  else $error("agt_param reference count underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acquire_valid_i && !(release_valid_i && release_slot_i == acquire_slot_i)
                   |-> 32'(refcount_q[acquire_slot_i]) < JOBS)
  else $error("agt_param reference count overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acquire_valid_i |-> !pending_q[acquire_slot_i])
  else $error("agt_param acquire on a pending slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_any |-> refcount_q[commit_idx] == '0 && pending_q[commit_idx])
  else $error("agt_param commit with references held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commit_fire))
  else $error("agt_param two commits in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acquire_valid_i |-> !commit_fire[acquire_slot_i])
  else $error("agt_param slot committed in the cycle it was acquired");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_any == (commit_fire != '0) && commit_any == commit_fire[commit_idx])
  else $error("agt_param commit outputs disagree");

  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  acquire_valid_i && release_valid_i && acquire_slot_i == release_slot_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_any && const_rd_q);
`endif

  // The reference count properties again in one-expression form, which the
  // formal flow reads with SYNTHESIS defined and FORMAL set.
`ifdef FORMAL
  `define AGT_PARAM_PROPERTIES
`endif
`ifndef SYNTHESIS
  `define AGT_PARAM_PROPERTIES
`endif
`ifdef AGT_PARAM_PROPERTIES
  assert property (@(posedge clk_i) !rst_ni || !release_valid_i
                   || refcount_q[release_slot_i] != '0);
  assert property (@(posedge clk_i) !rst_ni || !acquire_valid_i
                   || (release_valid_i && release_slot_i == acquire_slot_i)
                   || 32'(refcount_q[acquire_slot_i]) < JOBS);
  assert property (@(posedge clk_i) !rst_ni || !acquire_valid_i || !pending_q[acquire_slot_i]);
  assert property (@(posedge clk_i) !rst_ni || !commit_any
                   || (refcount_q[commit_idx] == '0 && pending_q[commit_idx]));
  assert property (@(posedge clk_i) !rst_ni || !acquire_valid_i || !commit_fire[acquire_slot_i]);
  // A count of one job slot fills its one bit, so there is no range to check
  if ((1 << REF_W) > JOBS + 1) begin : g_refcount_range
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assert property (@(posedge clk_i) !rst_ni || 32'(refcount_q[slot]) <= JOBS);
    end
  end
  `undef AGT_PARAM_PROPERTIES
`endif

endmodule
