// Base-conversion unit on the real scratchpad, behind the shared scratchpad host
module agt_bconv_tb
  import agt_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic     [             SEQS-1:0]                  task_valid_i,
    output logic     [             SEQS-1:0]                  task_ready_o,
    input  logic     [             SEQS-1:0]                  task_last_i,
    input  logic     [             SEQS-1:0][      JOB_W-1:0] task_job_i,
    input  logic     [             SEQS-1:0][      TAG_W-1:0] task_tag_i,
    input  logic     [             SEQS-1:0][            7:0] task_count_i,
    input  logic     [             SEQS-1:0][     LOGN_W-1:0] task_log_n_i,
    input  logic     [             SEQS-1:0][     COEF_W-1:0] task_q_i,
    input  logic     [             SEQS-1:0][       MU_W-1:0] task_mu_i,
    input  logic     [             SEQS-1:0][      ROW_W-1:0] task_src_i,
    input  logic     [             SEQS-1:0][      ROW_W-1:0] task_dst_i,
    input  logic     [             SEQS-1:0][      ROW_W-1:0] task_table_row_i,
    input  logic     [             SEQS-1:0][TABLE_IDX_W-1:0] task_table_idx_i,
    output logic                                              done_valid_o,
    input  logic                                              done_ready_i,
    output agt_tag_t                                          done_tag_o,
    output agt_job_t                                          done_job_o,
    output logic                                              done_err_o,
    output logic     [                  7:0]                  done_cause_o,
    input  logic     [AGT_CFG.job_slots-1:0][      ROW_W-1:0] part_base_i,
    input  logic     [AGT_CFG.job_slots-1:0][      ROW_W-1:0] part_limit_i,
    input  logic                                              unit_rd_hold_i,
    input  logic                                              unit_wr_hold_i,
    input  agt_job_t                                          tb_job_i,
    input  logic                                              tb_wr_valid_i,
    output logic                                              tb_wr_ready_o,
    input  agt_row_t                                          tb_wr_row_i,
    input  agt_rot_t                                          tb_wr_rot_i,
    input  agt_vec_t                                          tb_wr_data_i,
    input  logic                                              tb_rd_valid_i,
    output logic                                              tb_rd_ready_o,
    input  agt_row_t                                          tb_rd_row_i,
    input  agt_rot_t                                          tb_rd_rot_i,
    output logic                                              tb_rd_rsp_valid_o,
    output agt_vec_t                                          tb_rd_rsp_data_o,
    output logic                                              spad_fault_o
);

  // Reset from the host, held to the first clock edge
  logic rst_n;

  agt_task_t [SEQS-1:0] task_bus;
  // The ports carry the tag, job, error and cause of a completion
  /* verilator lint_off UNUSEDSIGNAL */
  agt_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned s = 0; s < SEQS; s++) begin
      task_bus[s] = '0;
      task_bus[s].job = task_job_i[s];
      task_bus[s].tag = task_tag_i[s];
      task_bus[s].op = TASK_BCONV;
      task_bus[s].subop = {7'd0, task_last_i[s]};
      task_bus[s].log_n = task_log_n_i[s];
      task_bus[s].consts.q = task_q_i[s];
      task_bus[s].consts.mu = task_mu_i[s];
      task_bus[s].src_row = task_src_i[s];
      task_bus[s].dst_row = task_dst_i[s];
      task_bus[s].table_row = task_table_row_i[s];
      task_bus[s].table_idx = task_table_idx_i[s];
      task_bus[s].count = task_count_i[s];
    end
  end

  assign done_tag_o   = done.tag;
  assign done_job_o   = done.job;
  assign done_err_o   = done.err;
  assign done_cause_o = done.cause;

  // Unit port
  logic unit_rd_valid;
  logic unit_rd_ready;
  agt_vrd_req_t unit_rd_req;
  logic unit_rd_rsp_valid;
  agt_vrd_rsp_t unit_rd_rsp;
  logic unit_wr_valid;
  logic unit_wr_ready;
  agt_vwr_req_t unit_wr_req;
  agt_part_t [AGT_CFG.job_slots-1:0] part;

  // Partitions come from the test
  always_comb begin
    for (int unsigned j = 0; j < AGT_CFG.job_slots; j++) begin
      part[j].base  = part_base_i[j];
      part[j].limit = part_limit_i[j];
    end
  end

  agt_bconv #(
      .task_t  (agt_task_t),
      .done_t  (agt_done_t),
      .rd_req_t(agt_vrd_req_t),
      .rd_rsp_t(agt_vrd_rsp_t),
      .wr_req_t(agt_vwr_req_t)
  ) u_bconv (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (task_valid_i),
      .task_ready_o  (task_ready_o),
      .task_i        (task_bus),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done),
      .rd_req_valid_o(unit_rd_valid),
      .rd_req_ready_i(unit_rd_ready),
      .rd_req_o      (unit_rd_req),
      .rd_rsp_valid_i(unit_rd_rsp_valid),
      .rd_rsp_i      (unit_rd_rsp),
      .wr_req_valid_o(unit_wr_valid),
      .wr_req_ready_i(unit_wr_ready),
      .wr_req_o      (unit_wr_req)
  );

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
      .unit_rd_hold_i     (unit_rd_hold_i),
      .unit_wr_hold_i     (unit_wr_hold_i),
      .tb_wr_job_i        (tb_job_i),
      .tb_wr_valid_i      (tb_wr_valid_i),
      .tb_wr_ready_o      (tb_wr_ready_o),
      .tb_wr_row_i        (tb_wr_row_i),
      .tb_wr_rot_i        (tb_wr_rot_i),
      .tb_wr_data_i       (tb_wr_data_i),
      .tb_rd_job_i        (tb_job_i),
      .tb_rd_valid_i      (tb_rd_valid_i),
      .tb_rd_ready_o      (tb_rd_ready_o),
      .tb_rd_row_i        (tb_rd_row_i),
      .tb_rd_rot_i        (tb_rd_rot_i),
      .tb_rd_rsp_valid_o  (tb_rd_rsp_valid_o),
      .tb_rd_rsp_data_o   (tb_rd_rsp_data_o),
      .spad_fault_o       (spad_fault_o)
  );

endmodule
