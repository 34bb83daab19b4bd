// Element-wise unit on the real scratchpad, behind the shared scratchpad host
module agt_alu_tb
  import agt_pkg::*;
  import agt_alu_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic     [SEQS-1:0]       task_valid_i,
    output logic     [SEQS-1:0]       task_ready_o,
    input  logic     [SEQS-1:0][ 7:0] task_tag_i,
    input  logic     [SEQS-1:0][ 7:0] task_subop_i,
    input  logic     [SEQS-1:0][ 4:0] task_log_n_i,
    input  logic     [SEQS-1:0][35:0] task_q_i,
    input  logic     [SEQS-1:0][37:0] task_mu_i,
    input  logic     [SEQS-1:0][15:0] task_src_i,
    input  logic     [SEQS-1:0][15:0] task_src1_i,
    input  logic     [SEQS-1:0][15:0] task_src2_i,
    input  logic     [SEQS-1:0][15:0] task_dst_i,
    input  logic     [SEQS-1:0][15:0] task_table_row_i,
    input  logic     [SEQS-1:0][15:0] task_table_idx_i,
    input  logic     [SEQS-1:0][ 3:0] task_src_sel_i,
    input  logic     [SEQS-1:0][ 3:0] task_src1_sel_i,
    input  logic     [SEQS-1:0][ 3:0] task_src2_sel_i,
    input  logic     [SEQS-1:0][ 3:0] task_dst_sel_i,
    output logic                      done_valid_o,
    input  logic                      done_ready_i,
    output agt_tag_t                  done_tag_o,
    output agt_job_t                  done_job_o,
    output logic                      done_err_o,
    output logic     [ 7:0]           done_cause_o,
    output logic     [PULLS-1:0]      pull_valid_o,
    output agt_job_t [PULLS-1:0]      pull_job_o,
    output agt_sid_t [PULLS-1:0]      pull_sid_o,
    input  logic     [PULLS-1:0]      vector_valid_i,
    input  lane_vec_t [PULLS-1:0]     vector_data_i,
    input  logic     [PULLS-1:0]      vector_last_i,
    input  logic     [PULLS-1:0]      vector_err_i,
    output logic                      stream_valid_o,
    input  logic                      stream_ready_i,
    output agt_job_t                  stream_job_o,
    output agt_sid_t                  stream_sid_o,
    output lane_vec_t                 stream_data_o,
    output logic                      stream_last_o,
    output logic                      stream_err_o,
    input  logic                      rd_stall_i,
    input  logic                      wr_stall_i,
    output logic                      alu_rd_fire_o,
    output logic                      alu_wr_fire_o,
    input  agt_job_t                  tb_job_i,
    input  logic                      tb_wr_valid_i,
    output logic                      tb_wr_ready_o,
    input  agt_row_t                  tb_wr_row_i,
    input  agt_rot_t                  tb_wr_rot_i,
    input  agt_vec_t                  tb_wr_data_i,
    input  logic                      tb_rd_valid_i,
    output logic                      tb_rd_ready_o,
    input  agt_row_t                  tb_rd_row_i,
    input  agt_rot_t                  tb_rd_rot_i,
    output logic                      tb_rd_rsp_valid_o,
    output agt_vec_t                  tb_rd_rsp_data_o,
    output logic                      spad_fault_o
);

  // Reset from the host, held to the first clock edge
  logic rst_n;

  // Task of each sequencer runs as the job of the same index
  agt_task_t [SEQS-1:0] task_bus;

  always_comb begin
    for (int unsigned s = 0; s < SEQS; s++) begin
      task_bus[s] = '0;
      task_bus[s].job = agt_job_t'(s);
      task_bus[s].tag = task_tag_i[s];
      task_bus[s].op = TASK_ALU;
      task_bus[s].subop = task_subop_i[s];
      task_bus[s].log_n = task_log_n_i[s];
      task_bus[s].consts.q = task_q_i[s];
      task_bus[s].consts.mu = task_mu_i[s];
      task_bus[s].src_row = agt_row_t'(task_src_i[s]);
      task_bus[s].src1_row = agt_row_t'(task_src1_i[s]);
      task_bus[s].src2_row = agt_row_t'(task_src2_i[s]);
      task_bus[s].dst_row = agt_row_t'(task_dst_i[s]);
      task_bus[s].table_row = agt_row_t'(task_table_row_i[s]);
      task_bus[s].table_idx = task_table_idx_i[s];
      task_bus[s].src_sel = agt_sel_t'(task_src_sel_i[s]);
      task_bus[s].src1_sel = agt_sel_t'(task_src1_sel_i[s]);
      task_bus[s].src2_sel = agt_sel_t'(task_src2_sel_i[s]);
      task_bus[s].dst_sel = agt_sel_t'(task_dst_sel_i[s]);
    end
  end

  // Pass streams, split into fields for the testbench
  agt_stream_pull_t [PULLS-1:0] pull;
  agt_stream_t [PULLS-1:0] vector;
  agt_stream_t stream;

  always_comb begin
    for (int unsigned p = 0; p < PULLS; p++) begin
      pull_job_o[p] = pull[p].job;
      pull_sid_o[p] = pull[p].sid;
      vector[p] = '0;
      vector[p].job = pull[p].job;
      vector[p].sid = pull[p].sid;
      vector[p].data = vector_data_i[p];
      vector[p].last = vector_last_i[p];
      vector[p].err = vector_err_i[p];
    end
  end

  assign stream_job_o  = stream.job;
  assign stream_sid_o  = stream.sid;
  assign stream_data_o = stream.data;
  assign stream_last_o = stream.last;
  assign stream_err_o  = stream.err;

  // The ports carry the tag, job and error of a completion
  /* verilator lint_off UNUSEDSIGNAL */
  agt_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_tag_o = done.tag;
  assign done_job_o = done.job;
  assign done_err_o = done.err;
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

  // Job j owns an equal share of the rows
  localparam int unsigned SHARE = AGT_CFG.bank_depth / AGT_CFG.job_slots;

  always_comb begin
    for (int unsigned j = 0; j < AGT_CFG.job_slots; j++) begin
      part[j].base  = agt_row_t'(j * SHARE);
      part[j].limit = agt_row_t'((j + 1) * SHARE);
    end
  end

  agt_alu u_alu (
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
      .wr_req_o      (unit_wr_req),
      .pull_valid_o  (pull_valid_o),
      .pull_o        (pull),
      .vector_valid_i(vector_valid_i),
      .vector_i      (vector),
      .stream_valid_o(stream_valid_o),
      .stream_ready_i(stream_ready_i),
      .stream_o      (stream)
  );

  assign alu_rd_fire_o = unit_rd_ready;
  assign alu_wr_fire_o = unit_wr_ready;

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
      .unit_rd_hold_i     (rd_stall_i),
      .unit_wr_hold_i     (wr_stall_i),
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
