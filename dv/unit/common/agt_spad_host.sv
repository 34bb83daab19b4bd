// Scratchpad host of the unit testbenches
//
// The unit under test is scratchpad client 0 and the testbench port is client
// 1. Reset is held until the first clock edge, so no assertion sees the random
// state of time zero. The hold inputs delay the unit's own requests, but a
// request the scratchpad has seen stays until it is taken, as its ports
// require. The unit's ready outputs are high only in a handshake.
module agt_spad_host
  import agt_pkg::*;
#(
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output logic                              rst_no,
    input  agt_part_t [AGT_CFG.job_slots-1:0] part_i,
    input  logic                              unit_rd_valid_i,
    output logic                              unit_rd_ready_o,
    input  rd_req_t                           unit_rd_req_i,
    output logic                              unit_rd_rsp_valid_o,
    output rd_rsp_t                           unit_rd_rsp_o,
    input  logic                              unit_wr_valid_i,
    output logic                              unit_wr_ready_o,
    input  wr_req_t                           unit_wr_req_i,
    input  logic                              unit_rd_hold_i,
    input  logic                              unit_wr_hold_i,
    input  agt_job_t                          tb_wr_job_i,
    input  logic                              tb_wr_valid_i,
    output logic                              tb_wr_ready_o,
    input  agt_row_t                          tb_wr_row_i,
    input  agt_rot_t                          tb_wr_rot_i,
    input  agt_vec_t                          tb_wr_data_i,
    input  agt_job_t                          tb_rd_job_i,
    input  logic                              tb_rd_valid_i,
    output logic                              tb_rd_ready_o,
    input  agt_row_t                          tb_rd_row_i,
    input  agt_rot_t                          tb_rd_rot_i,
    output logic                              tb_rd_rsp_valid_o,
    output agt_vec_t                          tb_rd_rsp_data_o,
    output logic                              spad_fault_o
);

  // Reset held to the first edge
  logic started;

  initial started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;
  assign rst_no = rst_ni && started;

  // Scratchpad clients
  logic [1:0] rd_req_valid;
  logic [1:0] rd_req_ready;
  rd_req_t [1:0] rd_req;
  logic [1:0] rd_rsp_valid;
  rd_rsp_t rd_rsp;
  logic [1:0] wr_req_valid;
  logic [1:0] wr_req_ready;
  wr_req_t [1:0] wr_req;
  logic spad_fault_valid;
  // Tests see the fault flag alone, not its record or the ECC flags
  /* verilator lint_off UNUSEDSIGNAL */
  agt_spad_fault_t spad_fault;
  logic [$clog2(BANKS + 1)-1:0] ecc_corrected;
  logic [$clog2(BANKS + 1)-1:0] ecc_uncorrected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit port with holds
  logic rd_shown_q;
  logic wr_shown_q;

  always_ff @(posedge clk_i or negedge rst_no) begin
    if (!rst_no) begin
      rd_shown_q <= 1'b0;
      wr_shown_q <= 1'b0;
    end else begin
      rd_shown_q <= rd_req_valid[0] && !rd_req_ready[0];
      wr_shown_q <= wr_req_valid[0] && !wr_req_ready[0];
    end
  end

  assign rd_req_valid[0] = unit_rd_valid_i && (!unit_rd_hold_i || rd_shown_q);
  assign wr_req_valid[0] = unit_wr_valid_i && (!unit_wr_hold_i || wr_shown_q);
  assign rd_req[0] = unit_rd_req_i;
  assign wr_req[0] = unit_wr_req_i;
  assign unit_rd_ready_o = rd_req_ready[0] && rd_req_valid[0];
  assign unit_wr_ready_o = wr_req_ready[0] && wr_req_valid[0];
  assign unit_rd_rsp_valid_o = rd_rsp_valid[0];
  assign unit_rd_rsp_o = rd_rsp;

  // Testbench port, one row to every bank
  assign rd_req_valid[1] = tb_rd_valid_i;
  assign tb_rd_ready_o = rd_req_ready[1];
  assign rd_req[1].job = tb_rd_job_i;
  assign rd_req[1].addr = {BANKS{tb_rd_row_i}};
  assign rd_req[1].rot = tb_rd_rot_i;
  assign tb_rd_rsp_valid_o = rd_rsp_valid[1];
  assign tb_rd_rsp_data_o = rd_rsp.data;
  assign wr_req_valid[1] = tb_wr_valid_i;
  assign tb_wr_ready_o = wr_req_ready[1];
  assign wr_req[1].job = tb_wr_job_i;
  assign wr_req[1].addr = {BANKS{tb_wr_row_i}};
  assign wr_req[1].rot = tb_wr_rot_i;
  assign wr_req[1].data = tb_wr_data_i;
  assign spad_fault_o = spad_fault_valid;

  agt_spad #(
      .RD_CLIENTS(2),
      .WR_CLIENTS(2),
      .rd_req_t  (rd_req_t),
      .rd_rsp_t  (rd_rsp_t),
      .wr_req_t  (wr_req_t)
  ) u_spad (
      .clk_i            (clk_i),
      .rst_ni           (rst_no),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req),
      .rd_rsp_valid_o   (rd_rsp_valid),
      .rd_rsp_o         (rd_rsp),
      .wr_req_valid_i   (wr_req_valid),
      .wr_req_ready_o   (wr_req_ready),
      .wr_req_i         (wr_req),
      .part_i           (part_i),
      .fault_valid_o    (spad_fault_valid),
      .fault_o          (spad_fault),
      .busy_o           (),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_no) unit_rd_ready_o |-> unit_rd_valid_i)
  else $error("agt_spad_host read ready without a request");
  assert property (@(posedge clk_i) disable iff (!rst_no) unit_wr_ready_o |-> unit_wr_valid_i)
  else $error("agt_spad_host write ready without a request");
`endif

endmodule
