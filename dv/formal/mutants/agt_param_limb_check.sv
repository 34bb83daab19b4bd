// Limb of every agt_param request below LIMBS_MAX, with agt_csr as the requester
//
// agt_param's limb check (exec_limb_ok) and its mutant M219, which also lets
// limb LIMBS_MAX through, differ only for a request whose limb is LIMBS_MAX or
// more. agt_csr forms every request from a window limb that its WIN_INDEX
// write refused at LIMBS_MAX and above, or from a constant, so no such
// request is executed and the two designs have the same traces. The constant
// RAMs return a free word (agt_ram_1r1w_free), which only adds behaviour. The limb registers along
// the way are asserted too, which makes the proof 1-inductive.
module agt_param_limb_check
  import agt_pkg::*;
#(
    localparam type ring_idx_t = logic [RING_IDX_W-1:0]
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input agt_apb_req_t                          apb_req_i,
    input agt_ctx_state_t [AGT_CFG.contexts-1:0] ctx_state_i,
    input ring_idx_t      [AGT_CFG.contexts-1:0] ctx_tail_i,
    input logic                                  ctx_event_valid_i,
    input agt_ctx_event_t                        ctx_event_i,
    input logic [$clog2(BANKS + 1)-1:0]          ecc_corrected_i,
    input logic [$clog2(BANKS + 1)-1:0]          ecc_uncorrected_i,
    input logic                                  acquire_valid_i,
    input agt_slot_t                             acquire_slot_i,
    input logic                                  release_valid_i,
    input agt_slot_t                             release_slot_i,
    input logic                                  const_req_valid_i,
    input agt_slot_t                             const_req_slot_i,
    input agt_limb_t                             const_req_limb_i
);

  localparam int unsigned SLOTS = AGT_CFG.param_slots;

  logic param_req_valid;
  logic param_req_ready;
  agt_param_req_t param_req;
  logic param_rsp_valid;
  agt_param_rsp_t param_rsp;
  logic commit_done_valid;
  agt_slot_t commit_done_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  agt_csr u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (),
      .ctx_cfg_o          (),
      .doorbell_valid_o   (),
      .doorbell_o         (),
      .kill_valid_o       (),
      .kill_ctx_o         (),
      .clear_valid_o      (),
      .clear_ctx_o        (),
      .ctx_state_i        (ctx_state_i),
      .ctx_tail_i         (ctx_tail_i),
      .ctx_event_valid_i  (ctx_event_valid_i),
      .ctx_event_i        (ctx_event_i),
      .param_req_valid_o  (param_req_valid),
      .param_req_ready_i  (param_req_ready),
      .param_req_o        (param_req),
      .param_rsp_valid_i  (param_rsp_valid),
      .param_rsp_i        (param_rsp),
      .commit_done_valid_i(commit_done_valid),
      .commit_done_slot_i (commit_done_slot),
      .ecc_corrected_i    (ecc_corrected_i),
      .ecc_uncorrected_i  (ecc_uncorrected_i),
      .pf_mode_o          (),
      .ctx_irq_o          (),
      .global_irq_o       ()
  );

  agt_param u_param (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (param_req_valid),
      .req_ready_o        (param_req_ready),
      .req_i              (param_req),
      .rsp_valid_o        (param_rsp_valid),
      .rsp_o              (param_rsp),
      .commit_done_valid_o(commit_done_valid),
      .commit_done_slot_o (commit_done_slot),
      .slot_info_o        (),
      .acquire_valid_i    (acquire_valid_i),
      .acquire_slot_i     (acquire_slot_i),
      .release_valid_i    (release_valid_i),
      .release_slot_i     (release_slot_i),
      .const_req_valid_i  (const_req_valid_i),
      .const_req_ready_o  (),
      .const_req_slot_i   (const_req_slot_i),
      .const_req_limb_i   (const_req_limb_i),
      .const_rsp_valid_o  (),
      .const_rsp_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Window limbs, the request register and agt_param's copy of it
  logic limbs_below;

  always_comb begin
    limbs_below = (32'(u_csr.param_req_q.limb) < LIMBS_MAX) && (32'(u_param.req_q.limb) < LIMBS_MAX);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      limbs_below = limbs_below && (32'(u_csr.win_limb_q[s]) < LIMBS_MAX);
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assert property (@(posedge clk_i) limbs_below);

endmodule
