// Miter of agt_strm_pack against its copy agt_strm_pack_mutant
//
// Both copies share every input. The first step is in reset, and rst_ni is
// free after that. Besides the outputs, we compare every register of the two
// copies by hierarchical name, so k-induction closes and the proof covers
// reset values. The registers without a reset (gearbox buffer, row RAM and its
// read register) start equal in both copies, because a mutant of a reset
// value says nothing about them. The yield request is the one register that
// may differ. It is read only together with a full group count, so it is
// compared only where the group count is nonzero.
module agt_strm_pack_miter
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic         [          STREAMS-1:0] req_valid_i,
    input pack_req_t    [          STREAMS-1:0] req_i,
    input logic                                 srun_valid_i,
    input srun_t                                srun_i,
    input logic                                 srun_stop_i,
    input logic                                 srow_valid_i,
    input row_t                                 srow_i,
    input logic         [AGT_CFG.job_slots-1:0] job_abort_i,
    input logic                                 rd_req_ready_i,
    input logic                                 rd_rsp_valid_i,
    input agt_vrd_rsp_t                         rd_rsp_i,
    input logic         [            PORTS-1:0] pk_space_i
);

  typedef struct packed {
    logic [STREAMS-1:0] start;
    logic [STREAMS-1:0] commit;
    logic [STREAMS-1:0] finish;
    logic srun_start;
    logic srow_ready;
    logic s_commit;
    logic s_finish;
    logic rd_req_valid;
    agt_vrd_req_t rd_req;
    logic [PORTS-1:0] pk_wr_valid;
    logic [CIB_W-1:0] pk_wr_cib;
    chunk_t pk_wr_data;
    logic [PORTS-1:0] pk_commit_valid;
    wr_block_t pk_commit;
  } outputs_t;

  outputs_t out_orig;
  outputs_t out_mutant;

  agt_strm_pack u_orig (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .start_o          (out_orig.start),
      .commit_o         (out_orig.commit),
      .finish_o         (out_orig.finish),
      .srun_valid_i     (srun_valid_i),
      .srun_i           (srun_i),
      .srun_start_o     (out_orig.srun_start),
      .srun_stop_i      (srun_stop_i),
      .srow_valid_i     (srow_valid_i),
      .srow_i           (srow_i),
      .srow_ready_o     (out_orig.srow_ready),
      .s_commit_o       (out_orig.s_commit),
      .s_finish_o       (out_orig.s_finish),
      .job_abort_i      (job_abort_i),
      .rd_req_valid_o   (out_orig.rd_req_valid),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (out_orig.rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .pk_space_i       (pk_space_i),
      .pk_wr_valid_o    (out_orig.pk_wr_valid),
      .pk_wr_cib_o      (out_orig.pk_wr_cib),
      .pk_wr_data_o     (out_orig.pk_wr_data),
      .pk_commit_valid_o(out_orig.pk_commit_valid),
      .pk_commit_o      (out_orig.pk_commit)
  );

  agt_strm_pack_mutant u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .start_o          (out_mutant.start),
      .commit_o         (out_mutant.commit),
      .finish_o         (out_mutant.finish),
      .srun_valid_i     (srun_valid_i),
      .srun_i           (srun_i),
      .srun_start_o     (out_mutant.srun_start),
      .srun_stop_i      (srun_stop_i),
      .srow_valid_i     (srow_valid_i),
      .srow_i           (srow_i),
      .srow_ready_o     (out_mutant.srow_ready),
      .s_commit_o       (out_mutant.s_commit),
      .s_finish_o       (out_mutant.s_finish),
      .job_abort_i      (job_abort_i),
      .rd_req_valid_o   (out_mutant.rd_req_valid),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (out_mutant.rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .pk_space_i       (pk_space_i),
      .pk_wr_valid_o    (out_mutant.pk_wr_valid),
      .pk_wr_cib_o      (out_mutant.pk_wr_cib),
      .pk_wr_data_o     (out_mutant.pk_wr_data),
      .pk_commit_valid_o(out_mutant.pk_commit_valid),
      .pk_commit_o      (out_mutant.pk_commit)
  );

  // Registers with a reset
  logic reset_state_equal;

  assign reset_state_equal =
      (u_orig.state_q == u_mutant.state_q) &&
      (u_orig.pass_q == u_mutant.pass_q) &&
      (u_orig.sid_q == u_mutant.sid_q) &&
      (u_orig.stream_q == u_mutant.stream_q) &&
      (u_orig.job_q == u_mutant.job_q) &&
      (u_orig.src_row_q == u_mutant.src_row_q) &&
      (u_orig.rows_q == u_mutant.rows_q) &&
      (u_orig.rd_row_q == u_mutant.rd_row_q) &&
      (u_orig.chunks_q == u_mutant.chunks_q) &&
      (u_orig.chunk_q == u_mutant.chunk_q) &&
      (u_orig.blk_q == u_mutant.blk_q) &&
      (u_orig.outstanding_q == u_mutant.outstanding_q) &&
      (u_orig.park_q == u_mutant.park_q) &&
      (u_orig.park_job_q == u_mutant.park_job_q) &&
      (u_orig.park_sid_q == u_mutant.park_sid_q) &&
      (u_orig.park_blk_q == u_mutant.park_blk_q) &&
      (u_orig.park_chunk_q == u_mutant.park_chunk_q) &&
      (u_orig.park_chunks_q == u_mutant.park_chunks_q) &&
      (u_orig.group_rows_q == u_mutant.group_rows_q) &&
      (u_orig.rd_req_valid_o == u_mutant.rd_req_valid_o) &&
      (u_orig.rd_req_o == u_mutant.rd_req_o) &&
      (u_orig.u_arb.prio_q == u_mutant.u_arb.prio_q) &&
      (u_orig.u_row_buf.wr_ptr_q == u_mutant.u_row_buf.wr_ptr_q) &&
      (u_orig.u_row_buf.rd_ptr_q == u_mutant.u_row_buf.rd_ptr_q) &&
      (u_orig.u_row_buf.stored_q == u_mutant.u_row_buf.stored_q) &&
      (u_orig.u_row_buf.out_valid_o == u_mutant.u_row_buf.out_valid_o) &&
      (u_orig.u_gearbox.fill_q == u_mutant.u_gearbox.fill_q);

  // Registers without a reset
  logic data_state_equal;

  assign data_state_equal =
      (u_orig.u_row_buf.u_ram.mem == u_mutant.u_row_buf.u_ram.mem) &&
      (u_orig.u_row_buf.u_ram.rd_data_o == u_mutant.u_row_buf.u_ram.rd_data_o) &&
      (u_orig.u_gearbox.buf_q == u_mutant.u_gearbox.buf_q);

  // Yield request, read only with a full group
  logic yield_equal;

  assign yield_equal = (u_orig.yield_q == u_mutant.yield_q) || (u_orig.group_rows_q == '0);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (data_state_equal);
    end
  end

  assert property (@(posedge clk_i) out_orig == out_mutant);
  assert property (@(posedge clk_i) reset_state_equal);
  assert property (@(posedge clk_i) data_state_equal);
  assert property (@(posedge clk_i) yield_equal);

endmodule
