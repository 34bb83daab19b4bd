// Memory streaming unit
//
// Every sequencer has a load stream and a store stream. Load streams request
// their blocks from the read engines of the ports, which land them in tagged
// slots, and the unpacker turns landed blocks into scratchpad rows. Store
// streams go through the packer into the write engines. Descriptor fetches and
// status write-backs use the same ports without touching the landing slots.
// Pass write streams take ALU result vectors and share the packer with the
// store streams.
module agt_strm
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type axi_req_t = agt_axi_req_t,
    parameter type axi_rsp_t = agt_axi_rsp_t,
    parameter type task_t = agt_task_t,
    parameter type done_t = agt_done_t,
    parameter type dfetch_req_t = agt_dfetch_req_t,
    parameter type dfetch_rsp_t = agt_dfetch_rsp_t,
    parameter type swb_req_t = agt_swb_req_t,
    parameter type swb_rsp_t = agt_swb_rsp_t,
    parameter type vrd_req_t = agt_vrd_req_t,
    parameter type vrd_rsp_t = agt_vrd_rsp_t,
    parameter type vwr_req_t = agt_vwr_req_t,
    parameter type open_t = agt_stream_open_t,
    parameter type vec_t = agt_stream_t,
    parameter type end_t = agt_stream_end_t,
    parameter type pull_t = agt_stream_pull_t,
    parameter type discard_t = agt_stream_discard_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Memory
    output axi_req_t     [AGT_CFG.axi_ports-1:0] axi_req_o,
    input  axi_rsp_t     [AGT_CFG.axi_ports-1:0] axi_rsp_i,
    input  agt_pf_mode_e                         pf_mode_i,
    // Tasks
    input  logic         [             SEQS-1:0] task_valid_i,
    output logic         [             SEQS-1:0] task_ready_o,
    input  task_t        [             SEQS-1:0] task_i,
    output logic                                 done_valid_o,
    input  logic                                 done_ready_i,
    output done_t                                done_o,
    // Descriptor fetch and status write-back
    input  logic                                 dfetch_req_valid_i,
    output logic                                 dfetch_req_ready_o,
    input  dfetch_req_t                          dfetch_req_i,
    output logic                                 dfetch_rsp_valid_o,
    input  logic                                 dfetch_rsp_ready_i,
    output dfetch_rsp_t                          dfetch_rsp_o,
    input  logic                                 swb_req_valid_i,
    output logic                                 swb_req_ready_o,
    input  swb_req_t                             swb_req_i,
    output logic                                 swb_rsp_valid_o,
    input  logic                                 swb_rsp_ready_i,
    output swb_rsp_t                             swb_rsp_o,
    // Job lifecycle
    input  logic         [AGT_CFG.job_slots-1:0] job_abort_i,
    input  logic                                 job_end_valid_i,
    input  agt_job_t                             job_end_i,
    // Scratchpad
    output logic                                 rd_req_valid_o,
    input  logic                                 rd_req_ready_i,
    output vrd_req_t                             rd_req_o,
    input  logic                                 rd_rsp_valid_i,
    input  vrd_rsp_t                             rd_rsp_i,
    output logic                                 wr_req_valid_o,
    input  logic                                 wr_req_ready_i,
    output vwr_req_t                             wr_req_o,
    // Pass streams
    input  logic                                 open_valid_i,
    output logic                                 open_ready_o,
    input  open_t                                open_i,
    input  logic                                 wr_vec_valid_i,
    output logic                                 wr_vec_ready_o,
    input  vec_t                                 wr_vec_i,
    output logic                                 stream_end_valid_o,
    output end_t                                 stream_end_o,
    input  logic         [       PULL_PORTS-1:0] pull_valid_i,
    input  pull_t        [       PULL_PORTS-1:0] pull_i,
    output logic         [       PULL_PORTS-1:0] vector_valid_o,
    output vec_t         [       PULL_PORTS-1:0] vector_o,
    input  logic                                 discard_valid_i,
    output logic                                 discard_ready_o,
    input  discard_t                             discard_i,
    output logic         [AGT_CFG.job_slots-1:0] load_busy_o,
    output logic         [AGT_CFG.job_slots-1:0] read_busy_o
);

  // AXI channels per port
  logic [PORTS-1:0] ar_valid;
  logic [PORTS-1:0] ar_ready;
  agt_axi_ax_t [PORTS-1:0] ar;
  logic [PORTS-1:0] r_slot_valid;
  logic [PORTS-1:0] r_df_valid;
  agt_axi_r_t [PORTS-1:0] r;
  logic [PORTS-1:0] aw_valid;
  logic [PORTS-1:0] aw_ready;
  agt_axi_ax_t [PORTS-1:0] aw;
  logic [PORTS-1:0] w_valid;
  logic [PORTS-1:0] w_ready;
  agt_axi_w_t [PORTS-1:0] w;
  logic [PORTS-1:0] b_valid;
  agt_axi_b_t [PORTS-1:0] b;

  for (genvar p = 0; p < PORTS; p++) begin : g_axi
    always_comb begin
      axi_req_o[p] = '0;
      axi_req_o[p].ar = ar[p];
      axi_req_o[p].ar_valid = ar_valid[p];
      axi_req_o[p].r_ready = 1'b1;
      axi_req_o[p].aw = aw[p];
      axi_req_o[p].aw_valid = aw_valid[p];
      axi_req_o[p].w = w[p];
      axi_req_o[p].w_valid = w_valid[p];
      axi_req_o[p].b_ready = 1'b1;
    end
    assign ar_ready[p] = axi_rsp_i[p].ar_ready;
    assign r[p] = axi_rsp_i[p].r;
    assign r_slot_valid[p] = axi_rsp_i[p].r_valid && (32'(axi_rsp_i[p].r.id) < RSLOTS);
    assign r_df_valid[p] = axi_rsp_i[p].r_valid && (32'(axi_rsp_i[p].r.id) >= RSLOTS);
    assign aw_ready[p] = axi_rsp_i[p].aw_ready;
    assign w_ready[p] = axi_rsp_i[p].w_ready;
    assign b_valid[p] = axi_rsp_i[p].b_valid;
    assign b[p] = axi_rsp_i[p].b;
  end

  // Load streams
  logic [STREAMS-1:0] load_ready;
  logic [STREAMS-1:0] load_want;
  logic [STREAMS-1:0][PORTS-1:0] load_over;
  logic [STREAMS-1:0] boost;
  logic [STREAMS-1:0] load_active;
  logic [STREAMS-1:0] load_over_narrow;
  logic [STREAMS-1:0] load_admit;
  logic [STREAMS-1:0] load_narrow;
  logic [RSTREAMS-1:0][STREAM_CAP_W-1:0] read_cap;
  logic [AGT_CFG.job_slots-1:0] read_job_open;
  logic read_open_valid;
  logic read_open_fire;
  logic write_open_valid;
  logic read_open_room;
  logic [STREAMS-1:0] load_start;
  logic [STREAMS-1:0] load_done_valid;
  logic [STREAMS-1:0] load_done_ready;
  agt_done_t [STREAMS-1:0] load_done;
  logic [STREAMS-1:0][PORTS-1:0] dm_valid;
  logic [PORTS-1:0][REQS-1:0] dm_valid_port;
  logic [PORTS-1:0][REQS-1:0] dm_ready_port;
  logic [STREAMS-1:0][PORTS-1:0] dm_ready;
  rd_req_t [REQS-1:0] dm_req;
  logic [PORTS-1:0][REQS-1:0] dm_slot_valid_port;
  logic [STREAMS-1:0][PORTS-1:0] dm_slot_valid;
  rslot_t [PORTS-1:0] dm_slot;
  logic [PORTS-1:0][CAP_W-1:0] dm_entry;
  logic [PORTS-1:0][RSLOTS-1:0] landed;
  logic [PORTS-1:0][RSLOTS-1:0] slot_err;
  logic [PORTS-1:0][REQS-1:0] busy_port;
  logic [STREAMS-1:0][PORTS-1:0] busy;
  logic [STREAMS-1:0] sweep;
  logic [REQS-1:0] sweep_all;
  logic [REQS-1:0] dm_first;
  logic [REQS-1:0] dm_second;
  logic [PORTS-1:0][AGT_CFG.job_slots-1:0] job_busy_port;
  logic [AGT_CFG.job_slots-1:0] job_busy;
  logic [STREAMS-1:0] win_valid;
  win_t [STREAMS-1:0] win;
  logic [STREAMS-1:0] win_accept;
  logic [STREAMS-1:0] consumed;
  logic [STREAMS-1:0] written;

  // Store streams
  logic [STREAMS-1:0] store_idle;
  logic [STREAMS-1:0] store_start;
  logic [STREAMS-1:0] store_done_valid;
  logic [STREAMS-1:0] store_done_ready;
  agt_done_t [STREAMS-1:0] store_done;
  logic [STREAMS-1:0] pack_valid;
  pack_req_t [STREAMS-1:0] pack_task;
  logic [STREAMS-1:0] pack_start;
  logic [STREAMS-1:0] pack_commit;
  logic [STREAMS-1:0] pack_finish;
  logic [STREAMS-1:0][PORTS-1:0] store_b_valid;
  logic [STREAMS-1:0][PORTS-1:0] store_skip_valid;

  // Port side of the read engines
  logic [PORTS-1:0] miss_valid;
  miss_t [PORTS-1:0] miss;
  logic [PORTS-1:0] pf_valid;
  logic [PORTS-1:0] pf_ready;
  pf_req_t [PORTS-1:0] pf;
  blk_t [PORTS-1:0][1:0] raw_blk;
  logic [PORTS-1:0][1:0] raw_hit;
  logic [PORTS-1:0] df_ar_valid;
  logic [PORTS-1:0] df_ar_ready;
  agt_axi_ax_t df_ar;
  logic [PORTS-1:0] wdrop_valid;
  blk_t [PORTS-1:0] wdrop_blk;
  logic [PORTS-1:0] up_en;
  rslot_t up_slot;
  logic [CIB_W-1:0] up_cib;
  logic [PORTS-1:0] up_free;
  rslot_t up_free_slot;
  logic [PORTS-1:0] up_block;
  logic [PORTS-1:0] up_hold;
  logic [PORTS-1:0] ur_en;
  rslot_t [PORTS-1:0] ur_slot;
  logic [PORTS-1:0][CIB_W-1:0] ur_cib;
  chunk_t [PORTS-1:0] ur_data;
  logic [PORTS-1:0] free_valid;
  rslot_t [PORTS-1:0] free_slot;

  // Pass read streams
  logic [RSTREAMS-1:0][PORTS-1:0] rs_dm_valid;
  logic [RSTREAMS-1:0][PORTS-1:0] rs_dm_ready;
  logic [RSTREAMS-1:0][PORTS-1:0] rs_dm_slot_valid;
  logic [RSTREAMS-1:0][PORTS-1:0] rs_busy;
  logic [RSTREAMS-1:0] rs_sweep;
  logic read_open_ready;
  logic write_open_ready;
  logic read_end_valid;
  logic read_end_ready;
  end_t read_end;
  logic write_end_valid;
  end_t write_end;

  // Port side of the write engines
  logic [PORTS-1:0] pk_space;
  logic [PORTS-1:0] pk_wr_valid;
  logic [CIB_W-1:0] pk_wr_cib;
  chunk_t pk_wr_data;
  logic [PORTS-1:0] pk_commit_valid;
  wr_block_t pk_commit;
  logic [PORTS-1:0] swb_beat_valid;
  logic [PORTS-1:0] swb_beat_ready;
  swb_beat_t swb_beat;
  logic [PORTS-1:0] wb_valid;
  writer_t [PORTS-1:0] wb_writer;
  agt_job_t [PORTS-1:0] wb_job;
  logic [PORTS-1:0] wb_err;
  blk_t [PORTS-1:0] wb_blk;
  logic [PORTS-1:0] skip_valid;
  writer_t [PORTS-1:0] skip_writer;
  agt_job_t [PORTS-1:0] skip_job;
  logic [PORTS-1:0] swb_done_valid;
  logic [PORTS-1:0] swb_done_err;

  // Pass write streams into the packer
  logic srun_valid;
  srun_t srun;
  logic srun_start;
  logic srun_stop;
  logic srow_valid;
  row_t srow;
  logic srow_ready;
  logic s_commit;
  logic s_finish;

  agt_ctx_t [AGT_CFG.job_slots-1:0] job_ctx;

  // Prefetch events per port, a prefetch burst issued, a prefetched slot
  // claimed by a demand request and a miss dropped at a full miss queue, and
  // the degree of a table hit. Only testbenches read them.
  logic [PORTS-1:0] pf_issue_evt;
  logic [PORTS-1:0] pf_claim_evt;
  logic [PORTS-1:0] pf_drop_evt;
  degree_t pf_hit_degree;
  logic unused_pf_evt;

  assign unused_pf_evt = ^{pf_issue_evt, pf_claim_evt, pf_drop_evt, pf_hit_degree};

  // Transposes between stream-major and port-major signals
  for (genvar s = 0; s < STREAMS; s++) begin : g_transpose_stream
    for (genvar p = 0; p < PORTS; p++) begin : g_transpose_port
      assign dm_valid_port[p][s] = dm_valid[s][p];
      assign dm_ready[s][p] = dm_ready_port[p][s];
      assign dm_slot_valid[s][p] = dm_slot_valid_port[p][s];
      assign busy[s][p] = busy_port[p][s];
      assign store_b_valid[s][p] = wb_valid[p] && !wb_writer[p].pass &&
          wb_writer[p].stream == stream_t'(s);
      assign store_skip_valid[s][p] = skip_valid[p] && !skip_writer[p].pass &&
          skip_writer[p].stream == stream_t'(s);
    end
  end

  for (genvar e = 0; e < RSTREAMS; e++) begin : g_transpose_read
    for (genvar p = 0; p < PORTS; p++) begin : g_transpose_port
      assign dm_valid_port[p][STREAMS+e] = rs_dm_valid[e][p];
      assign rs_dm_ready[e][p] = dm_ready_port[p][STREAMS+e];
      assign rs_dm_slot_valid[e][p] = dm_slot_valid_port[p][STREAMS+e];
      assign rs_busy[e][p] = busy_port[p][STREAMS+e];
    end
  end

  assign sweep_all = {rs_sweep, sweep};

  // Demand classes on the read ports. A KEYSWITCH job slot's own limb loads
  // go first where the build says so, pass streams next, other loads last.
  if (AGT_CFG.loads_before_passes != 0) begin : g_loads_first
    assign dm_first  = {{RSTREAMS{1'b0}}, load_narrow};
    assign dm_second = {{RSTREAMS{1'b1}}, {STREAMS{1'b0}}};
  end else begin : g_passes_first
    assign dm_first  = {{RSTREAMS{1'b1}}, {STREAMS{1'b0}}};
    assign dm_second = '0;
  end

  agt_strm_ctrl #(
      .task_t(task_t),
      .done_t(done_t)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .task_valid_i      (task_valid_i),
      .task_ready_o      (task_ready_o),
      .task_i            (task_i),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_o            (done_o),
      .load_ready_i      (load_ready),
      .load_start_o      (load_start),
      .load_done_valid_i (load_done_valid),
      .load_done_ready_o (load_done_ready),
      .load_done_i       (load_done),
      .store_idle_i      (store_idle),
      .store_start_o     (store_start),
      .store_done_valid_i(store_done_valid),
      .store_done_ready_o(store_done_ready),
      .store_done_i      (store_done),
      .job_ctx_o         (job_ctx)
  );

  always_comb begin
    job_busy = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      job_busy |= job_busy_port[p];
    end
  end

  // Slot budget and boost

  assign read_open_valid  = open_valid_i && !open_i.write;
  assign write_open_valid = open_valid_i && open_i.write;
  assign read_open_fire   = read_open_valid && read_open_ready;

  agt_strm_share u_share (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (load_want),
      .active_i     (load_active),
      .over_i       (load_over),
      .over_narrow_i(load_over_narrow),
      .done_fire_i  (load_done_valid & load_done_ready),
      .boost_o      (boost),
      .admit_o      (load_admit),
      .narrow_o     (load_narrow),
      .cap_i        (read_cap),
      .job_open_i   (read_job_open),
      .open_valid_i (read_open_valid),
      .open_job_i   (open_i.job),
      .open_cap_i   (open_i.cap),
      .open_fire_i  (read_open_fire),
      .open_room_o  (read_open_room)
  );

  for (genvar s = 0; s < AGT_CFG.job_slots; s++) begin : g_load_busy
    assign load_busy_o[s] = load_active[s];
  end

  // Slots of each job from allocation until they are freed, queued ARs
  // included. An aborted job's sequencer waits on this for the last beat of
  // every burst of the job.
  assign read_busy_o = job_busy;

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    agt_strm_load u_load (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (load_start[s]),
        .task_i         (task_i[s]),
        .ready_o        (load_ready[s]),
        .job_abort_i    (job_abort_i),
        .done_valid_o   (load_done_valid[s]),
        .done_ready_i   (load_done_ready[s]),
        .done_o         (load_done[s]),
        .boost_i        (boost[s]),
        .admit_i        (load_admit[s]),
        .narrow_i       (load_narrow[s]),
        .want_o         (load_want[s]),
        .active_o       (load_active[s]),
        .over_o         (load_over[s]),
        .over_narrow_o  (load_over_narrow[s]),
        .dm_valid_o     (dm_valid[s]),
        .dm_ready_i     (dm_ready[s]),
        .dm_req_o       (dm_req[s]),
        .dm_slot_valid_i(dm_slot_valid[s]),
        .dm_slot_i      (dm_slot),
        .dm_entry_i     (dm_entry),
        .landed_i       (landed),
        .err_i          (slot_err),
        .busy_i         (busy[s]),
        .job_busy_i     (job_busy),
        .sweep_o        (sweep[s]),
        .win_valid_o    (win_valid[s]),
        .win_o          (win[s]),
        .accept_i       (win_accept[s]),
        .consumed_i     (consumed[s]),
        .written_i      (written[s])
    );

    agt_strm_store u_store (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (store_start[s]),
        .task_i       (task_i[s]),
        .idle_o       (store_idle[s]),
        .job_abort_i  (job_abort_i),
        .done_valid_o (store_done_valid[s]),
        .done_ready_i (store_done_ready[s]),
        .done_o       (store_done[s]),
        .pack_valid_o (pack_valid[s]),
        .pack_req_o   (pack_task[s]),
        .pack_start_i (pack_start[s]),
        .pack_commit_i(pack_commit[s]),
        .pack_finish_i(pack_finish[s]),
        .b_valid_i    (store_b_valid[s]),
        .b_err_i      (wb_err),
        .b_blk_i      (wb_blk),
        .skip_valid_i (store_skip_valid[s])
    );
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    agt_strm_rd_port u_rd (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .dm_valid_i     (dm_valid_port[p]),
        .dm_first_i     (dm_first),
        .dm_second_i    (dm_second),
        .dm_ready_o     (dm_ready_port[p]),
        .dm_req_i       (dm_req),
        .dm_slot_valid_o(dm_slot_valid_port[p]),
        .dm_slot_o      (dm_slot[p]),
        .dm_entry_o     (dm_entry[p]),
        .pf_valid_i     (pf_valid[p]),
        .pf_ready_o     (pf_ready[p]),
        .pf_req_i       (pf[p]),
        .miss_valid_o   (miss_valid[p]),
        .miss_o         (miss[p]),
        .raw_blk_o      (raw_blk[p][0]),
        .raw_hit_i      (raw_hit[p][0]),
        .df_raw_blk_o   (raw_blk[p][1]),
        .df_raw_hit_i   (raw_hit[p][1]),
        .df_ar_valid_i  (df_ar_valid[p]),
        .df_ar_ready_o  (df_ar_ready[p]),
        .df_ar_i        (df_ar),
        .df_r_valid_i   (r_df_valid[p]),
        .wdrop_valid_i  (wdrop_valid[p]),
        .wdrop_blk_i    (wdrop_blk[p]),
        .wb_valid_i     (wb_valid[p] || swb_done_valid[p]),
        .wb_blk_i       (wb_blk[p]),
        .job_end_valid_i(job_end_valid_i),
        .job_end_i      (job_end_i),
        .job_abort_i    (job_abort_i),
        .sweep_i        (sweep_all),
        .ur_en_i        (ur_en[p]),
        .ur_slot_i      (ur_slot[p]),
        .ur_cib_i       (ur_cib[p]),
        .ur_data_o      (ur_data[p]),
        .free_valid_i   (free_valid[p]),
        .free_slot_i    (free_slot[p]),
        .landed_o       (landed[p]),
        .err_o          (slot_err[p]),
        .stream_busy_o  (busy_port[p]),
        .job_busy_o     (job_busy_port[p]),
        .pf_issue_o     (pf_issue_evt[p]),
        .pf_claim_o     (pf_claim_evt[p]),
        .ar_valid_o     (ar_valid[p]),
        .ar_ready_i     (ar_ready[p]),
        .ar_o           (ar[p]),
        .r_valid_i      (r_slot_valid[p]),
        .r_i            (r[p])
    );

    agt_strm_wr_port u_wr (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .pk_space_o       (pk_space[p]),
        .pk_wr_valid_i    (pk_wr_valid[p]),
        .pk_wr_cib_i      (pk_wr_cib),
        .pk_wr_data_i     (pk_wr_data),
        .pk_commit_valid_i(pk_commit_valid[p]),
        .pk_commit_i      (pk_commit),
        .swb_valid_i      (swb_beat_valid[p]),
        .swb_ready_o      (swb_beat_ready[p]),
        .swb_i            (swb_beat),
        .job_abort_i      (job_abort_i),
        .q_blk_i          (raw_blk[p]),
        .q_hit_o          (raw_hit[p]),
        .wdrop_valid_o    (wdrop_valid[p]),
        .wdrop_blk_o      (wdrop_blk[p]),
        .b_valid_o        (wb_valid[p]),
        .b_writer_o       (wb_writer[p]),
        .b_job_o          (wb_job[p]),
        .b_err_o          (wb_err[p]),
        .b_blk_o          (wb_blk[p]),
        .skip_valid_o     (skip_valid[p]),
        .skip_writer_o    (skip_writer[p]),
        .skip_job_o       (skip_job[p]),
        .swb_done_valid_o (swb_done_valid[p]),
        .swb_done_err_o   (swb_done_err[p]),
        .aw_valid_o       (aw_valid[p]),
        .aw_ready_i       (aw_ready[p]),
        .aw_o             (aw[p]),
        .w_valid_o        (w_valid[p]),
        .w_ready_i        (w_ready[p]),
        .w_o              (w[p]),
        .b_valid_i        (b_valid[p]),
        .b_i              (b[p])
    );
  end

  agt_strm_unpack u_unpack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .win_valid_i   (win_valid),
      .win_i         (win),
      .accept_o      (win_accept),
      .consumed_o    (consumed),
      .written_o     (written),
      .ur_en_o       (up_en),
      .ur_slot_o     (up_slot),
      .ur_cib_o      (up_cib),
      .ur_data_i     (ur_data),
      .free_valid_o  (up_free),
      .free_slot_o   (up_free_slot),
      .block_i       (up_block),
      .hold_o        (up_hold),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o)
  );

  agt_strm_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (pack_valid),
      .req_i            (pack_task),
      .start_o          (pack_start),
      .commit_o         (pack_commit),
      .finish_o         (pack_finish),
      .srun_valid_i     (srun_valid),
      .srun_i           (srun),
      .srun_start_o     (srun_start),
      .srun_stop_i      (srun_stop),
      .srow_valid_i     (srow_valid),
      .srow_i           (srow),
      .srow_ready_o     (srow_ready),
      .s_commit_o       (s_commit),
      .s_finish_o       (s_finish),
      .job_abort_i      (job_abort_i),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .pk_space_i       (pk_space),
      .pk_wr_valid_o    (pk_wr_valid),
      .pk_wr_cib_o      (pk_wr_cib),
      .pk_wr_data_o     (pk_wr_data),
      .pk_commit_valid_o(pk_commit_valid),
      .pk_commit_o      (pk_commit)
  );

  // Pass write streams
  agt_strm_wstream #(
      .open_t(open_t),
      .vec_t (vec_t),
      .end_t (end_t)
  ) u_wstream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_valid_i   (write_open_valid),
      .open_ready_o   (write_open_ready),
      .open_i         (open_i),
      .vec_valid_i    (wr_vec_valid_i),
      .vec_ready_o    (wr_vec_ready_o),
      .vec_i          (wr_vec_i),
      .job_abort_i    (job_abort_i),
      .job_end_valid_i(job_end_valid_i),
      .job_end_i      (job_end_i),
      .srun_valid_o   (srun_valid),
      .srun_o         (srun),
      .srun_start_i   (srun_start),
      .srun_stop_o    (srun_stop),
      .srow_valid_o   (srow_valid),
      .srow_o         (srow),
      .srow_ready_i   (srow_ready),
      .s_commit_i     (s_commit),
      .s_finish_i     (s_finish),
      .b_valid_i      (wb_valid),
      .b_err_i        (wb_err),
      .b_writer_i     (wb_writer),
      .b_job_i        (wb_job),
      .b_blk_i        (wb_blk),
      .skip_valid_i   (skip_valid),
      .skip_writer_i  (skip_writer),
      .skip_job_i     (skip_job),
      .end_valid_o    (write_end_valid),
      .end_o          (write_end)
  );

  // Pass read streams
  agt_strm_rpool #(
      .open_t   (open_t),
      .pull_t   (pull_t),
      .vec_t    (vec_t),
      .discard_t(discard_t)
  ) u_rpool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_valid_i   (read_open_valid),
      .open_ready_o   (read_open_ready),
      .open_i         (open_i),
      .open_room_i    (read_open_room),
      .discard_valid_i(discard_valid_i),
      .discard_ready_o(discard_ready_o),
      .discard_i      (discard_i),
      .cap_o          (read_cap),
      .job_open_o     (read_job_open),
      .job_abort_i    (job_abort_i),
      .job_end_valid_i(job_end_valid_i),
      .job_end_i      (job_end_i),
      .dm_valid_o     (rs_dm_valid),
      .dm_ready_i     (rs_dm_ready),
      .dm_req_o       (dm_req[REQS-1:STREAMS]),
      .dm_slot_valid_i(rs_dm_slot_valid),
      .dm_slot_i      (dm_slot),
      .dm_entry_i     (dm_entry),
      .landed_i       (landed),
      .err_i          (slot_err),
      .busy_i         (rs_busy),
      .sweep_o        (rs_sweep),
      .pull_valid_i   (pull_valid_i),
      .pull_i         (pull_i),
      .vector_valid_o (vector_valid_o),
      .vector_o       (vector_o),
      .up_en_i        (up_en),
      .up_slot_i      (up_slot),
      .up_cib_i       (up_cib),
      .up_free_i      (up_free),
      .up_free_slot_i (up_free_slot),
      .up_hold_i      (up_hold),
      .up_block_o     (up_block),
      .ur_en_o        (ur_en),
      .ur_slot_o      (ur_slot),
      .ur_cib_o       (ur_cib),
      .ur_data_i      (ur_data),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .end_valid_o    (read_end_valid),
      .end_ready_i    (read_end_ready),
      .end_o          (read_end)
  );

  // Write stream ends go first, a read stream end waits in its register
  assign open_ready_o = open_i.write ? write_open_ready : read_open_ready;
  assign read_end_ready = !write_end_valid;
  assign stream_end_valid_o = write_end_valid || read_end_valid;
  assign stream_end_o = write_end_valid ? write_end : read_end;

  agt_strm_pf u_pf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (pf_mode_i),
      .miss_valid_i   (miss_valid),
      .miss_i         (miss),
      .job_end_valid_i(job_end_valid_i),
      .job_abort_i    (job_abort_i),
      .job_ctx_i      (job_ctx),
      .pf_valid_o     (pf_valid),
      .pf_ready_i     (pf_ready),
      .pf_o           (pf),
      .drop_o         (pf_drop_evt),
      .hit_degree_o   (pf_hit_degree)
  );

  agt_strm_dfetch #(
      .req_t(dfetch_req_t),
      .rsp_t(dfetch_rsp_t)
  ) u_dfetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(dfetch_req_valid_i),
      .req_ready_o(dfetch_req_ready_o),
      .req_i      (dfetch_req_i),
      .rsp_valid_o(dfetch_rsp_valid_o),
      .rsp_ready_i(dfetch_rsp_ready_i),
      .rsp_o      (dfetch_rsp_o),
      .ar_valid_o (df_ar_valid),
      .ar_ready_i (df_ar_ready),
      .ar_o       (df_ar),
      .r_valid_i  (r_df_valid),
      .r_i        (r)
  );

  agt_strm_swb #(
      .req_t(swb_req_t),
      .rsp_t(swb_rsp_t)
  ) u_swb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (swb_req_valid_i),
      .req_ready_o (swb_req_ready_o),
      .req_i       (swb_req_i),
      .rsp_valid_o (swb_rsp_valid_o),
      .rsp_ready_i (swb_rsp_ready_i),
      .rsp_o       (swb_rsp_o),
      .beat_valid_o(swb_beat_valid),
      .beat_ready_i(swb_beat_ready),
      .beat_o      (swb_beat),
      .b_valid_i   (swb_done_valid),
      .b_err_i     (swb_done_err)
  );

endmodule
