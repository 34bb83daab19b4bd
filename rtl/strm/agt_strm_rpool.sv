// Pass read streams of every job slot
//
// Each job slot has READS_PER_JOB engines, and an opening takes a free one of
// its job slot. The two pull ports bind to engines by job slot and stream id,
// and they share the landing RAMs with the unpacker, ahead of it. End records
// of the engines leave one at a time through a register.
module agt_strm_rpool
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type open_t    = agt_stream_open_t,
    parameter type pull_t    = agt_stream_pull_t,
    parameter type vec_t     = agt_stream_t,
    parameter type discard_t = agt_stream_discard_t
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Openings and discards
    input  logic                                                      open_valid_i,
    output logic                                                      open_ready_o,
    input  open_t                                                     open_i,
    input  logic                                                      open_room_i,
    input  logic                                                      discard_valid_i,
    output logic                                                      discard_ready_o,
    input  discard_t                                                  discard_i,
    output logic            [         RSTREAMS-1:0][STREAM_CAP_W-1:0] cap_o,
    output logic            [AGT_CFG.job_slots-1:0]                   job_open_o,
    // Job lifecycle
    input  logic            [AGT_CFG.job_slots-1:0]                   job_abort_i,
    input  logic                                                      job_end_valid_i,
    input  agt_job_t                                                  job_end_i,
    // Block requests to the ports
    output logic            [         RSTREAMS-1:0][       PORTS-1:0] dm_valid_o,
    input  logic            [         RSTREAMS-1:0][       PORTS-1:0] dm_ready_i,
    output rd_req_t         [         RSTREAMS-1:0]                   dm_req_o,
    input  logic            [         RSTREAMS-1:0][       PORTS-1:0] dm_slot_valid_i,
    input  rslot_t          [            PORTS-1:0]                   dm_slot_i,
    input  logic            [            PORTS-1:0][       CAP_W-1:0] dm_entry_i,
    input  logic            [            PORTS-1:0][      RSLOTS-1:0] landed_i,
    input  logic            [            PORTS-1:0][      RSLOTS-1:0] err_i,
    input  logic            [         RSTREAMS-1:0][       PORTS-1:0] busy_i,
    output logic            [         RSTREAMS-1:0]                   sweep_o,
    // Pull ports
    input  logic            [       PULL_PORTS-1:0]                   pull_valid_i,
    input  pull_t           [       PULL_PORTS-1:0]                   pull_i,
    output logic            [       PULL_PORTS-1:0]                   vector_valid_o,
    output vec_t            [       PULL_PORTS-1:0]                   vector_o,
    // Landing RAM reads, shared with the unpacker
    input  logic            [            PORTS-1:0]                   up_en_i,
    input  rslot_t                                                    up_slot_i,
    input  logic            [            CIB_W-1:0]                   up_cib_i,
    input  logic            [            PORTS-1:0]                   up_free_i,
    input  rslot_t                                                    up_free_slot_i,
    input  logic            [            PORTS-1:0]                   up_hold_i,
    output logic            [            PORTS-1:0]                   up_block_o,
    output logic            [            PORTS-1:0]                   ur_en_o,
    output rslot_t          [            PORTS-1:0]                   ur_slot_o,
    output logic            [            PORTS-1:0][       CIB_W-1:0] ur_cib_o,
    input  chunk_t          [            PORTS-1:0]                   ur_data_i,
    output logic            [            PORTS-1:0]                   free_valid_o,
    output rslot_t          [            PORTS-1:0]                   free_slot_o,
    // Stream ends
    output logic                                                      end_valid_o,
    input  logic                                                      end_ready_i,
    output agt_stream_end_t                                           end_o
);

  // Engine status
  logic [RSTREAMS-1:0] idle;
  logic [RSTREAMS-1:0] live;
  agt_sid_t [RSTREAMS-1:0] sid;
  logic [RSTREAMS-1:0] start;
  logic [RSTREAMS-1:0] discard;
  logic [RSTREAMS-1:0] head_valid;
  port_t [RSTREAMS-1:0] head_port;
  rslot_t [RSTREAMS-1:0] head_slot;
  logic [RSTREAMS-1:0][CIB_W-1:0] head_cib;
  logic [RSTREAMS-1:0] err_fill;
  logic [RSTREAMS-1:0] fill_more;
  logic [RSTREAMS-1:0] fill_last;
  logic [RSTREAMS-1:0] pulled;
  logic [RSTREAMS-1:0] discarded;
  logic [RSTREAMS-1:0] chunk_read;
  logic [RSTREAMS-1:0] fill;
  logic [RSTREAMS-1:0] pull;
  logic [RSTREAMS-1:0] end_valid;
  logic [RSTREAMS-1:0] end_ready;
  agt_stream_end_t [RSTREAMS-1:0] end_rec;
  logic unused_discarded;

  assign unused_discarded = ^discarded;

  // Opening takes the first free engine of its job slot
  logic [READS_PER_JOB-1:0] group_idle;
  logic group_any;
  logic [$clog2(READS_PER_JOB)-1:0] group_pick;

  always_comb begin
    group_any  = 1'b0;
    group_pick = '0;
    for (int k = READS_PER_JOB - 1; k >= 0; k--) begin
      group_idle[k] = idle[32'(open_i.job)*READS_PER_JOB+k];
      if (group_idle[k]) begin
        group_any  = 1'b1;
        group_pick = k[$clog2(READS_PER_JOB)-1:0];
      end
    end
  end

  assign open_ready_o = !open_i.write && group_any && open_room_i;
  assign discard_ready_o = 1'b1;

  always_comb begin
    start = '0;
    if (open_valid_i && open_ready_o) begin
      start[32'(open_i.job)*READS_PER_JOB+32'(group_pick)] = 1'b1;
    end
    for (int unsigned e = 0; e < RSTREAMS; e++) begin
      discard[e] = discard_valid_i && live[e] && (discard_i.job == agt_job_t'(e / READS_PER_JOB)) &&
          discard_i.sids[sid[e]];
    end
  end

  always_comb begin
    job_open_o = '0;
    for (int unsigned e = 0; e < RSTREAMS; e++) begin
      if (!idle[e]) begin
        job_open_o[e/READS_PER_JOB] = 1'b1;
      end
    end
  end

  for (genvar e = 0; e < RSTREAMS; e++) begin : g_engine
    agt_strm_rstream #(
        .open_t(open_t),
        .JOB   (e / READS_PER_JOB)
    ) u_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start[e]),
        .open_i         (open_i),
        .idle_o         (idle[e]),
        .live_o         (live[e]),
        .sid_o          (sid[e]),
        .cap_o          (cap_o[e]),
        .job_abort_i    (job_abort_i),
        .job_end_valid_i(job_end_valid_i),
        .job_end_i      (job_end_i),
        .discard_i      (discard[e]),
        .dm_valid_o     (dm_valid_o[e]),
        .dm_ready_i     (dm_ready_i[e]),
        .dm_req_o       (dm_req_o[e]),
        .dm_slot_valid_i(dm_slot_valid_i[e]),
        .dm_slot_i      (dm_slot_i),
        .dm_entry_i     (dm_entry_i),
        .landed_i       (landed_i),
        .err_i          (err_i),
        .busy_i         (busy_i[e]),
        .sweep_o        (sweep_o[e]),
        .head_valid_o   (head_valid[e]),
        .head_port_o    (head_port[e]),
        .head_slot_o    (head_slot[e]),
        .head_cib_o     (head_cib[e]),
        .chunk_read_i   (chunk_read[e]),
        .err_fill_o     (err_fill[e]),
        .fill_more_o    (fill_more[e]),
        .fill_last_o    (fill_last[e]),
        .fill_i         (fill[e]),
        .pull_i         (pull[e]),
        .pulled_o       (pulled[e]),
        .discarded_o    (discarded[e]),
        .end_valid_o    (end_valid[e]),
        .end_ready_i    (end_ready[e]),
        .end_o          (end_rec[e])
    );
  end

  // Pull ports
  logic [PULL_PORTS-1:0] bound;
  rstream_t [PULL_PORTS-1:0] bind_idx;
  logic [PULL_PORTS-1:0][RSTREAMS-1:0] bound_onehot;
  logic [PULL_PORTS-1:0][RSTREAMS-1:0] free_for;
  logic [PULL_PORTS-1:0] port_chunk_read;
  logic [PULL_PORTS-1:0] port_fill;
  logic [PULL_PORTS-1:0] port_pull;
  logic [PULL_PORTS-1:0] rd_valid;
  port_t [PULL_PORTS-1:0] rd_port;
  rslot_t [PULL_PORTS-1:0] rd_slot;
  logic [PULL_PORTS-1:0][CIB_W-1:0] rd_cib;
  logic [PULL_PORTS-1:0] rd_free;
  logic [PULL_PORTS-1:0] rd_grant;

  always_comb begin
    for (int unsigned q = 0; q < PULL_PORTS; q++) begin
      bound_onehot[q] = bound[q] ? (RSTREAMS'(1) << bind_idx[q]) : '0;
    end
    for (int unsigned q = 0; q < PULL_PORTS; q++) begin
      free_for[q] = live;
      for (int unsigned other = 0; other < PULL_PORTS; other++) begin
        free_for[q] &= ~bound_onehot[other];
      end
    end
    chunk_read = '0;
    fill = '0;
    pull = '0;
    for (int unsigned q = 0; q < PULL_PORTS; q++) begin
      chunk_read |= port_chunk_read[q] ? bound_onehot[q] : '0;
      fill |= port_fill[q] ? bound_onehot[q] : '0;
      pull |= port_pull[q] ? bound_onehot[q] : '0;
    end
  end

  for (genvar q = 0; q < PULL_PORTS; q++) begin : g_pull
    agt_strm_pull #(
        .pull_t(pull_t),
        .vec_t (vec_t)
    ) u_pull (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .pull_valid_i  (pull_valid_i[q]),
        .pull_i        (pull_i[q]),
        .vector_valid_o(vector_valid_o[q]),
        .vector_o      (vector_o[q]),
        .free_i        (free_for[q]),
        .sid_i         (sid),
        .bound_o       (bound[q]),
        .bind_o        (bind_idx[q]),
        .live_i        (live[bind_idx[q]]),
        .head_valid_i  (head_valid[bind_idx[q]]),
        .head_port_i   (head_port[bind_idx[q]]),
        .head_slot_i   (head_slot[bind_idx[q]]),
        .head_cib_i    (head_cib[bind_idx[q]]),
        .err_fill_i    (err_fill[bind_idx[q]]),
        .fill_more_i   (fill_more[bind_idx[q]]),
        .fill_last_i   (fill_last[bind_idx[q]]),
        .pulled_i      (pulled[bind_idx[q]]),
        .chunk_read_o  (port_chunk_read[q]),
        .fill_o        (port_fill[q]),
        .pull_o        (port_pull[q]),
        .rd_valid_o    (rd_valid[q]),
        .rd_port_o     (rd_port[q]),
        .rd_slot_o     (rd_slot[q]),
        .rd_cib_o      (rd_cib[q]),
        .rd_free_o     (rd_free[q]),
        .rd_grant_i    (rd_grant[q]),
        .ur_data_i     (ur_data_i)
    );
  end

  // Landing RAM access. Pull ports go ahead of the unpacker, and the second
  // pull port wins a tie in every other cycle.
  logic tie_q;

  logic [PORTS-1:0] grant_a;
  logic [PORTS-1:0] grant_b;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic want_a;
      logic want_b;
      want_a = rd_valid[0] && rd_port[0] == port_t'(p) && !up_hold_i[p];
      want_b = rd_valid[1] && rd_port[1] == port_t'(p) && !up_hold_i[p];
      grant_a[p] = want_a && (!want_b || !tie_q);
      grant_b[p] = want_b && !grant_a[p];
    end
  end

  assign rd_grant   = {|grant_b, |grant_a};
  assign up_block_o = grant_a | grant_b;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (grant_a[p]) begin
        ur_en_o[p] = 1'b1;
        ur_slot_o[p] = rd_slot[0];
        ur_cib_o[p] = rd_cib[0];
        free_valid_o[p] = rd_free[0];
        free_slot_o[p] = rd_slot[0];
      end else if (grant_b[p]) begin
        ur_en_o[p] = 1'b1;
        ur_slot_o[p] = rd_slot[1];
        ur_cib_o[p] = rd_cib[1];
        free_valid_o[p] = rd_free[1];
        free_slot_o[p] = rd_slot[1];
      end else begin
        ur_en_o[p] = up_en_i[p];
        ur_slot_o[p] = up_slot_i;
        ur_cib_o[p] = up_cib_i;
        free_valid_o[p] = up_free_i[p];
        free_slot_o[p] = up_free_slot_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_q <= 1'b0;
    end else begin
      tie_q <= !tie_q;
    end
  end

  // End records
  logic [RSTREAMS-1:0] end_gnt;
  logic [RSTREAM_W-1:0] end_idx;
  logic end_any;
  logic end_load;

  assign end_load = !end_valid_o || end_ready_i;

  agt_rr_arb #(
      .N(RSTREAMS)
  ) u_end_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (end_valid),
      .advance_i(end_load),
      .gnt_o    (end_gnt),
      .gnt_idx_o(end_idx),
      .valid_o  (end_any)
  );

  assign end_ready = end_load ? end_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_o <= 1'b0;
      end_o <= '0;
    end else if (end_load) begin
      end_valid_o <= end_any;
      end_o <= end_rec[end_idx];
    end
  end

`ifndef SYNTHESIS
  logic [RSTREAMS-1:0] open_twice;

  always_comb begin
    for (int unsigned e = 0; e < RSTREAMS; e++) begin
      open_twice[e] = !idle[e] && (agt_job_t'(e / READS_PER_JOB) == open_i.job) &&
          (sid[e] == open_i.sid);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_valid_i && open_ready_o |-> open_twice == '0)
  else $error("agt_strm_rpool read stream opened twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bound_onehot[0] & bound_onehot[1]) == '0)
  else $error("agt_strm_rpool two pull ports bound to one stream");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (up_en_i & up_block_o) == '0 && (up_hold_i & up_block_o) == '0)
  else $error("agt_strm_rpool landing RAM read twice in a cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_grant) || PORTS > 1)
  else $error("agt_strm_rpool both pull ports on the one landing RAM");
`endif

endmodule
