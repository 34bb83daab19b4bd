// Element-wise unit on the real scratchpad; the testbench owns client 1
module agt_alu_tb
  import agt_pkg::*;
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
    output logic                      done_valid_o,
    input  logic                      done_ready_i,
    output agt_tag_t                  done_tag_o,
    output agt_job_t                  done_job_o,
    output logic                      done_err_o,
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

  // Holds the design in reset until the first clock edge, so no assertion sees
  // the random state of time zero
  logic rst_n;
  logic started;

  initial started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;
  assign rst_n = rst_ni && started;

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
    end
  end

  agt_done_t done;

  assign done_tag_o = done.tag;
  assign done_job_o = done.job;
  assign done_err_o = done.err;

  // Scratchpad clients: 0 is the unit, 1 the testbench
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

  // Job j owns an equal share of the rows
  localparam int unsigned SHARE = AGT_CFG.bank_depth / AGT_CFG.job_slots;

  always_comb begin
    for (int unsigned j = 0; j < AGT_CFG.job_slots; j++) begin
      part[j].base  = agt_row_t'(j * SHARE);
      part[j].limit = agt_row_t'((j + 1) * SHARE);
    end
  end

  assign rd_req_valid[1] = tb_rd_valid_i;
  assign tb_rd_ready_o = rd_req_ready[1];
  assign rd_req[1].job = tb_job_i;
  assign rd_req[1].addr = {BANKS{tb_rd_row_i}};
  assign rd_req[1].rot = tb_rd_rot_i;
  assign tb_rd_rsp_valid_o = rd_rsp_valid[1];
  assign tb_rd_rsp_data_o = rd_rsp.data;
  assign wr_req_valid[1] = tb_wr_valid_i;
  assign tb_wr_ready_o = wr_req_ready[1];
  assign wr_req[1].job = tb_job_i;
  assign wr_req[1].addr = {BANKS{tb_wr_row_i}};
  assign wr_req[1].rot = tb_wr_rot_i;
  assign wr_req[1].data = tb_wr_data_i;
  assign spad_fault_o = spad_fault_valid;

  // Stalls hold the unit's requests off on top of the arbitration. A request
  // the scratchpad has seen stays until it is taken, as its ports require.
  logic alu_rd_valid;
  logic alu_wr_valid;
  logic rd_shown_q;
  logic wr_shown_q;
  logic rd_stall;
  logic wr_stall;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_shown_q <= 1'b0;
      wr_shown_q <= 1'b0;
    end else begin
      rd_shown_q <= rd_req_valid[0] && !rd_req_ready[0];
      wr_shown_q <= wr_req_valid[0] && !wr_req_ready[0];
    end
  end

  assign rd_stall = rd_stall_i && !rd_shown_q;
  assign wr_stall = wr_stall_i && !wr_shown_q;
  assign rd_req_valid[0] = alu_rd_valid && !rd_stall;
  assign wr_req_valid[0] = alu_wr_valid && !wr_stall;
  assign alu_rd_fire_o = rd_req_valid[0] && rd_req_ready[0];
  assign alu_wr_fire_o = wr_req_valid[0] && wr_req_ready[0];

  agt_alu u_alu (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (task_valid_i),
      .task_ready_o  (task_ready_o),
      .task_i        (task_bus),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done),
      .rd_req_valid_o(alu_rd_valid),
      .rd_req_ready_i(rd_req_ready[0] && !rd_stall),
      .rd_req_o      (rd_req[0]),
      .rd_rsp_valid_i(rd_rsp_valid[0]),
      .rd_rsp_i      (rd_rsp),
      .wr_req_valid_o(alu_wr_valid),
      .wr_req_ready_i(wr_req_ready[0] && !wr_stall),
      .wr_req_o      (wr_req[0])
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
