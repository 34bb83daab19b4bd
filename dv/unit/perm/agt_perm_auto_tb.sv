// Automorphism unit on the real scratchpad, behind the shared scratchpad host
module agt_perm_auto_tb
  import agt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  task_push_i,
    input  logic      [JOB_W-1:0] task_seq_i,
    input  logic                  task_eval_i,
    input  agt_logn_t             task_log_n_i,
    input  agt_coef_t             task_q_i,
    input  logic      [     31:0] task_galois_i,
    input  agt_row_t              task_src_i,
    input  agt_row_t              task_dst_i,
    input  agt_tag_t              task_tag_i,
    input  agt_job_t              task_job_i,
    output logic      [ SEQS-1:0] task_space_o,
    output logic      [ SEQS-1:0] task_valid_o,
    output logic      [ SEQS-1:0] task_ready_o,
    output logic                  done_valid_o,
    input  logic                  done_ready_i,
    output agt_tag_t              done_tag_o,
    output agt_job_t              done_job_o,
    output logic                  done_err_o,
    input  logic                  stall_rd_i,
    input  logic                  stall_wr_i,
    output logic                  perm_rd_take_o,
    output logic                  perm_wr_take_o,
    input  logic                  tb_wr_push_i,
    input  agt_row_t              tb_wr_row_i,
    input  agt_rot_t              tb_wr_rot_i,
    input  agt_vec_t              tb_wr_data_i,
    output logic                  tb_wr_space_o,
    input  logic                  tb_rd_push_i,
    input  agt_row_t              tb_rd_row_i,
    input  agt_rot_t              tb_rd_rot_i,
    output logic                  tb_rd_space_o,
    output logic                  tb_rd_rsp_valid_o,
    output agt_vec_t              tb_rd_rsp_data_o,
    output logic                  spad_fault_o
);

  localparam int unsigned QUEUE = 4;

  // Job j owns the j-th equal share of the rows, aligned to 64 rows
  localparam int unsigned SHARE = (AGT_CFG.bank_depth / AGT_CFG.job_slots) / 64 * 64;

  typedef struct packed {
    agt_row_t row;
    agt_rot_t rot;
    agt_vec_t data;
  } tb_write_t;

  typedef struct packed {
    agt_row_t row;
    agt_rot_t rot;
  } tb_read_t;

  // Reset from the host, held to the first clock edge
  logic rst_n;

  // One task queue per sequencer
  agt_task_t task_in;
  agt_task_t [SEQS-1:0] task_bus;
  logic [SEQS-1:0] task_valid;
  logic [SEQS-1:0] task_ready;

  always_comb begin
    task_in = '0;
    task_in.job = task_job_i;
    task_in.tag = task_tag_i;
    task_in.op = TASK_PERM;
    task_in.subop[SUBOP_EVAL] = task_eval_i;
    task_in.log_n = task_log_n_i;
    task_in.consts.q = task_q_i;
    task_in.src_row = task_src_i;
    task_in.dst_row = task_dst_i;
    task_in.galois = task_galois_i;
  end

  for (genvar s = 0; s < SEQS; s++) begin : g_seq
    logic [$clog2(QUEUE+1)-1:0] count;
    // Pushes follow the count, so the full flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    agt_fifo #(
        .T    (agt_task_t),
        .DEPTH(QUEUE)
    ) u_tasks (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (task_push_i && task_seq_i == JOB_W'(s)),
        .in_ready_o (in_ready),
        .in_i       (task_in),
        .out_valid_o(task_valid[s]),
        .out_ready_i(task_ready[s]),
        .out_o      (task_bus[s]),
        .count_o    (count)
    );

    assign task_space_o[s] = 32'(count) < QUEUE - 1;
  end

  assign task_valid_o = task_valid;
  assign task_ready_o = task_ready;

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
  // The ports carry the tag, job and error of a completion
  /* verilator lint_off UNUSEDSIGNAL */
  agt_done_t done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned j = 0; j < AGT_CFG.job_slots; j++) begin
      part[j].base  = agt_row_t'(j * SHARE);
      part[j].limit = agt_row_t'((j + 1) * SHARE);
    end
  end

  agt_perm_auto u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .task_valid_i  (task_valid),
      .task_ready_o  (task_ready),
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

  assign done_tag_o = done.tag;
  assign done_job_o = done.job;
  assign done_err_o = done.err;

  // Testbench port, fed through queues
  tb_write_t tb_write_in;
  tb_write_t tb_write;
  tb_read_t tb_read_in;
  tb_read_t tb_read;
  logic [$clog2(QUEUE+1)-1:0] tb_write_count;
  logic [$clog2(QUEUE+1)-1:0] tb_read_count;
  // Pushes follow the counts, so the full flags are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic tb_write_in_ready;
  logic tb_read_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tb_write_valid;
  logic tb_write_ready;
  logic tb_read_valid;
  logic tb_read_ready;
  agt_job_t tb_write_job;
  agt_job_t tb_read_job;

  assign tb_write_in.row  = tb_wr_row_i;
  assign tb_write_in.rot  = tb_wr_rot_i;
  assign tb_write_in.data = tb_wr_data_i;
  assign tb_read_in.row   = tb_rd_row_i;
  assign tb_read_in.rot   = tb_rd_rot_i;

  agt_fifo #(
      .T    (tb_write_t),
      .DEPTH(QUEUE)
  ) u_tb_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (tb_wr_push_i),
      .in_ready_o (tb_write_in_ready),
      .in_i       (tb_write_in),
      .out_valid_o(tb_write_valid),
      .out_ready_i(tb_write_ready),
      .out_o      (tb_write),
      .count_o    (tb_write_count)
  );

  agt_fifo #(
      .T    (tb_read_t),
      .DEPTH(QUEUE)
  ) u_tb_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (tb_rd_push_i),
      .in_ready_o (tb_read_in_ready),
      .in_i       (tb_read_in),
      .out_valid_o(tb_read_valid),
      .out_ready_i(tb_read_ready),
      .out_o      (tb_read),
      .count_o    (tb_read_count)
  );

  assign tb_wr_space_o = 32'(tb_write_count) < QUEUE - 1;
  assign tb_rd_space_o = 32'(tb_read_count) < QUEUE - 1;
  // The testbench port uses the job that owns the row
  assign tb_write_job = agt_job_t'(32'(tb_write.row) / SHARE);
  assign tb_read_job = agt_job_t'(32'(tb_read.row) / SHARE);

  assign perm_rd_take_o = unit_rd_ready;
  assign perm_wr_take_o = unit_wr_ready;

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
      .unit_rd_hold_i     (stall_rd_i),
      .unit_wr_hold_i     (stall_wr_i),
      .tb_wr_job_i        (tb_write_job),
      .tb_wr_valid_i      (tb_write_valid),
      .tb_wr_ready_o      (tb_write_ready),
      .tb_wr_row_i        (tb_write.row),
      .tb_wr_rot_i        (tb_write.rot),
      .tb_wr_data_i       (tb_write.data),
      .tb_rd_job_i        (tb_read_job),
      .tb_rd_valid_i      (tb_read_valid),
      .tb_rd_ready_o      (tb_read_ready),
      .tb_rd_row_i        (tb_read.row),
      .tb_rd_rot_i        (tb_read.rot),
      .tb_rd_rsp_valid_o  (tb_rd_rsp_valid_o),
      .tb_rd_rsp_data_o   (tb_rd_rsp_data_o),
      .spad_fault_o       (spad_fault_o)
  );

endmodule
