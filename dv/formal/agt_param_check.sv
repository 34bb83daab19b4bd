// Property wrapper of agt_param
//
// The environment plays the job slots of agt_cmd and the register port of
// agt_csr. A job acquires one slot that has no commit pending and later
// releases it, and a stalled request is held until it is taken. The shadow
// model counts the jobs holding each slot. The properties say that the
// reference count equals that number, that a commit happens only on a pending
// slot that no job held, that the epoch moves by one exactly on a commit, and
// that a pending slot without holders commits within one turn of the commit
// arbiter, which is SLOTS cycles counting the cycle of the commit.
module agt_param_check
  import agt_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           req_valid_i,
    input agt_param_req_t req_i,
    input logic           acquire_i,
    input agt_job_t       acquire_job_i,
    input agt_slot_t      acquire_slot_i,
    input logic           release_i,
    input agt_job_t       release_job_i,
    input logic           const_req_valid_i,
    input agt_slot_t      const_req_slot_i,
    input agt_limb_t      const_req_limb_i
);

  localparam int unsigned SLOTS = AGT_CFG.param_slots;
  localparam int unsigned JOBS = AGT_CFG.job_slots;
  localparam int unsigned REF_W = $clog2(JOBS + 1);
  localparam int unsigned WAIT_W = $clog2(SLOTS + 2);

  typedef logic [REF_W-1:0] refcount_t;

  logic req_valid;
  logic req_ready;
  agt_param_req_t req;
  logic rsp_valid;
  agt_param_rsp_t rsp;
  logic commit_done_valid;
  agt_slot_t commit_done_slot;
  agt_slot_info_t [SLOTS-1:0] slot_info;
  logic acquire_valid;
  logic release_valid;
  agt_slot_t release_slot;
  logic const_req_valid;
  logic const_req_ready;
  agt_slot_t const_req_slot;
  agt_limb_t const_req_limb;
  logic const_rsp_valid;
  agt_limb_const_t const_rsp;

  agt_param u_param (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid),
      .req_ready_o        (req_ready),
      .req_i              (req),
      .rsp_valid_o        (rsp_valid),
      .rsp_o              (rsp),
      .commit_done_valid_o(commit_done_valid),
      .commit_done_slot_o (commit_done_slot),
      .slot_info_o        (slot_info),
      .acquire_valid_i    (acquire_valid),
      .acquire_slot_i     (acquire_slot_i),
      .release_valid_i    (release_valid),
      .release_slot_i     (release_slot),
      .const_req_valid_i  (const_req_valid),
      .const_req_ready_o  (const_req_ready),
      .const_req_slot_i   (const_req_slot),
      .const_req_limb_i   (const_req_limb),
      .const_rsp_valid_o  (const_rsp_valid),
      .const_rsp_o        (const_rsp)
  );

  // Requests held while stalled
  logic req_stalled_q;
  agt_param_req_t req_held_q;
  logic const_stalled_q;
  agt_slot_t const_slot_held_q;
  agt_limb_t const_limb_held_q;

  assign req_valid = req_stalled_q || req_valid_i;
  assign req = req_stalled_q ? req_held_q : req_i;
  assign const_req_valid = const_stalled_q || const_req_valid_i;
  assign const_req_slot = const_stalled_q ? const_slot_held_q : const_req_slot_i;
  assign const_req_limb = const_stalled_q ? const_limb_held_q
      : ((32'(const_req_limb_i) < LIMBS_MAX) ? const_req_limb_i : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_stalled_q <= 1'b0;
      req_held_q <= '0;
      const_stalled_q <= 1'b0;
      const_slot_held_q <= '0;
      const_limb_held_q <= '0;
    end else begin
      req_stalled_q <= req_valid && !req_ready;
      req_held_q <= req;
      const_stalled_q <= const_req_valid && !const_req_ready;
      const_slot_held_q <= const_req_slot;
      const_limb_held_q <= const_req_limb;
    end
  end

  // Job slots holding a reference
  logic [JOBS-1:0] holding_q;
  agt_slot_t [JOBS-1:0] held_slot_q;

  assign acquire_valid = acquire_i && !holding_q[acquire_job_i] && !slot_info[acquire_slot_i].pending;
  assign release_valid = release_i && holding_q[release_job_i];
  assign release_slot = held_slot_q[release_job_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q   <= '0;
      held_slot_q <= '0;
    end else begin
      if (release_valid) begin
        holding_q[release_job_i] <= 1'b0;
      end
      if (acquire_valid) begin
        holding_q[acquire_job_i]   <= 1'b1;
        held_slot_q[acquire_job_i] <= acquire_slot_i;
      end
    end
  end

  refcount_t [SLOTS-1:0] holders;

  always_comb begin
    holders = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        if (holding_q[j] && (held_slot_q[j] == agt_slot_t'(s))) begin
          holders[s] = holders[s] + 1'b1;
        end
      end
    end
  end

  // Slot state of the previous cycle
  logic started_q;
  logic [SLOTS-1:0] held_before_q;
  logic [SLOTS-1:0] pending_before_q;
  agt_epoch_t [SLOTS-1:0] epoch_before_q;
  logic [SLOTS-1:0][WAIT_W-1:0] drained_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      held_before_q <= '0;
      pending_before_q <= '0;
      epoch_before_q <= '0;
      drained_wait_q <= '0;
    end else begin
      started_q <= 1'b1;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        held_before_q[s] <= (holders[s] != '0)
            || (acquire_valid && (acquire_slot_i == agt_slot_t'(s)));
        pending_before_q[s] <= slot_info[s].pending;
        epoch_before_q[s] <= slot_info[s].epoch;
        if (!slot_info[s].pending || (holders[s] != '0)) begin
          drained_wait_q[s] <= '0;
        end else if (32'(drained_wait_q[s]) <= SLOTS) begin
          drained_wait_q[s] <= drained_wait_q[s] + 1'b1;
        end
      end
    end
  end

  logic [SLOTS-1:0] count_match;
  logic [SLOTS-1:0] drained_turn;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    // Lemma for the induction: each cycle of waiting moves the commit
    // arbiter's pointer at least one place closer to the slot.
    logic [WAIT_W:0] distance;

    assign count_match[slot] = (u_param.refcount_q[slot] == holders[slot]);
    assign distance = (32'(u_param.u_commit_arb.prio_q) <= slot)
        ? (WAIT_W + 1)'(slot - 32'(u_param.u_commit_arb.prio_q))
        : (WAIT_W + 1)'(slot + SLOTS - 32'(u_param.u_commit_arb.prio_q));
    assign drained_turn[slot] = !slot_info[slot].pending || (holders[slot] != '0)
        || (32'(drained_wait_q[slot]) + 32'(distance) < SLOTS);
  end

  logic unused_outputs;
  assign unused_outputs = ^{rsp_valid, rsp, const_rsp_valid, const_rsp};

`ifdef FORMAL
  logic [SLOTS-1:0] epoch_step;
  logic [SLOTS-1:0] commit_cleared;
  logic [SLOTS-1:0] drained_bounded;
  logic commit_drained;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_formal
    logic commit_here;

    assign commit_here = commit_done_valid && (commit_done_slot == agt_slot_t'(slot));
    assign epoch_step[slot] = !started_q
        || (slot_info[slot].epoch == epoch_before_q[slot] + agt_epoch_t'(commit_here));
    assign commit_cleared[slot] = !commit_here
        || (!slot_info[slot].pending && slot_info[slot].valid);
    assign drained_bounded[slot] = !slot_info[slot].pending || (holders[slot] != '0)
        || (32'(drained_wait_q[slot]) < SLOTS);
  end

  assign commit_drained = !commit_done_valid
      || (!held_before_q[commit_done_slot] && pending_before_q[commit_done_slot]);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assert property (@(posedge clk_i) !rst_ni || (&count_match));
  assert property (@(posedge clk_i) !rst_ni || commit_drained);
  assert property (@(posedge clk_i) !rst_ni || (&epoch_step));
  assert property (@(posedge clk_i) !rst_ni || (&commit_cleared));
  assert property (@(posedge clk_i) !rst_ni || (&drained_bounded));
  assert property (@(posedge clk_i) !rst_ni || (&drained_turn));
  cover property (@(posedge clk_i) rst_ni && commit_done_valid && (|holding_q));
`else
`ifndef SYNTHESIS
  // Reference count equals the jobs holding the slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) &count_match)
  else $error("agt_param_check reference count differs from the jobs holding the slot");

  // Commit only on a pending slot that no job held
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_done_valid |-> !held_before_q[commit_done_slot]
                   && pending_before_q[commit_done_slot])
  else $error("agt_param_check commit with references held");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_sva
    // Epoch moves by one exactly on a commit
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     commit_done_valid && commit_done_slot == agt_slot_t'(slot)
                     |-> slot_info[slot].epoch == $past(
        slot_info[slot].epoch
    ) + 1'b1 && !slot_info[slot].pending && slot_info[slot].valid)
    else $error("agt_param_check epoch of slot %0d not stepped on its commit", slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     started_q && !(commit_done_valid && commit_done_slot == agt_slot_t'(slot))
                     |-> slot_info[slot].epoch == epoch_before_q[slot])
    else $error("agt_param_check epoch of slot %0d moved without a commit", slot);

    // Drained slot commits within one arbiter turn
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_info[slot].pending && holders[slot] == '0
                     |-> 32'(drained_wait_q[slot]) < SLOTS)
    else $error("agt_param_check drained slot %0d not committed in %0d cycles", slot, SLOTS);
    assert property (@(posedge clk_i) disable iff (!rst_ni) drained_turn[slot])
    else $error("agt_param_check commit arbiter passed over drained slot %0d", slot);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_done_valid && |holding_q);
`endif
`endif

endmodule
