// Angetenar-FHE top level
//
// Jobs arrive as descriptors in per-context rings, agt_cmd runs each one as a
// sequence of limb tasks on agt_strm and the arithmetic units, and every unit
// meets the others only through task, vector and stream handshakes.
module agt_top
  import agt_pkg::*;
#(
    parameter type axi_req_t = agt_axi_req_t,
    parameter type axi_rsp_t = agt_axi_rsp_t,
    parameter type apb_req_t = agt_apb_req_t,
    parameter type apb_rsp_t = agt_apb_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  apb_req_t                         apb_req_i,
    output apb_rsp_t                         apb_rsp_o,
    output axi_req_t [AGT_CFG.axi_ports-1:0] axi_req_o,
    input  axi_rsp_t [AGT_CFG.axi_ports-1:0] axi_rsp_i,
    output logic     [ AGT_CFG.contexts-1:0] ctx_irq_o,
    output logic                             global_irq_o
);

  localparam int unsigned CONTEXTS = AGT_CFG.contexts;
  localparam int unsigned JOBS = AGT_CFG.job_slots;
  localparam int unsigned PARAM_SLOTS = AGT_CFG.param_slots;

  // Scratchpad clients
  localparam int unsigned SPAD_RD_NTT = 0;
  localparam int unsigned SPAD_RD_STRM = 1;
  localparam int unsigned SPAD_RD_ALU = 2;
  localparam int unsigned SPAD_RD_AUTO = 3;
  localparam int unsigned SPAD_RD_BCONV = 4;
  localparam int unsigned SPAD_RD_CLIENTS = 5;
  localparam int unsigned SPAD_WR_NTT = 0;
  localparam int unsigned SPAD_WR_STRM = 1;
  localparam int unsigned SPAD_WR_ALU = 2;
  localparam int unsigned SPAD_WR_AUTO = 3;
  localparam int unsigned SPAD_WR_BCONV = 4;
  localparam int unsigned SPAD_WR_CLIENTS = 5;

  logic rst_n;

  agt_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Context registers and events
  agt_ctx_cfg_t [CONTEXTS-1:0] ctx_cfg;
  agt_ctx_state_t [CONTEXTS-1:0] ctx_state;
  logic [CONTEXTS-1:0][RING_IDX_W-1:0] ctx_tail;
  logic doorbell_valid;
  agt_doorbell_t doorbell;
  logic kill_valid;
  agt_ctx_t kill_ctx;
  logic clear_valid;
  agt_ctx_t clear_ctx;
  logic ctx_event_valid;
  agt_ctx_event_t ctx_event;
  agt_pf_mode_e pf_mode;

  // Parameter slots
  logic param_req_valid;
  logic param_req_ready;
  agt_param_req_t param_req;
  logic param_rsp_valid;
  agt_param_rsp_t param_rsp;
  logic commit_done_valid;
  agt_slot_t commit_done_slot;
  agt_slot_info_t [PARAM_SLOTS-1:0] slot_info;
  logic acquire_valid;
  agt_slot_t acquire_slot;
  logic release_valid;
  agt_slot_t release_slot;
  logic const_req_valid;
  logic const_req_ready;
  agt_slot_t const_req_slot;
  agt_limb_t const_req_limb;
  logic const_rsp_valid;
  agt_limb_const_t const_rsp;

  // Descriptor fetch and status write-back
  logic dfetch_req_valid;
  logic dfetch_req_ready;
  agt_dfetch_req_t dfetch_req;
  logic dfetch_rsp_valid;
  logic dfetch_rsp_ready;
  agt_dfetch_rsp_t dfetch_rsp;
  logic swb_req_valid;
  logic swb_req_ready;
  agt_swb_req_t swb_req;
  logic swb_rsp_valid;
  logic swb_rsp_ready;
  agt_swb_rsp_t swb_rsp;

  // Tasks and completions
  logic [SEQS-1:0] strm_task_valid;
  logic [SEQS-1:0] strm_task_ready;
  agt_task_t [SEQS-1:0] strm_task;
  logic strm_done_valid;
  logic strm_done_ready;
  agt_done_t strm_done;
  logic [SEQS-1:0] ntt_task_valid;
  logic [SEQS-1:0] ntt_task_ready;
  agt_task_t [SEQS-1:0] ntt_task;
  logic ntt_done_valid;
  logic ntt_done_ready;
  agt_done_t ntt_done;
  logic [SEQS-1:0] alu_task_valid;
  logic [SEQS-1:0] alu_task_ready;
  agt_task_t [SEQS-1:0] alu_task;
  logic alu_done_valid;
  logic alu_done_ready;
  agt_done_t alu_done;
  logic [SEQS-1:0] perm_task_valid;
  logic [SEQS-1:0] perm_task_ready;
  agt_task_t [SEQS-1:0] perm_task;
  logic perm_done_valid;
  logic perm_done_ready;
  agt_done_t perm_done;
  logic [SEQS-1:0] bconv_task_valid;
  logic [SEQS-1:0] bconv_task_ready;
  agt_task_t [SEQS-1:0] bconv_task;
  logic bconv_done_valid;
  logic bconv_done_ready;
  agt_done_t bconv_done;

  // Job lifecycle towards agt_strm and agt_spad
  logic [JOBS-1:0] job_abort;
  logic job_end_valid;
  agt_job_t job_end;
  agt_part_t [JOBS-1:0] part;
  logic spad_fault_valid;
  agt_spad_fault_t spad_fault;
  logic [AGT_CFG.job_slots-1:0] spad_busy;
  logic [$clog2(BANKS + 1)-1:0] ecc_corrected;
  logic [$clog2(BANKS + 1)-1:0] ecc_uncorrected;

  // Scratchpad vector ports
  logic [SPAD_RD_CLIENTS-1:0] spad_rd_req_valid;
  logic [SPAD_RD_CLIENTS-1:0] spad_rd_req_ready;
  agt_vrd_req_t [SPAD_RD_CLIENTS-1:0] spad_rd_req;
  logic [SPAD_RD_CLIENTS-1:0] spad_rd_rsp_valid;
  agt_vrd_rsp_t spad_rd_rsp;
  logic [SPAD_WR_CLIENTS-1:0] spad_wr_req_valid;
  logic [SPAD_WR_CLIENTS-1:0] spad_wr_req_ready;
  agt_vwr_req_t [SPAD_WR_CLIENTS-1:0] spad_wr_req;

  agt_csr #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .ctx_cfg_o          (ctx_cfg),
      .doorbell_valid_o   (doorbell_valid),
      .doorbell_o         (doorbell),
      .kill_valid_o       (kill_valid),
      .kill_ctx_o         (kill_ctx),
      .clear_valid_o      (clear_valid),
      .clear_ctx_o        (clear_ctx),
      .ctx_state_i        (ctx_state),
      .ctx_tail_i         (ctx_tail),
      .ctx_event_valid_i  (ctx_event_valid),
      .ctx_event_i        (ctx_event),
      .param_req_valid_o  (param_req_valid),
      .param_req_ready_i  (param_req_ready),
      .param_req_o        (param_req),
      .param_rsp_valid_i  (param_rsp_valid),
      .param_rsp_i        (param_rsp),
      .commit_done_valid_i(commit_done_valid),
      .commit_done_slot_i (commit_done_slot),
      .ecc_corrected_i    (ecc_corrected),
      .ecc_uncorrected_i  (ecc_uncorrected),
      .pf_mode_o          (pf_mode),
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
      .commit_done_valid_o(commit_done_valid),
      .commit_done_slot_o (commit_done_slot),
      .slot_info_o        (slot_info),
      .acquire_valid_i    (acquire_valid),
      .acquire_slot_i     (acquire_slot),
      .release_valid_i    (release_valid),
      .release_slot_i     (release_slot),
      .const_req_valid_i  (const_req_valid),
      .const_req_ready_o  (const_req_ready),
      .const_req_slot_i   (const_req_slot),
      .const_req_limb_i   (const_req_limb),
      .const_rsp_valid_o  (const_rsp_valid),
      .const_rsp_o        (const_rsp)
  );

  // Pass streams between the sequencers, agt_strm and agt_alu
  logic stream_open_valid;
  logic stream_open_ready;
  agt_stream_open_t stream_open;
  logic stream_discard_valid;
  logic stream_discard_ready;
  agt_stream_discard_t stream_discard;
  logic stream_end_valid;
  agt_stream_end_t stream_end;
  logic [AGT_CFG.job_slots-1:0] load_busy;
  logic [AGT_CFG.job_slots-1:0] read_busy;
  logic [PULL_PORTS-1:0] alu_pull_valid;
  agt_stream_pull_t [PULL_PORTS-1:0] alu_pull;
  logic [PULL_PORTS-1:0] strm_vector_valid;
  agt_stream_t [PULL_PORTS-1:0] strm_vector;
  logic strm_wr_vec_ready;
  logic alu_stream_valid;
  agt_stream_t alu_stream;

  agt_cmd u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctx_cfg_i         (ctx_cfg),
      .doorbell_valid_i  (doorbell_valid),
      .doorbell_i        (doorbell),
      .kill_valid_i      (kill_valid),
      .kill_ctx_i        (kill_ctx),
      .clear_valid_i     (clear_valid),
      .clear_ctx_i       (clear_ctx),
      .ctx_state_o       (ctx_state),
      .ctx_tail_o        (ctx_tail),
      .ctx_event_valid_o (ctx_event_valid),
      .ctx_event_o       (ctx_event),
      .slot_info_i       (slot_info),
      .acquire_valid_o   (acquire_valid),
      .acquire_slot_o    (acquire_slot),
      .release_valid_o   (release_valid),
      .release_slot_o    (release_slot),
      .const_req_valid_o (const_req_valid),
      .const_req_ready_i (const_req_ready),
      .const_req_slot_o  (const_req_slot),
      .const_req_limb_o  (const_req_limb),
      .const_rsp_valid_i (const_rsp_valid),
      .const_rsp_i       (const_rsp),
      .dfetch_req_valid_o(dfetch_req_valid),
      .dfetch_req_ready_i(dfetch_req_ready),
      .dfetch_req_o      (dfetch_req),
      .dfetch_rsp_valid_i(dfetch_rsp_valid),
      .dfetch_rsp_ready_o(dfetch_rsp_ready),
      .dfetch_rsp_i      (dfetch_rsp),
      .swb_req_valid_o   (swb_req_valid),
      .swb_req_ready_i   (swb_req_ready),
      .swb_req_o         (swb_req),
      .swb_rsp_valid_i   (swb_rsp_valid),
      .swb_rsp_ready_o   (swb_rsp_ready),
      .swb_rsp_i         (swb_rsp),
      .strm_task_valid_o (strm_task_valid),
      .strm_task_ready_i (strm_task_ready),
      .strm_task_o       (strm_task),
      .strm_done_valid_i (strm_done_valid),
      .strm_done_ready_o (strm_done_ready),
      .strm_done_i       (strm_done),
      .ntt_task_valid_o  (ntt_task_valid),
      .ntt_task_ready_i  (ntt_task_ready),
      .ntt_task_o        (ntt_task),
      .ntt_done_valid_i  (ntt_done_valid),
      .ntt_done_ready_o  (ntt_done_ready),
      .ntt_done_i        (ntt_done),
      .alu_task_valid_o  (alu_task_valid),
      .alu_task_ready_i  (alu_task_ready),
      .alu_task_o        (alu_task),
      .alu_done_valid_i  (alu_done_valid),
      .alu_done_ready_o  (alu_done_ready),
      .alu_done_i        (alu_done),
      .perm_task_valid_o (perm_task_valid),
      .perm_task_ready_i (perm_task_ready),
      .perm_task_o       (perm_task),
      .perm_done_valid_i (perm_done_valid),
      .perm_done_ready_o (perm_done_ready),
      .perm_done_i       (perm_done),
      .bconv_task_valid_o(bconv_task_valid),
      .bconv_task_ready_i(bconv_task_ready),
      .bconv_task_o      (bconv_task),
      .bconv_done_valid_i(bconv_done_valid),
      .bconv_done_ready_o(bconv_done_ready),
      .bconv_done_i      (bconv_done),
      .job_abort_o       (job_abort),
      .job_end_valid_o   (job_end_valid),
      .job_end_o         (job_end),
      .part_o            (part),
      .spad_fault_valid_i(spad_fault_valid),
      .spad_fault_i      (spad_fault),
      .spad_busy_i       (spad_busy),
      .open_valid_o      (stream_open_valid),
      .open_ready_i      (stream_open_ready),
      .open_o            (stream_open),
      .discard_valid_o   (stream_discard_valid),
      .discard_ready_i   (stream_discard_ready),
      .discard_o         (stream_discard),
      .stream_end_valid_i(stream_end_valid),
      .stream_end_i      (stream_end),
      .load_busy_i       (load_busy),
      .read_busy_i       (read_busy)
  );

  agt_strm u_strm (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i),
      .pf_mode_i         (pf_mode),
      .task_valid_i      (strm_task_valid),
      .task_ready_o      (strm_task_ready),
      .task_i            (strm_task),
      .done_valid_o      (strm_done_valid),
      .done_ready_i      (strm_done_ready),
      .done_o            (strm_done),
      .dfetch_req_valid_i(dfetch_req_valid),
      .dfetch_req_ready_o(dfetch_req_ready),
      .dfetch_req_i      (dfetch_req),
      .dfetch_rsp_valid_o(dfetch_rsp_valid),
      .dfetch_rsp_ready_i(dfetch_rsp_ready),
      .dfetch_rsp_o      (dfetch_rsp),
      .swb_req_valid_i   (swb_req_valid),
      .swb_req_ready_o   (swb_req_ready),
      .swb_req_i         (swb_req),
      .swb_rsp_valid_o   (swb_rsp_valid),
      .swb_rsp_ready_i   (swb_rsp_ready),
      .swb_rsp_o         (swb_rsp),
      .job_abort_i       (job_abort),
      .job_end_valid_i   (job_end_valid),
      .job_end_i         (job_end),
      .rd_req_valid_o    (spad_rd_req_valid[SPAD_RD_STRM]),
      .rd_req_ready_i    (spad_rd_req_ready[SPAD_RD_STRM]),
      .rd_req_o          (spad_rd_req[SPAD_RD_STRM]),
      .rd_rsp_valid_i    (spad_rd_rsp_valid[SPAD_RD_STRM]),
      .rd_rsp_i          (spad_rd_rsp),
      .wr_req_valid_o    (spad_wr_req_valid[SPAD_WR_STRM]),
      .wr_req_ready_i    (spad_wr_req_ready[SPAD_WR_STRM]),
      .wr_req_o          (spad_wr_req[SPAD_WR_STRM]),
      .open_valid_i      (stream_open_valid),
      .open_ready_o      (stream_open_ready),
      .open_i            (stream_open),
      .wr_vec_valid_i    (alu_stream_valid),
      .wr_vec_ready_o    (strm_wr_vec_ready),
      .wr_vec_i          (alu_stream),
      .stream_end_valid_o(stream_end_valid),
      .stream_end_o      (stream_end),
      .pull_valid_i      (alu_pull_valid),
      .pull_i            (alu_pull),
      .vector_valid_o    (strm_vector_valid),
      .vector_o          (strm_vector),
      .discard_valid_i   (stream_discard_valid),
      .discard_ready_o   (stream_discard_ready),
      .discard_i         (stream_discard),
      .load_busy_o       (load_busy),
      .read_busy_o       (read_busy)
  );

  agt_spad #(
      .RD_CLIENTS(SPAD_RD_CLIENTS),
      .WR_CLIENTS(SPAD_WR_CLIENTS)
  ) u_spad (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rd_req_valid_i   (spad_rd_req_valid),
      .rd_req_ready_o   (spad_rd_req_ready),
      .rd_req_i         (spad_rd_req),
      .rd_rsp_valid_o   (spad_rd_rsp_valid),
      .rd_rsp_o         (spad_rd_rsp),
      .wr_req_valid_i   (spad_wr_req_valid),
      .wr_req_ready_o   (spad_wr_req_ready),
      .wr_req_i         (spad_wr_req),
      .part_i           (part),
      .fault_valid_o    (spad_fault_valid),
      .fault_o          (spad_fault),
      .busy_o           (spad_busy),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected)
  );

  // Transform datapath
  logic ntt_twid_valid;
  logic ntt_twid_ready;
  agt_ntt_pkg::twid_job_t ntt_twid_job;
  logic ntt_order_valid;
  logic ntt_order_ready;
  agt_ntt_pkg::pass_job_t ntt_order;
  logic ntt_set_valid;
  logic ntt_set_ready;
  agt_ntt_pkg::set_t ntt_set;
  logic ntt_cmd_valid;
  logic ntt_cmd_ready;
  agt_ntt_pkg::rd_cmd_t ntt_cmd;
  logic ntt_blk_valid;
  logic ntt_blk_ready;
  agt_ntt_pkg::blk_t ntt_blk;
  agt_ntt_pkg::blk_info_t ntt_blk_info;
  logic ntt_exit_valid;
  agt_ntt_pkg::blk_t ntt_exit;
  logic [agt_ntt_pkg::MAP_W-1:0] ntt_exit_wmap;
  logic [agt_ntt_pkg::LOG_G_W-1:0] ntt_exit_log_g;
  logic ntt_slot_free;
  logic ntt_whdr_valid;
  logic ntt_whdr_ready;
  agt_vrd_req_t ntt_whdr;

  agt_ntt u_ntt (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .task_valid_i (ntt_task_valid),
      .task_ready_o (ntt_task_ready),
      .task_i       (ntt_task),
      .done_valid_o (ntt_done_valid),
      .done_ready_i (ntt_done_ready),
      .done_o       (ntt_done),
      .twid_valid_o (ntt_twid_valid),
      .twid_ready_i (ntt_twid_ready),
      .twid_o       (ntt_twid_job),
      .order_valid_i(ntt_order_valid),
      .order_ready_o(ntt_order_ready),
      .order_i      (ntt_order),
      .set_valid_i  (ntt_set_valid),
      .set_ready_o  (ntt_set_ready),
      .set_i        (ntt_set),
      .cmd_valid_o  (ntt_cmd_valid),
      .cmd_ready_i  (ntt_cmd_ready),
      .cmd_o        (ntt_cmd),
      .blk_valid_i  (ntt_blk_valid),
      .blk_ready_o  (ntt_blk_ready),
      .blk_i        (ntt_blk),
      .blk_info_i   (ntt_blk_info),
      .exit_valid_o (ntt_exit_valid),
      .exit_o       (ntt_exit),
      .exit_wmap_o  (ntt_exit_wmap),
      .exit_log_g_o (ntt_exit_log_g),
      .slot_free_i  (ntt_slot_free),
      .whdr_valid_o (ntt_whdr_valid),
      .whdr_ready_i (ntt_whdr_ready),
      .whdr_o       (ntt_whdr)
  );

  agt_twid u_twid (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_valid_i  (ntt_twid_valid),
      .job_ready_o  (ntt_twid_ready),
      .job_i        (ntt_twid_job),
      .order_valid_o(ntt_order_valid),
      .order_ready_i(ntt_order_ready),
      .order_o      (ntt_order),
      .set_valid_o  (ntt_set_valid),
      .set_ready_i  (ntt_set_ready),
      .set_o        (ntt_set)
  );

  agt_perm u_perm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rd_req_valid_o(spad_rd_req_valid[SPAD_RD_NTT]),
      .rd_req_ready_i(spad_rd_req_ready[SPAD_RD_NTT]),
      .rd_req_o      (spad_rd_req[SPAD_RD_NTT]),
      .rd_rsp_valid_i(spad_rd_rsp_valid[SPAD_RD_NTT]),
      .rd_rsp_i      (spad_rd_rsp),
      .wr_req_valid_o(spad_wr_req_valid[SPAD_WR_NTT]),
      .wr_req_ready_i(spad_wr_req_ready[SPAD_WR_NTT]),
      .wr_req_o      (spad_wr_req[SPAD_WR_NTT]),
      .cmd_valid_i   (ntt_cmd_valid),
      .cmd_ready_o   (ntt_cmd_ready),
      .cmd_i         (ntt_cmd),
      .blk_valid_o   (ntt_blk_valid),
      .blk_ready_i   (ntt_blk_ready),
      .blk_o         (ntt_blk),
      .blk_info_o    (ntt_blk_info),
      .exit_valid_i  (ntt_exit_valid),
      .exit_i        (ntt_exit),
      .exit_wmap_i   (ntt_exit_wmap),
      .exit_log_g_i  (ntt_exit_log_g),
      .slot_free_o   (ntt_slot_free),
      .whdr_valid_i  (ntt_whdr_valid),
      .whdr_ready_o  (ntt_whdr_ready),
      .whdr_i        (ntt_whdr)
  );

  // Element-wise, automorphism and conversion units
  agt_alu u_alu (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (alu_task_valid),
      .task_ready_o  (alu_task_ready),
      .task_i        (alu_task),
      .done_valid_o  (alu_done_valid),
      .done_ready_i  (alu_done_ready),
      .done_o        (alu_done),
      .rd_req_valid_o(spad_rd_req_valid[SPAD_RD_ALU]),
      .rd_req_ready_i(spad_rd_req_ready[SPAD_RD_ALU]),
      .rd_req_o      (spad_rd_req[SPAD_RD_ALU]),
      .rd_rsp_valid_i(spad_rd_rsp_valid[SPAD_RD_ALU]),
      .rd_rsp_i      (spad_rd_rsp),
      .wr_req_valid_o(spad_wr_req_valid[SPAD_WR_ALU]),
      .wr_req_ready_i(spad_wr_req_ready[SPAD_WR_ALU]),
      .wr_req_o      (spad_wr_req[SPAD_WR_ALU]),
      .pull_valid_o  (alu_pull_valid),
      .pull_o        (alu_pull),
      .vector_valid_i(strm_vector_valid),
      .vector_i      (strm_vector),
      .stream_valid_o(alu_stream_valid),
      .stream_ready_i(strm_wr_vec_ready),
      .stream_o      (alu_stream)
  );

  agt_perm_auto u_perm_auto (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (perm_task_valid),
      .task_ready_o  (perm_task_ready),
      .task_i        (perm_task),
      .done_valid_o  (perm_done_valid),
      .done_ready_i  (perm_done_ready),
      .done_o        (perm_done),
      .rd_req_valid_o(spad_rd_req_valid[SPAD_RD_AUTO]),
      .rd_req_ready_i(spad_rd_req_ready[SPAD_RD_AUTO]),
      .rd_req_o      (spad_rd_req[SPAD_RD_AUTO]),
      .rd_rsp_valid_i(spad_rd_rsp_valid[SPAD_RD_AUTO]),
      .rd_rsp_i      (spad_rd_rsp),
      .wr_req_valid_o(spad_wr_req_valid[SPAD_WR_AUTO]),
      .wr_req_ready_i(spad_wr_req_ready[SPAD_WR_AUTO]),
      .wr_req_o      (spad_wr_req[SPAD_WR_AUTO])
  );

  agt_bconv u_bconv (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (bconv_task_valid),
      .task_ready_o  (bconv_task_ready),
      .task_i        (bconv_task),
      .done_valid_o  (bconv_done_valid),
      .done_ready_i  (bconv_done_ready),
      .done_o        (bconv_done),
      .rd_req_valid_o(spad_rd_req_valid[SPAD_RD_BCONV]),
      .rd_req_ready_i(spad_rd_req_ready[SPAD_RD_BCONV]),
      .rd_req_o      (spad_rd_req[SPAD_RD_BCONV]),
      .rd_rsp_valid_i(spad_rd_rsp_valid[SPAD_RD_BCONV]),
      .rd_rsp_i      (spad_rd_rsp),
      .wr_req_valid_o(spad_wr_req_valid[SPAD_WR_BCONV]),
      .wr_req_ready_i(spad_wr_req_ready[SPAD_WR_BCONV]),
      .wr_req_o      (spad_wr_req[SPAD_WR_BCONV])
  );


endmodule
