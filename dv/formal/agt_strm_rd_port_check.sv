// Property wrapper of agt_strm_rd_port
//
// The environment plays the load and pass read streams, the prefetcher, the
// unpacker and an AXI read slave that answers each issued burst with 16 beats
// in any order of bursts. A stream owns a slot from the cycle the port hands it over until the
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
    input logic     [             REQS-1:0] dm_valid_i,
    input logic     [             REQS-1:0] dm_first_i,
    input logic     [             REQS-1:0] dm_second_i,
    input rd_req_t  [             REQS-1:0] dm_req_i,
    input logic                             pf_valid_i,
    input pf_req_t                          pf_req_i,
    input logic                             raw_hit_i,
    input logic                             wdrop_valid_i,
    input blk_t                             wdrop_blk_i,
    input logic                             wb_valid_i,
    input blk_t                             wb_blk_i,
    input logic                             job_end_valid_i,
    input agt_job_t                         job_end_i,
    input logic     [AGT_CFG.job_slots-1:0] job_abort_i,
    input logic     [             REQS-1:0] sweep_i,
    input logic                             ur_en_i,
    input rslot_t                           ur_slot_i,
    input logic     [            CIB_W-1:0] ur_cib_i,
    input logic                             free_i,
    input rslot_t                           free_slot_i,
    input logic                             ar_ready_i,
    input logic                             r_i,
    input rslot_t                           r_slot_i,
    input logic     [                  1:0] r_resp_i,
    input rslot_t                           track_slot_i
);

  logic [REQS-1:0] dm_valid;
  logic [REQS-1:0] dm_ready;
  rd_req_t [REQS-1:0] dm_req;
  logic [REQS-1:0] dm_slot_valid;
  rslot_t dm_slot;
  logic [CAP_W-1:0] dm_entry;
  logic pf_ready;
  logic miss_valid;
  miss_t miss;
  blk_t raw_blk;
  blk_t df_raw_blk;
  logic df_ar_ready;
  logic [REQS-1:0] sweep;
  chunk_t ur_data;
  logic ur_en;
  logic free_valid;
  logic [RSLOTS-1:0] landed;
  logic [RSLOTS-1:0] err;
  logic [REQS-1:0] stream_busy;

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
      .dm_valid_i     (dm_valid),
      .dm_first_i     (dm_first_i),
      .dm_second_i    (dm_second_i),
      .dm_ready_o     (dm_ready),
      .dm_req_i       (dm_req),
      .dm_slot_valid_o(dm_slot_valid),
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
      .wb_valid_i     (wb_valid_i),
      .wb_blk_i       (wb_blk_i),
      .job_end_valid_i(job_end_valid_i),
      .job_end_i      (job_end_i),
      .job_abort_i    (job_abort_i),
      .sweep_i        (sweep),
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
      miss_valid, miss, raw_blk, df_raw_blk, df_ar_ready, ur_data, err, stream_busy, job_busy
  };

  // Demands held while stalled
  logic [REQS-1:0] dm_stalled_q;
  rd_req_t [REQS-1:0] dm_held_q;

  for (genvar stream = 0; stream < REQS; stream++) begin : g_stream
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
  logic [REQS-1:0] handed_q;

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
  owner_t [RSLOTS-1:0] owner_q;
  owner_t handed_stream;

  always_comb begin
    handed_stream = '0;
    for (int unsigned stream = 0; stream < REQS; stream++) begin
      if (dm_slot_valid[stream]) begin
        handed_stream = owner_t'(stream);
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

  // Routing of every landing slot, or in the proof of one slot that the
  // solver picks in the reset cycle
  rslot_t track_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_slot_q <= track_slot_i;
    end
  end

`ifdef FORMAL
  localparam bit ROUTE_ALL_SLOTS = 1'b0;
`else
  localparam bit ROUTE_ALL_SLOTS = 1'b1;
