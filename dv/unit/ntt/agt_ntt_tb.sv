// Transform datapath on the real scratchpad, behind the shared scratchpad host
module agt_ntt_tb
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 task_valid_i,
    output logic                 task_ready_o,
    input  logic      [SEQS-1:0] task_seq_i,
    input  logic                 task_inverse_i,
    input  agt_logn_t            task_log_n_i,
    input  agt_coef_t            task_q_i,
    input  agt_mu_t              task_mu_i,
    input  agt_coef_t            task_psi_i,
    input  agt_coef_t            task_psi_inv_i,
    input  agt_row_t             task_src_i,
    input  agt_row_t             task_dst_i,
    input  agt_tag_t             task_tag_i,
    output logic                 done_valid_o,
    input  logic                 done_ready_i,
    output agt_tag_t             done_tag_o,
    output agt_job_t             done_job_o,
    output logic                 done_err_o,
    output logic                 twid_deriving_o,
    input  logic                 tb_wr_valid_i,
    output logic                 tb_wr_ready_o,
    input  agt_row_t             tb_wr_row_i,
    input  agt_rot_t             tb_wr_rot_i,
    input  agt_vec_t             tb_wr_data_i,
    input  logic                 tb_rd_valid_i,
    output logic                 tb_rd_ready_o,
    input  agt_row_t             tb_rd_row_i,
    input  agt_rot_t             tb_rd_rot_i,
    output logic                 tb_rd_rsp_valid_o,
    output agt_vec_t             tb_rd_rsp_data_o,
    output logic                 spad_fault_o
);

  // Reset from the host, held to the first clock edge
  logic rst_n;

  logic [SEQS-1:0] task_valid;
  logic [SEQS-1:0] task_ready;
  agt_task_t [SEQS-1:0] task_bus;
  // The ports carry the tag, job and error of a completion
  /* verilator lint_off UNUSEDSIGNAL */
  agt_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned s = 0; s < SEQS; s++) begin
      task_valid[s] = task_valid_i && task_seq_i[s];
      task_bus[s] = '0;
      task_bus[s].job = '0;
      task_bus[s].tag = task_tag_i;
      task_bus[s].op = task_inverse_i ? TASK_INTT : TASK_NTT;
      task_bus[s].log_n = task_log_n_i;
      task_bus[s].consts.q = task_q_i;
      task_bus[s].consts.mu = task_mu_i;
      task_bus[s].consts.psi = task_psi_i;
      task_bus[s].consts.psi_inv = task_psi_inv_i;
      task_bus[s].src_row = task_src_i;
      task_bus[s].dst_row = task_dst_i;
    end
  end

  assign task_ready_o = |(task_ready & task_seq_i);
  assign done_tag_o   = done.tag;
  assign done_job_o   = done.job;
  assign done_err_o   = done.err;

  // Table derivation and copy in progress, for the rate measurement
  assign twid_deriving_o = u_twid.u_derive.pre_active_q || u_twid.u_derive.copy_active_q;

  // Transform port
  logic unit_rd_valid;
  logic unit_rd_ready;
  agt_vrd_req_t unit_rd_req;
  logic unit_rd_rsp_valid;
  agt_vrd_rsp_t unit_rd_rsp;
  logic unit_wr_valid;
  logic unit_wr_ready;
  agt_vwr_req_t unit_wr_req;
  agt_part_t [AGT_CFG.job_slots-1:0] part;

  // Every task runs as job 0, whose partition is the whole scratchpad
  always_comb begin
    part = '0;
    part[0].limit = agt_row_t'(AGT_CFG.bank_depth);
  end

  // Transform datapath
  logic twid_valid;
  logic twid_ready;
  twid_job_t twid_job;
  logic order_valid;
  logic order_ready;
  pass_job_t order;
  logic set_valid;
  logic set_ready;
  set_t set;
  logic cmd_valid;
  logic cmd_ready;
  rd_cmd_t cmd;
  logic blk_valid;
  logic blk_ready;
  blk_t blk;
  blk_info_t blk_info;
  logic exit_valid;
  blk_t exit_blk;
  logic [MAP_W-1:0] exit_wmap;
  logic [LOG_G_W-1:0] exit_log_g;
  logic slot_free;
  logic whdr_valid;
  logic whdr_ready;
  agt_vrd_req_t whdr;

  agt_ntt u_ntt (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .task_valid_i (task_valid),
      .task_ready_o (task_ready),
      .task_i       (task_bus),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .done_o       (done),
      .twid_valid_o (twid_valid),
      .twid_ready_i (twid_ready),
      .twid_o       (twid_job),
      .order_valid_i(order_valid),
      .order_ready_o(order_ready),
      .order_i      (order),
      .set_valid_i  (set_valid),
      .set_ready_o  (set_ready),
      .set_i        (set),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready),
      .cmd_o        (cmd),
      .blk_valid_i  (blk_valid),
      .blk_ready_o  (blk_ready),
      .blk_i        (blk),
      .blk_info_i   (blk_info),
      .exit_valid_o (exit_valid),
      .exit_o       (exit_blk),
      .exit_wmap_o  (exit_wmap),
      .exit_log_g_o (exit_log_g),
      .slot_free_i  (slot_free),
      .whdr_valid_o (whdr_valid),
      .whdr_ready_i (whdr_ready),
      .whdr_o       (whdr)
  );

  agt_twid u_twid (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_valid_i  (twid_valid),
      .job_ready_o  (twid_ready),
      .job_i        (twid_job),
      .order_valid_o(order_valid),
      .order_ready_i(order_ready),
      .order_o      (order),
      .set_valid_o  (set_valid),
      .set_ready_i  (set_ready),
      .set_o        (set)
  );

  agt_perm u_perm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rd_req_valid_o(unit_rd_valid),
      .rd_req_ready_i(unit_rd_ready),
      .rd_req_o      (unit_rd_req),
      .rd_rsp_valid_i(unit_rd_rsp_valid),
      .rd_rsp_i      (unit_rd_rsp),
      .wr_req_valid_o(unit_wr_valid),
      .wr_req_ready_i(unit_wr_ready),
      .wr_req_o      (unit_wr_req),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .blk_valid_o   (blk_valid),
      .blk_ready_i   (blk_ready),
      .blk_o         (blk),
      .blk_info_o    (blk_info),
      .exit_valid_i  (exit_valid),
      .exit_i        (exit_blk),
      .exit_wmap_i   (exit_wmap),
      .exit_log_g_i  (exit_log_g),
      .slot_free_o   (slot_free),
      .whdr_valid_i  (whdr_valid),
      .whdr_ready_o  (whdr_ready),
      .whdr_i        (whdr)
  );

  // No holds on the transform's own requests
  agt_spad_host u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rst_no             (rst_n),
      .part_i             (part),
      .unit_rd_valid_i    (unit_rd_valid),
      .unit_rd_ready_o    (unit_rd_ready),
      .unit_rd_req_i      (unit_rd_req),
      .unit_rd_rsp_valid_o(unit_rd_rsp_valid),
      .unit_rd_rsp_o      (unit_rd_rsp),
      .unit_wr_valid_i    (unit_wr_valid),
      .unit_wr_ready_o    (unit_wr_ready),
      .unit_wr_req_i      (unit_wr_req),
      .unit_rd_hold_i     (1'b0),
      .unit_wr_hold_i     (1'b0),
      .tb_wr_job_i        ('0),
      .tb_wr_valid_i      (tb_wr_valid_i),
      .tb_wr_ready_o      (tb_wr_ready_o),
      .tb_wr_row_i        (tb_wr_row_i),
      .tb_wr_rot_i        (tb_wr_rot_i),
      .tb_wr_data_i       (tb_wr_data_i),
      .tb_rd_job_i        ('0),
      .tb_rd_valid_i      (tb_rd_valid_i),
      .tb_rd_ready_o      (tb_rd_ready_o),
      .tb_rd_row_i        (tb_rd_row_i),
      .tb_rd_rot_i        (tb_rd_rot_i),
      .tb_rd_rsp_valid_o  (tb_rd_rsp_valid_o),
      .tb_rd_rsp_data_o   (tb_rd_rsp_data_o),
      .spad_fault_o       (spad_fault_o)
  );

endmodule
