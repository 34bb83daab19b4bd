// Transform datapath on the real scratchpad; the testbench owns client 1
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

  // Holds the design in reset until the first clock edge, so no assertion sees
  // the random state of time zero
  logic rst_n;
  logic started;

  initial started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;
  assign rst_n = rst_ni && started;

  logic [SEQS-1:0] task_valid;
  logic [SEQS-1:0] task_ready;
  agt_task_t [SEQS-1:0] task_bus;
  agt_done_t done;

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

  // Scratchpad clients: 0 is the transform, 1 the testbench
  logic [1:0] rd_req_valid;
  logic [1:0] rd_req_ready;
  agt_vrd_req_t [1:0] rd_req;
  logic [1:0] rd_rsp_valid;
  agt_vrd_rsp_t rd_rsp;
  logic [1:0] wr_req_valid;
  logic [1:0] wr_req_ready;
  agt_vwr_req_t [1:0] wr_req;
  agt_part_t [AGT_CFG.job_slots-1:0] part;
  agt_spad_fault_t spad_fault;
  logic spad_fault_valid;
  logic ecc_corrected;
  logic ecc_uncorrected;

  // Every task runs as job 0, whose partition is the whole scratchpad
  always_comb begin
    part = '0;
    part[0].limit = agt_row_t'(AGT_CFG.bank_depth);
  end

  assign rd_req_valid[1] = tb_rd_valid_i;
  assign tb_rd_ready_o = rd_req_ready[1];
  assign rd_req[1].job = '0;
  assign rd_req[1].addr = {BANKS{tb_rd_row_i}};
  assign rd_req[1].rot = tb_rd_rot_i;
  assign tb_rd_rsp_valid_o = rd_rsp_valid[1];
  assign tb_rd_rsp_data_o = rd_rsp.data;
  assign wr_req_valid[1] = tb_wr_valid_i;
  assign tb_wr_ready_o = wr_req_ready[1];
  assign wr_req[1].job = '0;
  assign wr_req[1].addr = {BANKS{tb_wr_row_i}};
  assign wr_req[1].rot = tb_wr_rot_i;
  assign wr_req[1].data = tb_wr_data_i;
  assign spad_fault_o = spad_fault_valid;

  // Transform datapath
  logic twid_valid;
  logic twid_ready;
  twid_job_t twid_job;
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
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .task_valid_i(task_valid),
      .task_ready_o(task_ready),
      .task_i      (task_bus),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o      (done),
      .twid_valid_o(twid_valid),
      .twid_ready_i(twid_ready),
      .twid_o      (twid_job),
      .set_valid_i (set_valid),
      .set_ready_o (set_ready),
      .set_i       (set),
      .cmd_valid_o (cmd_valid),
      .cmd_ready_i (cmd_ready),
      .cmd_o       (cmd),
      .blk_valid_i (blk_valid),
      .blk_ready_o (blk_ready),
      .blk_i       (blk),
      .blk_info_i  (blk_info),
      .exit_valid_o(exit_valid),
      .exit_o      (exit_blk),
      .exit_wmap_o (exit_wmap),
      .exit_log_g_o(exit_log_g),
      .slot_free_i (slot_free),
      .whdr_valid_o(whdr_valid),
      .whdr_ready_i(whdr_ready),
      .whdr_o      (whdr)
  );

  agt_twid u_twid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .job_valid_i(twid_valid),
      .job_ready_o(twid_ready),
      .job_i      (twid_job),
      .set_valid_o(set_valid),
      .set_ready_i(set_ready),
      .set_o      (set)
  );

  agt_perm u_perm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rd_req_valid_o(rd_req_valid[0]),
      .rd_req_ready_i(rd_req_ready[0]),
      .rd_req_o      (rd_req[0]),
      .rd_rsp_valid_i(rd_rsp_valid[0]),
      .rd_rsp_i      (rd_rsp),
      .wr_req_valid_o(wr_req_valid[0]),
      .wr_req_ready_i(wr_req_ready[0]),
      .wr_req_o      (wr_req[0]),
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

  agt_spad #(
      .RD_CLIENTS(2),
      .WR_CLIENTS(2)
  ) u_spad (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req),
      .rd_rsp_valid_o   (rd_rsp_valid),
      .rd_rsp_o         (rd_rsp),
      .wr_req_valid_i   (wr_req_valid),
      .wr_req_ready_o   (wr_req_ready),
      .wr_req_i         (wr_req),
      .part_i           (part),
      .fault_valid_o    (spad_fault_valid),
      .fault_o          (spad_fault),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected)
  );

endmodule