`endif

  agt_strm_route_check #(
      .ALL_SLOTS(ROUTE_ALL_SLOTS)
  ) u_route (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .track_slot_i    (track_slot_q),
      .dm_valid_i      (dm_valid),
      .dm_ready_i      (dm_ready),
      .dm_req_i        (dm_req),
      .dm_slot_valid_i (dm_slot_valid),
      .dm_slot_i       (dm_slot),
      .dm_entry_i      (dm_entry),
      .pf_valid_i      (pf_valid_i),
      .pf_ready_i      (pf_ready),
      .pf_req_i        (pf_req_i),
      .wdrop_valid_i   (wdrop_valid_i),
      .wdrop_blk_i     (wdrop_blk_i),
      .job_end_valid_i (job_end_valid_i),
      .job_end_i       (job_end_i),
      .job_abort_i     (job_abort_i),
      .sweep_i         (sweep),
      .free_valid_i    (free_valid),
      .free_slot_i     (free_slot_i),
      .landed_i        (landed),
      .pf_issue_i      (pf_issue),
      .pf_claim_i      (pf_claim),
      .alloc_slot_i    (u_port.al_slot_q),
      .withdraw_valid_i(u_port.arq_withdraw),
      .withdraw_slot_i (u_port.arq_head.slot),
      .ar_valid_i      (ar_valid),
      .ar_ready_i      (ar_ready_i),
      .ar_i            (ar),
      .r_valid_i       (r_valid),
      .r_i             (r)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Induction lemmas. The checker's shadow of the tracked slot, its lookup
  // and allocate registers, the AR queue and the read slave agree with the
  // port's own state.
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FETCHING = 2'd1;
  localparam logic [1:0] VALID = 2'd2;
  localparam logic [1:0] DROPPING = 2'd3;

  rslot_t slot;
  logic [1:0] state;
  logic live;
  logic shadow_claimed;
  logic shadow_pf;
  owner_t shadow_owner;
  logic shadow_ar_due;
  logic shadow_in_flight;
  logic shadow_withdrawn;

  assign slot = track_slot_q;
  assign state = u_route.g_slot[0].state_q;
  assign live = (state == FETCHING) || (state == VALID);
  assign shadow_claimed = u_route.g_slot[0].claimed_q;
  assign shadow_pf = u_route.g_slot[0].pf_q;
  assign shadow_owner = u_route.g_slot[0].owner_q;
  assign shadow_ar_due = u_route.g_slot[0].ar_due_q;
  assign shadow_in_flight = u_route.g_slot[0].in_flight_q;
  assign shadow_withdrawn = u_route.g_slot[0].withdrawn_q;

  // Slot state and tags
  logic state_match;
  logic tag_match;

  assign state_match = ((state == FREE) == !u_port.alloc_q[slot]) &&
      ((state != FETCHING) || (!u_port.landed_q[slot] && !u_port.dropping_q[slot])) &&
      ((state != VALID) || (u_port.landed_q[slot] && !u_port.dropping_q[slot])) &&
      ((state != DROPPING) || (!u_port.landed_q[slot] && u_port.dropping_q[slot]));
  assign tag_match = !live || (
      u_port.claimed_q[slot] == shadow_claimed &&
      (shadow_claimed || shadow_pf) &&
      (!shadow_claimed || (32'(shadow_owner) < REQS && u_port.owner_q[slot] == shadow_owner)) &&
      u_port.blk_q[slot] == u_route.g_slot[0].tag_q.blk &&
      u_port.ctx_q[slot] == u_route.g_slot[0].tag_q.ctx &&
      u_port.epoch_q[slot] == u_route.g_slot[0].tag_q.epoch &&
      u_port.job_q[slot] == u_route.g_slot[0].tag_q.job);

  // Burst of the slot, queued for AR or in flight
  logic burst_match;

  assign burst_match =
      (((state == FETCHING && !shadow_withdrawn) || (state == DROPPING)) ==
       (shadow_ar_due || shadow_in_flight)) &&
      (shadow_withdrawn == u_port.withdrawn_q[slot]) &&
      (!shadow_withdrawn || (state == FETCHING && shadow_claimed)) &&
      !(shadow_ar_due && shadow_in_flight) &&
      (shadow_in_flight == in_flight_q[slot]) &&
      (!shadow_in_flight || beat_q[slot] == u_port.beats_q[slot]) &&
      (!shadow_ar_due || u_port.beats_q[slot] == '0);

  // The port's AR queue holds four bursts, with two-bit pointers, and lookup
  // keeps room for the burst in allocate
  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned AR_PTR_W = $clog2(AR_DEPTH);
  logic [AR_DEPTH:0] ar_queued;
  logic ar_queue_match;

  always_comb begin
    ar_queue_match = (32'(u_port.ar_count) <= AR_DEPTH) &&
        (!u_port.al_alloc_q || 32'(u_port.ar_count) < AR_DEPTH) &&
        (u_port.arq_wr_q == u_port.arq_rd_q + AR_PTR_W'(u_port.ar_count));
    for (int unsigned i = 0; i < AR_DEPTH; i++) begin
      logic [AR_PTR_W-1:0] position;
      logic queued;
      position = AR_PTR_W'(i) - u_port.arq_rd_q;
      queued = 32'(position) < 32'(u_port.ar_count);
      ar_queued[i] = queued && u_port.arq_q[i].slot == slot;
      if (ar_queued[i] && !(shadow_ar_due && u_port.arq_q[i].blk == u_route.g_slot[0].burst_blk_q))
      begin
        ar_queue_match = 1'b0;
      end
    end
    ar_queued[AR_DEPTH] = ar_valid && rslot_t'(ar.id) == slot;
    if (ar_valid && (ar.id >> RSLOT_W) != '0) begin
      ar_queue_match = 1'b0;
    end
    if (ar_queued[AR_DEPTH] && !(shadow_ar_due && ar.addr == blk_addr(
            u_route.g_slot[0].burst_blk_q
        ))) begin
      ar_queue_match = 1'b0;
    end
    if ((ar_queued & (ar_queued - 1'b1)) != '0) begin
      ar_queue_match = 1'b0;
    end
  end

  // Lookup and allocate registers
  logic lookup_match;
  logic alloc_match;

  assign lookup_match = (u_route.lookup_valid_q == u_port.lk_valid_q) && (!u_port.lk_valid_q || (
      u_route.lookup_pf_q == u_port.lk_pf_q &&
      u_route.lookup_tag_q.ctx == u_port.lk_req_q.ctx &&
      u_route.lookup_tag_q.epoch == u_port.lk_req_q.epoch &&
      u_route.lookup_tag_q.job == u_port.lk_req_q.job &&
      u_route.lookup_tag_q.blk == u_port.lk_req_q.blk &&
      (u_port.lk_pf_q || (32'(u_port.lk_stream_q) < REQS &&
                          u_route.lookup_stream_q == u_port.lk_stream_q &&
                          u_route.lookup_entry_q == u_port.lk_req_q.entry))));
  assign alloc_match =
      (!(u_port.al_claim_q || u_port.al_alloc_q) || (u_route.alloc_valid_q &&
          u_route.alloc_pf_q == u_port.al_pf_q &&
          u_route.alloc_tag_q.ctx == u_port.al_req_q.ctx &&
          u_route.alloc_tag_q.epoch == u_port.al_req_q.epoch &&
          u_route.alloc_tag_q.job == u_port.al_req_q.job &&
          u_route.alloc_tag_q.blk == u_port.al_req_q.blk)) &&
      (u_port.al_pf_q || !(u_port.al_claim_q || u_port.al_alloc_q) ||
          (32'(u_port.al_stream_q) < REQS && u_route.alloc_hand_q == u_port.al_slot_q &&
           u_route.alloc_stream_q == u_port.al_stream_q)) &&
      (!u_route.alloc_valid_q || u_route.alloc_pf_q == u_port.al_pf_q) &&
      (!u_route.alloc_valid_q || u_route.alloc_pf_q || u_port.al_claim_q || u_port.al_alloc_q) &&
      !(u_port.al_claim_q && u_port.al_pf_q) && !(u_port.al_claim_q && u_port.al_alloc_q) &&
      u_port.al_fill_q == (u_port.al_alloc_q ? (RSLOTS'(1) << u_port.al_slot_q) : '0);

  // Streams owning the slot
  logic owner_match;

  assign owner_match = (!settled_q[slot] || (owned_q[slot] && live && shadow_claimed &&
                                             shadow_owner == owner_q[slot])) &&
      (!owned_q[slot] || settled_q[slot] || (u_route.alloc_valid_q && !u_route.alloc_pf_q &&
          u_route.alloc_hand_q == slot && u_route.alloc_stream_q == owner_q[slot]));

  assert property (@(posedge clk_i) !rst_ni || state_match);
  assert property (@(posedge clk_i) !rst_ni || tag_match);
  assert property (@(posedge clk_i) !rst_ni || burst_match);
  assert property (@(posedge clk_i) !rst_ni || ar_queue_match);
  assert property (@(posedge clk_i) !rst_ni || lookup_match);
  assert property (@(posedge clk_i) !rst_ni || alloc_match);
  assert property (@(posedge clk_i) !rst_ni || owner_match);

  // Properties of the tracked slot
  logic handed_free;
  logic ar_slot_idle;

  assign handed_free = !((|dm_slot_valid) && dm_slot == slot) || !owned_q[slot];
  assign ar_slot_idle = !ar_fire || ((ar.id >> RSLOT_W) == '0 &&
                                     (ar_slot != slot || !in_flight_q[slot]));

  assert property (@(posedge clk_i) !rst_ni || handed_free);
  assert property (@(posedge clk_i) !rst_ni || ((dm_slot_valid & (dm_slot_valid - 1'b1)) == '0));
  assert property (@(posedge clk_i) !rst_ni || ar_slot_idle);
  cover property (@(posedge clk_i) rst_ni && (|dm_slot_valid) && (|owned_q) && !landed[dm_slot]
                  && in_flight_q[dm_slot]);
  cover property (@(posedge clk_i) rst_ni && u_route.g_slot[0].claim_here &&
                  u_route.g_slot[0].in_flight_q);
  cover property (@(posedge clk_i) rst_ni && u_route.g_slot[0].withdraw_here &&
                  shadow_claimed && state == FETCHING);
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
