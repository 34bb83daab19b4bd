// Property wrapper of agt_strm_rd_port
//
// The environment plays the load streams, the prefetcher, the unpacker and an
// AXI read slave that answers each issued burst with 16 beats in any order of
// bursts. A stream owns a slot from the cycle the port hands it over until the
// unpacker frees it or the stream is swept. The properties say that a slot is
// never handed over while a stream owns it and that no burst is issued on a
// slot whose previous burst is still in flight. Descriptor reads are left
// idle.
module agt_strm_rd_port_check
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic     [          STREAMS-1:0] dm_valid_i,
    input rd_req_t  [          STREAMS-1:0] dm_req_i,
    input logic                             pf_valid_i,
    input pf_req_t                          pf_req_i,
    input logic                             raw_hit_i,
    input logic                             wdrop_valid_i,
    input blk_t                             wdrop_blk_i,
    input logic                             job_end_valid_i,
    input agt_job_t                         job_end_i,
    input logic     [AGT_CFG.job_slots-1:0] job_abort_i,
    input logic     [          STREAMS-1:0] sweep_i,
    input logic                             ur_en_i,
    input rslot_t                           ur_slot_i,
    input logic     [            CIB_W-1:0] ur_cib_i,
    input logic                             free_i,
    input rslot_t                           free_slot_i,
    input logic                             ar_ready_i,
    input logic                             r_i,
    input rslot_t                           r_slot_i,
    input logic     [                  1:0] r_resp_i
);

  logic [STREAMS-1:0] dm_valid;
  logic [STREAMS-1:0] dm_ready;
  rd_req_t [STREAMS-1:0] dm_req;
  logic [STREAMS-1:0] dm_slot_valid;
  rslot_t dm_slot;
  logic [CAP_W-1:0] dm_entry;
  logic pf_ready;
  logic miss_valid;
  miss_t miss;
  blk_t raw_blk;
  blk_t df_raw_blk;
  logic df_ar_ready;
  logic [STREAMS-1:0] sweep;
  chunk_t ur_data;
  logic ur_en;
  logic free_valid;
  logic [RSLOTS-1:0] landed;
  logic [RSLOTS-1:0] err;
  logic [REQS-1:0] stream_busy;

  // Only the load streams request here, the pass read stream inputs stay idle
  logic [REQS-1:0] dm_valid_all;
  logic [REQS-1:0] dm_ready_all;
  rd_req_t [REQS-1:0] dm_req_all;
  logic [REQS-1:0] dm_slot_valid_all;
  logic [REQS-1:0] sweep_all;

  assign dm_valid_all = REQS'(dm_valid);
  assign dm_req_all = {{RSTREAMS{rd_req_t'('0)}}, dm_req};
  assign dm_ready = dm_ready_all[STREAMS-1:0];
  assign dm_slot_valid = dm_slot_valid_all[STREAMS-1:0];
  assign sweep_all = REQS'(sweep);
  logic [AGT_CFG.job_slots-1:0] job_busy;
  logic pf_issue;
  logic pf_claim;
  logic ar_valid;
  agt_axi_ax_t ar;
  logic r_valid;
  agt_axi_r_t r;

  agt_strm_rd_port u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dm_valid_i     (dm_valid_all),
      .dm_first_i     ('0),
      .dm_second_i    ('0),
      .dm_ready_o     (dm_ready_all),
      .dm_req_i       (dm_req_all),
      .dm_slot_valid_o(dm_slot_valid_all),
      .dm_slot_o      (dm_slot),
      .dm_entry_o     (dm_entry),
      .pf_valid_i     (pf_valid_i),
      .pf_ready_o     (pf_ready),
      .pf_req_i       (pf_req_i),
      .miss_valid_o   (miss_valid),
      .miss_o         (miss),
      .raw_blk_o      (raw_blk),
      .raw_hit_i      (raw_hit_i),
      .df_raw_blk_o   (df_raw_blk),
      .df_raw_hit_i   (1'b0),
      .df_ar_valid_i  (1'b0),
      .df_ar_ready_o  (df_ar_ready),
      .df_ar_i        ('0),
      .df_r_valid_i   (1'b0),
      .wdrop_valid_i  (wdrop_valid_i),
      .wdrop_blk_i    (wdrop_blk_i),
      .job_end_valid_i(job_end_valid_i),
      .job_end_i      (job_end_i),
      .job_abort_i    (job_abort_i),
      .sweep_i        (sweep_all),
      .ur_en_i        (ur_en),
      .ur_slot_i      (ur_slot_i),
      .ur_cib_i       (ur_cib_i),
      .ur_data_o      (ur_data),
      .free_valid_i   (free_valid),
      .free_slot_i    (free_slot_i),
      .landed_o       (landed),
      .err_o          (err),
      .stream_busy_o  (stream_busy),
      .job_busy_o     (job_busy),
      .pf_issue_o     (pf_issue),
      .pf_claim_o     (pf_claim),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready_i),
      .ar_o           (ar),
      .r_valid_i      (r_valid),
      .r_i            (r)
  );

  logic unused_outputs;
  assign unused_outputs = ^{
      dm_entry, pf_ready, miss_valid, miss, raw_blk, df_raw_blk, df_ar_ready, ur_data, err,
      stream_busy, job_busy, pf_issue, pf_claim, ar, dm_ready_all[REQS-1:STREAMS],
      dm_slot_valid_all[REQS-1:STREAMS]
  };

  // Demands held while stalled
  logic [STREAMS-1:0] dm_stalled_q;
  rd_req_t [STREAMS-1:0] dm_held_q;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign dm_valid[stream] = dm_stalled_q[stream] || dm_valid_i[stream];
    assign dm_req[stream]   = dm_stalled_q[stream] ? dm_held_q[stream] : dm_req_i[stream];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dm_stalled_q <= '0;
      dm_held_q <= '0;
    end else begin
      dm_stalled_q <= dm_valid & ~dm_ready;
      dm_held_q <= dm_req;
    end
  end

  // No sweep of a stream in the cycle after it was handed a slot
  logic [STREAMS-1:0] handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else begin
      handed_q <= dm_slot_valid;
    end
  end

  assign sweep = sweep_i & ~handed_q;

  // Slots owned by streams
  logic [RSLOTS-1:0] owned_q;
  logic [RSLOTS-1:0] settled_q;
  stream_t [RSLOTS-1:0] owner_q;
  stream_t handed_stream;

  always_comb begin
    handed_stream = '0;
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      if (dm_slot_valid[stream]) begin
        handed_stream = stream_t'(stream);
      end
    end
  end

  assign ur_en = ur_en_i && landed[ur_slot_i];
  assign free_valid = free_i && settled_q[free_slot_i] && landed[free_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q   <= '0;
      settled_q <= '0;
      owner_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < RSLOTS; i++) begin
        logic release_slot;
        logic take_slot;
        release_slot = (free_valid && (free_slot_i == rslot_t'(i)))
            || (owned_q[i] && sweep[owner_q[i]]);
        take_slot = (|dm_slot_valid) && (dm_slot == rslot_t'(i));
        if (take_slot) begin
          owned_q[i] <= 1'b1;
          owner_q[i] <= handed_stream;
        end else if (release_slot) begin
          owned_q[i] <= 1'b0;
        end
        settled_q[i] <= owned_q[i] && !release_slot && !take_slot;
      end
    end
  end

  // AXI read slave, one burst per slot in flight
  localparam int unsigned BEAT_CNT_W = $clog2(AXI_BURST_BEATS);

  logic [RSLOTS-1:0] in_flight_q;
  logic [RSLOTS-1:0][BEAT_CNT_W-1:0] beat_q;
  logic ar_fire;
  rslot_t ar_slot;
  logic r_last;

  assign ar_fire = ar_valid && ar_ready_i;
  assign ar_slot = rslot_t'(ar.id);
  assign r_valid = r_i && in_flight_q[r_slot_i];
  assign r_last = (beat_q[r_slot_i] == BEAT_CNT_W'(AXI_BURST_BEATS - 1));
  assign r = '{id: AXI_ID_W'(r_slot_i), data: '0, resp: r_resp_i, last: r_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      beat_q <= '0;
    end else begin
      if (r_valid) begin
        beat_q[r_slot_i] <= beat_q[r_slot_i] + 1'b1;
        if (r_last) begin
          in_flight_q[r_slot_i] <= 1'b0;
        end
      end
      if (ar_fire) begin
        in_flight_q[ar_slot] <= 1'b1;
        beat_q[ar_slot] <= '0;
      end
    end
  end

`ifdef FORMAL
  logic handed_free;
  logic ar_slot_idle;

  assign handed_free  = !(|dm_slot_valid) || !owned_q[dm_slot];
  assign ar_slot_idle = !ar_fire || (!in_flight_q[ar_slot] && (ar.id >> RSLOT_W) == '0);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assert property (@(posedge clk_i) !rst_ni || handed_free);
  assert property (@(posedge clk_i) !rst_ni || ((dm_slot_valid & (dm_slot_valid - 1'b1)) == '0));
  assert property (@(posedge clk_i) !rst_ni || ar_slot_idle);
  cover property (@(posedge clk_i) rst_ni && (|dm_slot_valid) && (|owned_q) && !landed[dm_slot]
                  && in_flight_q[dm_slot]);
`else
`ifndef SYNTHESIS
  // Slot handed only when no stream owns it
  assert property (@(posedge clk_i) disable iff (!rst_ni) |dm_slot_valid |-> !owned_q[dm_slot])
  else $error("agt_strm_rd_port_check slot %0d handed while owned", dm_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dm_slot_valid))
  else $error("agt_strm_rd_port_check slot handed to two streams at once");

  // No burst on a slot with a burst in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire |-> !in_flight_q[ar_slot] && (ar.id >> RSLOT_W) == '0)
  else $error("agt_strm_rd_port_check read ID %0d reused while in flight", ar.id);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  |dm_slot_valid && |owned_q && !landed[dm_slot] && in_flight_q[dm_slot]);
`endif
`endif

endmodule
