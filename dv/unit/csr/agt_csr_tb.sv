// agt_csr and agt_param together, with flat APB signals for the testbench
module agt_csr_tb
  import agt_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      apb_psel,
    input  logic                                                      apb_penable,
    input  logic                                                      apb_pwrite,
    input  logic            [         APB_ADDR_W-1:0]                 apb_paddr,
    input  logic            [         APB_DATA_W-1:0]                 apb_pwdata,
    input  logic            [       APB_DATA_W/8-1:0]                 apb_pstrb,
    input  logic            [                    2:0]                 apb_pprot,
    output logic                                                      apb_pready,
    output logic            [         APB_DATA_W-1:0]                 apb_prdata,
    output logic                                                      apb_pslverr,
    output agt_ctx_cfg_t    [   AGT_CFG.contexts-1:0]                 ctx_cfg_o,
    output logic                                                      doorbell_valid_o,
    output agt_doorbell_t                                             doorbell_o,
    output logic                                                      kill_valid_o,
    output agt_ctx_t                                                  kill_ctx_o,
    output logic                                                      clear_valid_o,
    output agt_ctx_t                                                  clear_ctx_o,
    input  agt_ctx_state_t  [   AGT_CFG.contexts-1:0]                 ctx_state_i,
    input  logic            [   AGT_CFG.contexts-1:0][RING_IDX_W-1:0] ctx_tail_i,
    input  logic                                                      ctx_event_valid_i,
    input  agt_ctx_event_t                                            ctx_event_i,
    input  logic            [  $clog2(BANKS + 1)-1:0]                 ecc_corrected_i,
    input  logic            [  $clog2(BANKS + 1)-1:0]                 ecc_uncorrected_i,
    output agt_pf_mode_e                                              pf_mode_o,
    output logic            [   AGT_CFG.contexts-1:0]                 ctx_irq_o,
    output logic                                                      global_irq_o,
    output logic                                                      commit_done_valid_o,
    output agt_slot_t                                                 commit_done_slot_o,
    output agt_slot_info_t  [AGT_CFG.param_slots-1:0]                 slot_info_o,
    input  logic                                                      acquire_valid_i,
    input  agt_slot_t                                                 acquire_slot_i,
    input  logic                                                      release_valid_i,
    input  agt_slot_t                                                 release_slot_i,
    input  logic                                                      const_req_valid_i,
    output logic                                                      const_req_ready_o,
    input  agt_slot_t                                                 const_req_slot_i,
    input  agt_limb_t                                                 const_req_limb_i,
    output logic                                                      const_rsp_valid_o,
    output agt_limb_const_t                                           const_rsp_o
);

  logic rst_n;
  agt_apb_req_t apb_req;
  agt_apb_rsp_t apb_rsp;
  logic param_req_valid;
  logic param_req_ready;
  agt_param_req_t param_req;
  logic param_rsp_valid;
  agt_param_rsp_t param_rsp;

  agt_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign apb_req.psel = apb_psel;
  assign apb_req.penable = apb_penable;
  assign apb_req.pwrite = apb_pwrite;
  assign apb_req.paddr = apb_paddr;
  assign apb_req.pwdata = apb_pwdata;
  assign apb_req.pstrb = apb_pstrb;
  assign apb_req.pprot = apb_pprot;
  assign apb_pready = apb_rsp.pready;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  agt_csr u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .ctx_cfg_o          (ctx_cfg_o),
      .doorbell_valid_o   (doorbell_valid_o),
      .doorbell_o         (doorbell_o),
      .kill_valid_o       (kill_valid_o),
      .kill_ctx_o         (kill_ctx_o),
      .clear_valid_o      (clear_valid_o),
      .clear_ctx_o        (clear_ctx_o),
      .ctx_state_i        (ctx_state_i),
      .ctx_tail_i         (ctx_tail_i),
      .ctx_event_valid_i  (ctx_event_valid_i),
      .ctx_event_i        (ctx_event_i),
      .param_req_valid_o  (param_req_valid),
      .param_req_ready_i  (param_req_ready),
      .param_req_o        (param_req),
      .param_rsp_valid_i  (param_rsp_valid),
      .param_rsp_i        (param_rsp),
      .commit_done_valid_i(commit_done_valid_o),
      .commit_done_slot_i (commit_done_slot_o),
      .ecc_corrected_i    (ecc_corrected_i),
      .ecc_uncorrected_i  (ecc_uncorrected_i),
      .pf_mode_o          (pf_mode_o),
      .ctx_irq_o          (ctx_irq_o),
      .global_irq_o       (global_irq_o)
  );

  agt_param u_param (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .req_valid_i        (param_req_valid),
      .req_ready_o        (param_req_ready),
      .req_i              (param_req),
      .rsp_valid_o        (param_rsp_valid),
      .rsp_o              (param_rsp),
      .commit_done_valid_o(commit_done_valid_o),
      .commit_done_slot_o (commit_done_slot_o),
      .slot_info_o        (slot_info_o),
      .acquire_valid_i    (acquire_valid_i),
      .acquire_slot_i     (acquire_slot_i),
      .release_valid_i    (release_valid_i),
      .release_slot_i     (release_slot_i),
      .const_req_valid_i  (const_req_valid_i),
      .const_req_ready_o  (const_req_ready_o),
      .const_req_slot_i   (const_req_slot_i),
      .const_req_limb_i   (const_req_limb_i),
      .const_rsp_valid_o  (const_rsp_valid_o),
      .const_rsp_o        (const_rsp_o)
  );

endmodule
