// Test harness for agt_strm with the structs split into plain signals
module agt_strm_tb
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [                  1:0]                 pf_mode_i,
    // AXI ports
    output logic [            PORTS-1:0]                 ar_valid,
    input  logic [            PORTS-1:0]                 ar_ready,
    output logic [            PORTS-1:0][  AXI_ID_W-1:0] ar_id,
    output logic [            PORTS-1:0][AXI_ADDR_W-1:0] ar_addr,
    output logic [            PORTS-1:0][           7:0] ar_len,
    output logic [            PORTS-1:0][           2:0] ar_size,
    output logic [            PORTS-1:0][           1:0] ar_burst,
    input  logic [            PORTS-1:0]                 r_valid,
    output logic [            PORTS-1:0]                 r_ready,
    input  logic [            PORTS-1:0][  AXI_ID_W-1:0] r_id,
    input  logic [            PORTS-1:0][AXI_DATA_W-1:0] r_data,
    input  logic [            PORTS-1:0][           1:0] r_resp,
    input  logic [            PORTS-1:0]                 r_last,
    output logic [            PORTS-1:0]                 aw_valid,
    input  logic [            PORTS-1:0]                 aw_ready,
    output logic [            PORTS-1:0][  AXI_ID_W-1:0] aw_id,
    output logic [            PORTS-1:0][AXI_ADDR_W-1:0] aw_addr,
    output logic [            PORTS-1:0][           7:0] aw_len,
    output logic [            PORTS-1:0][           2:0] aw_size,
    output logic [            PORTS-1:0][           1:0] aw_burst,
    output logic [            PORTS-1:0]                 w_valid,
    input  logic [            PORTS-1:0]                 w_ready,
    output logic [            PORTS-1:0][AXI_DATA_W-1:0] w_data,
    output logic [            PORTS-1:0][AXI_STRB_W-1:0] w_strb,
    output logic [            PORTS-1:0]                 w_last,
    input  logic [            PORTS-1:0]                 b_valid,
    output logic [            PORTS-1:0]                 b_ready,
    input  logic [            PORTS-1:0][  AXI_ID_W-1:0] b_id,
    input  logic [            PORTS-1:0][           1:0] b_resp,
    // Tasks
    input  logic [             SEQS-1:0]                 task_valid,
    output logic [             SEQS-1:0]                 task_ready,
    input  logic [             SEQS-1:0][           3:0] task_op,
    input  logic [             SEQS-1:0][     JOB_W-1:0] task_job,
    input  logic [             SEQS-1:0][     CTX_W-1:0] task_ctx,
    input  logic [             SEQS-1:0][   EPOCH_W-1:0] task_epoch,
    input  logic [             SEQS-1:0][     TAG_W-1:0] task_tag,
    input  logic [             SEQS-1:0][    LOGN_W-1:0] task_log_n,
    input  logic [             SEQS-1:0][     ROW_W-1:0] task_src_row,
    input  logic [             SEQS-1:0][     ROW_W-1:0] task_dst_row,
    input  logic [             SEQS-1:0][AXI_ADDR_W-1:0] task_mem_addr,
    input  logic [             SEQS-1:0][AXI_ADDR_W-1:0] task_oper_end,
    output logic                                         done_valid,
    input  logic                                         done_ready,
    output logic [            JOB_W-1:0]                 done_job,
    output logic [            TAG_W-1:0]                 done_tag,
    output logic                                         done_err,
    output logic [                  7:0]                 done_cause,
    output logic [       AXI_ADDR_W-1:0]                 done_err_addr,
    // Descriptor fetch and status write-back
    input  logic                                         dfetch_req_valid,
    output logic                                         dfetch_req_ready,
    input  logic [            CTX_W-1:0]                 dfetch_req_ctx,
    input  logic [       AXI_ADDR_W-1:0]                 dfetch_req_addr,
    output logic                                         dfetch_rsp_valid,
    input  logic                                         dfetch_rsp_ready,
    output logic [            CTX_W-1:0]                 dfetch_rsp_ctx,
    output logic [                511:0]                 dfetch_rsp_desc,
    output logic                                         dfetch_rsp_err,
    input  logic                                         swb_req_valid,
    output logic                                         swb_req_ready,
    input  logic [            CTX_W-1:0]                 swb_req_ctx,
    input  logic [       AXI_ADDR_W-1:0]                 swb_req_addr,
    input  logic [                 63:0]                 swb_req_status,
    output logic                                         swb_rsp_valid,
    input  logic                                         swb_rsp_ready,
    output logic [            CTX_W-1:0]                 swb_rsp_ctx,
    output logic                                         swb_rsp_err,
    // Job lifecycle
    input  logic [AGT_CFG.job_slots-1:0]                 job_abort,
    input  logic                                         job_end_valid,
    input  logic [            JOB_W-1:0]                 job_end,
    // Scratchpad
    output logic                                         rd_req_valid,
    input  logic                                         rd_req_ready,
    output logic [            JOB_W-1:0]                 rd_req_job,
    output logic [            ROW_W-1:0]                 rd_req_row,
    output logic                                         rd_req_uniform,
    output logic [       BANK_IDX_W-1:0]                 rd_req_rot,
    input  logic                                         rd_rsp_valid,
    input  logic [         ROW_BITS-1:0]                 rd_rsp_data,
    output logic                                         wr_req_valid,
    input  logic                                         wr_req_ready,
    output logic [            JOB_W-1:0]                 wr_req_job,
    output logic [            ROW_W-1:0]                 wr_req_row,
    output logic                                         wr_req_uniform,
    output logic [       BANK_IDX_W-1:0]                 wr_req_rot,
    output logic [         ROW_BITS-1:0]                 wr_req_data,
    // Pass streams
    input  logic                                         sopen_valid,
    output logic                                         sopen_ready,
    input  logic [            JOB_W-1:0]                 sopen_job,
    input  logic [            SID_W-1:0]                 sopen_sid,
    input  logic                                         sopen_write,
    input  logic [       AXI_ADDR_W-1:0]                 sopen_addr,
    input  logic [  STREAM_BLOCKS_W-1:0]                 sopen_blocks,
    input  logic [            CTX_W-1:0]                 sopen_ctx,
    input  logic [          EPOCH_W-1:0]                 sopen_epoch,
    input  logic [     STREAM_CAP_W-1:0]                 sopen_cap,
    input  logic                                         wvec_valid,
    output logic                                         wvec_ready,
    input  logic [            JOB_W-1:0]                 wvec_job,
    input  logic [            SID_W-1:0]                 wvec_sid,
    input  logic [         VEC_BITS-1:0]                 wvec_data,
    input  logic                                         wvec_last,
    input  logic                                         wvec_err,
    output logic                                         send_valid,
    output logic [            JOB_W-1:0]                 send_job,
    output logic [            SID_W-1:0]                 send_sid,
    output logic                                         send_err,
    output logic [       AXI_ADDR_W-1:0]                 send_err_addr,
    input  logic [       PULL_PORTS-1:0]                 pull_valid,
    input  logic [       PULL_PORTS-1:0][     JOB_W-1:0] pull_job,
    input  logic [       PULL_PORTS-1:0][     SID_W-1:0] pull_sid,
    output logic [       PULL_PORTS-1:0]                 rvec_valid,
    output logic [       PULL_PORTS-1:0][     JOB_W-1:0] rvec_job,
    output logic [       PULL_PORTS-1:0][     SID_W-1:0] rvec_sid,
    output logic [       PULL_PORTS-1:0][  VEC_BITS-1:0] rvec_data,
    output logic [       PULL_PORTS-1:0]                 rvec_last,
    output logic [       PULL_PORTS-1:0]                 rvec_err,
    input  logic                                         discard_valid,
    output logic                                         discard_ready,
    input  logic [            JOB_W-1:0]                 discard_job,
    input  logic [     PASS_STREAMS-1:0]                 discard_sids,
    output logic [AGT_CFG.job_slots-1:0]                 load_busy,
    output logic [AGT_CFG.job_slots-1:0]                 read_busy,
    // Slots claimed by pass read streams, summed over the ports, and the most
    // blocks one read stream holds on one port
    output logic [                 15:0]                 read_claimed,
    output logic [                 15:0]                 read_held_max,
    // Slots and write entries in use, summed over the ports
    output logic [                 15:0]                 slots_busy,
    output logic [                 15:0]                 writes_busy,
    // Prefetch bursts issued and prefetched slots claimed this cycle, per port
    output logic [            PORTS-1:0]                 pf_issue,
    output logic [            PORTS-1:0]                 pf_claim,
    output logic [            PORTS-1:0]                 evict,
    // Claimed slots, the most on one port and per stream over all ports
    output logic [                 15:0]                 claimed_max,
    output logic [          STREAMS-1:0][          15:0] stream_claimed,
    // Misses reported to the prefetcher, and unclaimed prefetches in flight
    output logic [            PORTS-1:0]                 miss_valid,
    output logic [            PORTS-1:0][     BLK_W-1:0] miss_blk,
    output logic [            PORTS-1:0][          15:0] pf_in_flight,
    // Streams that have sent every block request of their task
    output logic [          STREAMS-1:0]                 requests_sent
);

  // Hold the unit in reset until the test has driven rst_ni low once, so the
  // random state of time zero never meets the assertions. The harness has no
  // reset of its own, so this one flop relies on its initial value.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic dut_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end
  assign dut_rst_n = rst_ni && armed;

  agt_axi_req_t [PORTS-1:0] axi_req;
  agt_axi_rsp_t [PORTS-1:0] axi_rsp;
  agt_task_t [SEQS-1:0] tasks;
  agt_done_t done;
  agt_dfetch_req_t dfetch_req;
  agt_dfetch_rsp_t dfetch_rsp;
  agt_swb_req_t swb_req;
  agt_swb_rsp_t swb_rsp;
  agt_vrd_req_t rd_req;
  agt_vrd_rsp_t rd_rsp;
  agt_vwr_req_t wr_req;
  agt_stream_open_t stream_open;
  agt_stream_t wvec;
  agt_stream_end_t stream_end;
  agt_stream_pull_t [PULL_PORTS-1:0] pulls;
  agt_stream_t [PULL_PORTS-1:0] rvecs;

  assign stream_open = '{
          job: sopen_job,
          ctx: sopen_ctx,
          epoch: sopen_epoch,
          sid: sopen_sid,
          write: sopen_write,
          addr: sopen_addr,
          blocks: sopen_blocks,
          cap: sopen_cap
      };
  assign wvec = '{
          job: wvec_job,
          sid: wvec_sid,
          data: wvec_data,
          last: wvec_last,
          err: wvec_err
      };
  assign send_job = stream_end.job;
  assign send_sid = stream_end.sid;
  assign send_err = stream_end.err;
  assign send_err_addr = stream_end.err_addr;

  for (genvar q = 0; q < PULL_PORTS; q++) begin : g_pull
    assign pulls[q] = '{job: pull_job[q], sid: pull_sid[q]};
    assign rvec_job[q] = rvecs[q].job;
    assign rvec_sid[q] = rvecs[q].sid;
    assign rvec_data[q] = rvecs[q].data;
    assign rvec_last[q] = rvecs[q].last;
    assign rvec_err[q] = rvecs[q].err;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign ar_valid[p] = axi_req[p].ar_valid;
    assign ar_id[p] = axi_req[p].ar.id;
    assign ar_addr[p] = axi_req[p].ar.addr;
    assign ar_len[p] = axi_req[p].ar.len;
    assign ar_size[p] = axi_req[p].ar.size;
    assign ar_burst[p] = axi_req[p].ar.burst;
    assign r_ready[p] = axi_req[p].r_ready;
    assign aw_valid[p] = axi_req[p].aw_valid;
    assign aw_id[p] = axi_req[p].aw.id;
    assign aw_addr[p] = axi_req[p].aw.addr;
    assign aw_len[p] = axi_req[p].aw.len;
    assign aw_size[p] = axi_req[p].aw.size;
    assign aw_burst[p] = axi_req[p].aw.burst;
    assign w_valid[p] = axi_req[p].w_valid;
    assign w_data[p] = axi_req[p].w.data;
    assign w_strb[p] = axi_req[p].w.strb;
    assign w_last[p] = axi_req[p].w.last;
    assign b_ready[p] = axi_req[p].b_ready;

    always_comb begin
      axi_rsp[p] = '0;
      axi_rsp[p].ar_ready = ar_ready[p];
      axi_rsp[p].r_valid = r_valid[p];
      axi_rsp[p].r.id = r_id[p];
      axi_rsp[p].r.data = r_data[p];
      axi_rsp[p].r.resp = r_resp[p];
      axi_rsp[p].r.last = r_last[p];
      axi_rsp[p].aw_ready = aw_ready[p];
      axi_rsp[p].w_ready = w_ready[p];
      axi_rsp[p].b_valid = b_valid[p];
      axi_rsp[p].b.id = b_id[p];
      axi_rsp[p].b.resp = b_resp[p];
    end
  end

  for (genvar s = 0; s < SEQS; s++) begin : g_task
    always_comb begin
      tasks[s] = '0;
      tasks[s].op = agt_task_op_e'(task_op[s]);
      tasks[s].job = task_job[s];
      tasks[s].ctx = task_ctx[s];
      tasks[s].epoch = task_epoch[s];
      tasks[s].tag = task_tag[s];
      tasks[s].log_n = task_log_n[s];
      tasks[s].src_row = task_src_row[s];
      tasks[s].dst_row = task_dst_row[s];
      tasks[s].mem_addr = task_mem_addr[s];
      tasks[s].oper_end = task_oper_end[s];
    end
  end

  assign done_job = done.job;
  assign done_tag = done.tag;
  assign done_err = done.err;
  assign done_cause = done.cause;
  assign done_err_addr = done.err_addr;

  assign dfetch_req = '{ctx: dfetch_req_ctx, addr: dfetch_req_addr};
  assign dfetch_rsp_ctx = dfetch_rsp.ctx;
  assign dfetch_rsp_desc = dfetch_rsp.desc;
  assign dfetch_rsp_err = dfetch_rsp.err;
  assign swb_req = '{ctx: swb_req_ctx, addr: swb_req_addr, status: swb_req_status};
  assign swb_rsp_ctx = swb_rsp.ctx;
  assign swb_rsp_err = swb_rsp.err;

  // Scratchpad requests carry one address per bank, the tests expect one row
  always_comb begin
    rd_req_uniform = 1'b1;
    wr_req_uniform = 1'b1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      rd_req_uniform &= (rd_req.addr[b] == rd_req.addr[0]);
      wr_req_uniform &= (wr_req.addr[b] == wr_req.addr[0]);
    end
  end
  assign rd_req_job = rd_req.job;
  assign rd_req_row = rd_req.addr[0];
  assign rd_req_rot = rd_req.rot;
  assign rd_rsp = '{data: rd_rsp_data, err: 1'b0};
  assign wr_req_job = wr_req.job;
  assign wr_req_row = wr_req.addr[0];
  assign wr_req_rot = wr_req.rot;
  assign wr_req_data = wr_req.data;

  agt_strm u_dut (
      .clk_i             (clk_i),
      .rst_ni            (dut_rst_n),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .pf_mode_i         (agt_pf_mode_e'(pf_mode_i)),
      .task_valid_i      (task_valid),
      .task_ready_o      (task_ready),
      .task_i            (tasks),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .done_o            (done),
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
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .open_valid_i      (sopen_valid),
      .open_ready_o      (sopen_ready),
      .open_i            (stream_open),
      .wr_vec_valid_i    (wvec_valid),
      .wr_vec_ready_o    (wvec_ready),
      .wr_vec_i          (wvec),
      .stream_end_valid_o(send_valid),
      .stream_end_o      (stream_end),
      .pull_valid_i      (pull_valid),
      .pull_i            (pulls),
      .vector_valid_o    (rvec_valid),
      .vector_o          (rvecs),
      .discard_valid_i   (discard_valid),
      .discard_ready_o   (discard_ready),
      .discard_i         ('{job: discard_job, sids: discard_sids}),
      .load_busy_o       (load_busy),
      .read_busy_o       (read_busy)
  );

  // Occupancy seen from outside, for the leak checks
  logic [PORTS-1:0][15:0] port_slots;
  logic [PORTS-1:0][15:0] port_writes;
  logic [PORTS-1:0][15:0] port_claimed;
  logic [PORTS-1:0][15:0] port_read_claimed;
  logic [PORTS-1:0][STREAMS-1:0][15:0] port_stream_claimed;

  for (genvar p = 0; p < PORTS; p++) begin : g_count
    assign port_slots[p] = 16'($countones(u_dut.g_port[p].u_rd.alloc_q));
    assign port_writes[p] = 16'($countones(u_dut.g_port[p].u_wr.wt_valid_q));
    assign pf_issue[p] = u_dut.pf_issue_evt[p];
    assign pf_claim[p] = u_dut.pf_claim_evt[p];
    assign evict[p] = u_dut.g_port[p].u_rd.al_alloc_go &&
        u_dut.g_port[p].u_rd.alloc_q[u_dut.g_port[p].u_rd.al_slot_q];
    assign miss_valid[p] = u_dut.g_port[p].u_rd.miss_valid_o;
    assign miss_blk[p] = u_dut.g_port[p].u_rd.miss_o.blk;
    assign port_claimed[p] = 16'($countones(
        u_dut.g_port[p].u_rd.alloc_q & u_dut.g_port[p].u_rd.claimed_q
    ));
    assign pf_in_flight[p] = 16'($countones(
        u_dut.g_port[p].u_rd.alloc_q & ~u_dut.g_port[p].u_rd.claimed_q &
        ~u_dut.g_port[p].u_rd.landed_q & ~u_dut.g_port[p].u_rd.dropping_q
    ));

    always_comb begin
      port_read_claimed[p] = '0;
      for (int unsigned i = 0; i < RSLOTS; i++) begin
        if (u_dut.g_port[p].u_rd.alloc_q[i] && u_dut.g_port[p].u_rd.claimed_q[i] &&
            32'(u_dut.g_port[p].u_rd.owner_q[i]) >= STREAMS) begin
          port_read_claimed[p] += 16'd1;
        end
      end
    end

    always_comb begin
      port_stream_claimed[p] = '0;
      for (int unsigned i = 0; i < RSLOTS; i++) begin
        if (u_dut.g_port[p].u_rd.alloc_q[i] && u_dut.g_port[p].u_rd.claimed_q[i] &&
            32'(u_dut.g_port[p].u_rd.owner_q[i]) < STREAMS) begin
          port_stream_claimed[p][stream_t'(u_dut.g_port[p].u_rd.owner_q[i])] += 16'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_probe
    assign requests_sent[s] = u_dut.g_stream[s].u_load.state_q == 3'd1 &&
        u_dut.g_stream[s].u_load.rq_left_q == '0 && !u_dut.g_stream[s].u_load.nxt_valid_q;
  end

  always_comb begin
    claimed_max = '0;
    stream_claimed = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (port_claimed[p] > claimed_max) begin
        claimed_max = port_claimed[p];
      end
      for (int unsigned s = 0; s < STREAMS; s++) begin
        stream_claimed[s] += port_stream_claimed[p][s];
      end
    end
  end

  logic [RSTREAMS-1:0][PORTS-1:0][15:0] engine_held;

  for (genvar e = 0; e < RSTREAMS; e++) begin : g_engine_probe
    for (genvar p = 0; p < PORTS; p++) begin : g_port_probe
      assign engine_held[e][p] = 16'(u_dut.u_rpool.g_engine[e].u_engine.held_q[p]);
    end
  end

  always_comb begin
    read_claimed  = '0;
    read_held_max = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      read_claimed += port_read_claimed[p];
    end
    for (int unsigned e = 0; e < RSTREAMS; e++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (engine_held[e][p] > read_held_max) begin
          read_held_max = engine_held[e][p];
        end
      end
    end
  end

  always_comb begin
    slots_busy  = '0;
    writes_busy = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      slots_busy += port_slots[p];
      writes_busy += port_writes[p];
    end
  end

endmodule
