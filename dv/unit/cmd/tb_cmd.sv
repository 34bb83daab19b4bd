// Test harness of agt_cmd
//
// In its first evaluation Verilator may see a clock edge when the initial state
// is random, before cocotb drives anything. We hold the unit in reset until
// the testbench has asserted reset once, so no assertion samples that state.
module tb_cmd
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter int unsigned SPAD_ROWS = AGT_CFG.bank_depth,
    localparam int unsigned CONTEXTS = AGT_CFG.contexts,
    localparam int unsigned JOBS = AGT_CFG.job_slots,
    localparam int unsigned PARAM_SLOTS = AGT_CFG.param_slots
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
    output agt_dfetch_req_t                   dfetch_req_o,
    input  logic                              dfetch_rsp_valid_i,
    output logic                              dfetch_rsp_ready_o,
    input  agt_dfetch_rsp_t                   dfetch_rsp_i,
    output logic                              swb_req_valid_o,
    input  logic                              swb_req_ready_i,
    output agt_swb_req_t                      swb_req_o,
    input  logic                              swb_rsp_valid_i,
    output logic                              swb_rsp_ready_o,
    input  agt_swb_rsp_t                      swb_rsp_i,
    output logic            [       SEQS-1:0] strm_task_valid_o,
    input  logic            [       SEQS-1:0] strm_task_ready_i,
    output agt_task_t       [       SEQS-1:0] strm_task_o,
    input  logic                              strm_done_valid_i,
    output logic                              strm_done_ready_o,
    input  agt_done_t                         strm_done_i,
    output logic            [       SEQS-1:0] ntt_task_valid_o,
    input  logic            [       SEQS-1:0] ntt_task_ready_i,
    output agt_task_t       [       SEQS-1:0] ntt_task_o,
    input  logic                              ntt_done_valid_i,
    output logic                              ntt_done_ready_o,
    input  agt_done_t                         ntt_done_i,
    output logic            [       SEQS-1:0] alu_task_valid_o,
    input  logic            [       SEQS-1:0] alu_task_ready_i,
    output agt_task_t       [       SEQS-1:0] alu_task_o,
    input  logic                              alu_done_valid_i,
    output logic                              alu_done_ready_o,
    input  agt_done_t                         alu_done_i,
    output logic            [       SEQS-1:0] perm_task_valid_o,
    input  logic            [       SEQS-1:0] perm_task_ready_i,
    output agt_task_t       [       SEQS-1:0] perm_task_o,
    input  logic                              perm_done_valid_i,
    output logic                              perm_done_ready_o,
    input  agt_done_t                         perm_done_i,
    output logic            [       SEQS-1:0] bconv_task_valid_o,
    input  logic            [       SEQS-1:0] bconv_task_ready_i,
    output agt_task_t       [       SEQS-1:0] bconv_task_o,
    input  logic                              bconv_done_valid_i,
    output logic                              bconv_done_ready_o,
    input  agt_done_t                         bconv_done_i,
    output logic            [       JOBS-1:0] job_abort_o,
    output logic                              job_end_valid_o,
    output agt_job_t                          job_end_o,
    output agt_part_t       [       JOBS-1:0] part_o,
    input  logic                              spad_fault_valid_i,
    input  agt_spad_fault_t                   spad_fault_i
);

  // The initial value is the point of this flop, it holds before any reset
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic dut_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_ni && reset_seen;

  agt_cmd #(
      .SPAD_ROWS(SPAD_ROWS)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (dut_rst_n),
      .ctx_cfg_i         (ctx_cfg_i),
      .doorbell_valid_i  (doorbell_valid_i),
      .doorbell_i        (doorbell_i),
      .kill_valid_i      (kill_valid_i),
      .kill_ctx_i        (kill_ctx_i),
      .clear_valid_i     (clear_valid_i),
      .clear_ctx_i       (clear_ctx_i),
      .ctx_state_o       (ctx_state_o),
      .ctx_event_valid_o (ctx_event_valid_o),
      .ctx_event_o       (ctx_event_o),
      .slot_info_i       (slot_info_i),
      .acquire_valid_o   (acquire_valid_o),
      .acquire_slot_o    (acquire_slot_o),
      .release_valid_o   (release_valid_o),
      .release_slot_o    (release_slot_o),
      .const_req_valid_o (const_req_valid_o),
      .const_req_ready_i (const_req_ready_i),
      .const_req_slot_o  (const_req_slot_o),
      .const_req_limb_o  (const_req_limb_o),
      .const_rsp_valid_i (const_rsp_valid_i),
      .const_rsp_i       (const_rsp_i),
      .dfetch_req_valid_o(dfetch_req_valid_o),
      .dfetch_req_ready_i(dfetch_req_ready_i),
      .dfetch_req_o      (dfetch_req_o),
      .dfetch_rsp_valid_i(dfetch_rsp_valid_i),
      .dfetch_rsp_ready_o(dfetch_rsp_ready_o),
      .dfetch_rsp_i      (dfetch_rsp_i),
      .swb_req_valid_o   (swb_req_valid_o),
      .swb_req_ready_i   (swb_req_ready_i),
      .swb_req_o         (swb_req_o),
      .swb_rsp_valid_i   (swb_rsp_valid_i),
      .swb_rsp_ready_o   (swb_rsp_ready_o),
      .swb_rsp_i         (swb_rsp_i),
      .strm_task_valid_o (strm_task_valid_o),
      .strm_task_ready_i (strm_task_ready_i),
      .strm_task_o       (strm_task_o),
      .strm_done_valid_i (strm_done_valid_i),
      .strm_done_ready_o (strm_done_ready_o),
      .strm_done_i       (strm_done_i),
      .ntt_task_valid_o  (ntt_task_valid_o),
      .ntt_task_ready_i  (ntt_task_ready_i),
      .ntt_task_o        (ntt_task_o),
      .ntt_done_valid_i  (ntt_done_valid_i),
      .ntt_done_ready_o  (ntt_done_ready_o),
      .ntt_done_i        (ntt_done_i),
      .alu_task_valid_o  (alu_task_valid_o),
      .alu_task_ready_i  (alu_task_ready_i),
      .alu_task_o        (alu_task_o),
      .alu_done_valid_i  (alu_done_valid_i),
      .alu_done_ready_o  (alu_done_ready_o),
      .alu_done_i        (alu_done_i),
      .perm_task_valid_o (perm_task_valid_o),
      .perm_task_ready_i (perm_task_ready_i),
      .perm_task_o       (perm_task_o),
      .perm_done_valid_i (perm_done_valid_i),
      .perm_done_ready_o (perm_done_ready_o),
      .perm_done_i       (perm_done_i),
      .bconv_task_valid_o(bconv_task_valid_o),
      .bconv_task_ready_i(bconv_task_ready_i),
      .bconv_task_o      (bconv_task_o),
      .bconv_done_valid_i(bconv_done_valid_i),
      .bconv_done_ready_o(bconv_done_ready_o),
      .bconv_done_i      (bconv_done_i),
      .job_abort_o       (job_abort_o),
      .job_end_valid_o   (job_end_valid_o),
      .job_end_o         (job_end_o),
      .part_o            (part_o),
      .spad_fault_valid_i(spad_fault_valid_i),
      .spad_fault_i      (spad_fault_i),
      .spad_busy_i       ('0)
  );

endmodule
