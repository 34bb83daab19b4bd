// Read engine of one AXI port with its landing slots
//
// Requests pass three stages. Arbitration accepts a demand or a prefetch into
// the lookup register, lookup compares it against the slot tags and decides
// to claim, miss into a free slot, evict the oldest landed unclaimed slot,
// hold or skip, and allocate writes that decision into the slot state one
// cycle later. A demand's slot goes back to its stream from lookup, tagged
// with the stream's table entry, so a stream can be accepted every cycle.
// Lookup sees the tags as allocate leaves them and the drops of the same
// cycle, so no slot is claimed or filled twice. New bursts wait in a short AR
// queue, where the head is withdrawn once its slot is dropped or its job is
// aborted, and waits while a write of its block issued after its lookup has no
// B yet. Read data lands in CHUNK_BEATS interleaved RAMs, so the unpacker
// reads one chunk per cycle.
module agt_strm_rd_port
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Demand requests of the load streams and pass read streams
    input  logic        [             REQS-1:0] dm_valid_i,
    input  logic        [             REQS-1:0] dm_first_i,
    input  logic        [             REQS-1:0] dm_second_i,
    output logic        [             REQS-1:0] dm_ready_o,
    input  rd_req_t     [             REQS-1:0] dm_req_i,
    output logic        [             REQS-1:0] dm_slot_valid_o,
    output rslot_t                              dm_slot_o,
    output logic        [            CAP_W-1:0] dm_entry_o,
    // Prefetch requests
    input  logic                                pf_valid_i,
    output logic                                pf_ready_o,
    input  pf_req_t                             pf_req_i,
    // Misses towards the prefetcher, dropped when it is full
    output logic                                miss_valid_o,
    output miss_t                               miss_o,
    // Outstanding write check
    output blk_t                                raw_blk_o,
    input  logic                                raw_hit_i,
    output blk_t                                df_raw_blk_o,
    input  logic                                df_raw_hit_i,
    // Descriptor fetch reads
    input  logic                                df_ar_valid_i,
    output logic                                df_ar_ready_o,
    input  agt_axi_ax_t                         df_ar_i,
    input  logic                                df_r_valid_i,
    // Slot drops
    input  logic                                wdrop_valid_i,
    input  blk_t                                wdrop_blk_i,
    input  logic                                wb_valid_i,
    input  blk_t                                wb_blk_i,
    input  logic                                job_end_valid_i,
    input  agt_job_t                            job_end_i,
    input  logic        [AGT_CFG.job_slots-1:0] job_abort_i,
    input  logic        [             REQS-1:0] sweep_i,
    // Unpacker reads and frees
    input  logic                                ur_en_i,
    input  rslot_t                              ur_slot_i,
    input  logic        [            CIB_W-1:0] ur_cib_i,
    output chunk_t                              ur_data_o,
    input  logic                                free_valid_i,
    input  rslot_t                              free_slot_i,
    // Slot status
    output logic        [           RSLOTS-1:0] landed_o,
    output logic        [           RSLOTS-1:0] err_o,
    output logic        [             REQS-1:0] stream_busy_o,
    output logic        [AGT_CFG.job_slots-1:0] job_busy_o,
    // Prefetch events
    output logic                                pf_issue_o,
    output logic                                pf_claim_o,
    // AXI read channels
    output logic                                ar_valid_o,
    input  logic                                ar_ready_i,
    output agt_axi_ax_t                         ar_o,
    input  logic                                r_valid_i,
    input  agt_axi_r_t                          r_i
);

  localparam int unsigned RAM_DEPTH = RSLOTS * CHUNKS_PER_BLOCK;
  localparam int unsigned RAM_ADDR_W = RSLOT_W + CIB_W;
  localparam int unsigned SEL_W = $clog2(REQS + 1);

  // Slot tags and state
  logic [RSLOTS-1:0] alloc_q;
  logic [RSLOTS-1:0] claimed_q;
  logic [RSLOTS-1:0] landed_q;
  logic [RSLOTS-1:0] dropping_q;
  logic [RSLOTS-1:0] withdrawn_q;
  logic [RSLOTS-1:0] err_q;
  logic [RSLOTS-1:0][BEAT_IDX_W-1:0] beats_q;
  agt_ctx_t [RSLOTS-1:0] ctx_q;
  agt_epoch_t [RSLOTS-1:0] epoch_q;
  agt_job_t [RSLOTS-1:0] job_q;
  blk_t [RSLOTS-1:0] blk_q;
  owner_t [RSLOTS-1:0] owner_q;
  logic [RSLOTS-1:0][RSLOTS-1:0] older_q;

  logic [RSLOTS-1:0] alloc_d;
  logic [RSLOTS-1:0] claimed_d;
  logic [RSLOTS-1:0] landed_d;
  logic [RSLOTS-1:0] dropping_d;
  logic [RSLOTS-1:0] withdrawn_d;
  logic [RSLOTS-1:0] err_d;
  logic [RSLOTS-1:0][BEAT_IDX_W-1:0] beats_d;
  logic [RSLOTS-1:0][RSLOTS-1:0] older_d;

  function automatic rslot_t first_one(input logic [RSLOTS-1:0] vec);
    rslot_t idx;
    idx = '0;
    for (int i = RSLOTS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = rslot_t'(i);
      end
    end
    return idx;
  endfunction

  // Pipeline registers
  logic lk_valid_q;
  logic lk_pf_q;
  owner_t lk_stream_q;
  rd_req_t lk_req_q;
  logic al_claim_q;
  logic al_alloc_q;
  logic [RSLOTS-1:0] al_fill_q;
  logic al_pf_q;
  rslot_t al_slot_q;
  owner_t al_stream_q;
  rd_req_t al_req_q;

  // Arbitration into lookup
  logic [REQS:0] arb_req;
  logic [REQS:0] arb_gnt;
  logic [REQS-1:0] dm_class;
  logic [SEL_W-1:0] arb_idx;
  logic arb_valid;
  logic arb_pf;
  owner_t arb_stream;
  rd_req_t arb_req_sel;
  logic pf_block;
  logic lk_leave;
  logic lk_load;

  // A prefetch that meets a job end or an abort is left in the prefetcher's
  // queue, which that cancel flushes.
  assign pf_block = job_end_valid_i || job_abort_i[pf_req_i.job];

  // Demand classes in priority order, round robin within the class
  always_comb begin
    if (|(dm_valid_i & dm_first_i)) begin
      dm_class = dm_first_i;
    end else if (|(dm_valid_i & dm_second_i)) begin
      dm_class = dm_second_i;
    end else begin
      dm_class = '1;
    end
  end


  assign arb_req = {pf_valid_i && !pf_block, dm_valid_i & dm_class};
  assign lk_load = !lk_valid_q || lk_leave;

  agt_rr_arb #(
      .N(REQS + 1)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(lk_load),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (arb_valid)
  );

  assign arb_pf = arb_gnt[REQS];
  assign arb_stream = owner_t'(arb_idx);
  assign pf_ready_o = arb_pf && lk_load;
  assign dm_ready_o = arb_gnt[REQS-1:0] & {REQS{lk_load}};

  // The prefetch input is told apart by its grant bit
  logic unused_arb_idx;
  assign unused_arb_idx = ^arb_idx;

  always_comb begin
    if (arb_pf) begin
      arb_req_sel = '{
          ctx: pf_req_i.ctx,
          epoch: pf_req_i.epoch,
          job: pf_req_i.job,
          blk: pf_req_i.blk,
          oper_end: pf_req_i.blk,
          entry: '0
      };
    end else begin
      arb_req_sel = dm_req_i[arb_stream];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_pf_q <= 1'b0;
      lk_stream_q <= '0;
      lk_req_q <= '0;
    end else if (lk_load) begin
      lk_valid_q <= arb_valid;
      lk_pf_q <= arb_pf;
      lk_stream_q <= arb_stream;
      lk_req_q <= arb_req_sel;
    end
  end

  assign raw_blk_o = lk_req_q.blk;

  // Allocate stage outcome, needed by lookup in the same cycle. A prefetch
  // still allocating when its job ends, its job is aborted or a write of its
  // block is issued is dropped here, because those drops only see live slots.
  logic al_kill;
  logic al_alloc_go;
  logic al_take;
  logic [RSLOTS-1:0] al_onehot;

  // Lookup sees the drops of every cause but a write's AW. It holds for the
  // cycle of an AW instead, which keeps the block compare of the AW off the
  // path from the write port through lookup to the stream's ready.
  logic al_kill_look;
  logic al_alloc_look;
  logic al_onehot_look_any;

  assign al_kill_look = al_pf_q && (job_end_valid_i || job_abort_i[al_req_q.job]);
  assign al_kill = al_kill_look || (al_pf_q && wdrop_valid_i && wdrop_blk_i == al_req_q.blk);
  assign al_alloc_go = al_alloc_q && !al_kill;
  assign al_alloc_look = al_alloc_q && !al_kill_look;
  assign al_take = al_claim_q || al_alloc_go;
  assign al_onehot_look_any = al_claim_q || al_alloc_look;
  assign al_onehot = al_take ? (RSLOTS'(1) << al_slot_q) : '0;

  // Drops of this cycle, split into the causes lookup sees and the AW
  logic [RSLOTS-1:0] may_drop;
  logic [RSLOTS-1:0] drop_look;
  logic [RSLOTS-1:0] drop_write;
  logic [RSLOTS-1:0] drop_now;
  logic [RSLOTS-1:0] al_onehot_look;

  always_comb begin
    for (int unsigned i = 0; i < RSLOTS; i++) begin
      may_drop[i] = alloc_q[i] && !(al_claim_q && al_slot_q == rslot_t'(i));
      drop_look[i] = may_drop[i] && (
          (job_end_valid_i && !claimed_q[i] && job_q[i] == job_end_i) ||
          (job_abort_i[job_q[i]] && !claimed_q[i]) ||
          (sweep_i[owner_q[i]] && claimed_q[i]));
      drop_write[i] = may_drop[i] && wdrop_valid_i && !claimed_q[i] && blk_q[i] == wdrop_blk_i;
    end
    al_onehot_look = al_onehot_look_any ? (RSLOTS'(1) << al_slot_q) : '0;
  end

  assign drop_now = drop_look | drop_write;

  // Tag compare against the slots as allocate leaves them
  logic al_same_tag;
  logic [RSLOTS-1:0] tag_match;
  logic [RSLOTS-1:0] claimable;
  logic [RSLOTS-1:0] free_slots;
  logic [RSLOTS-1:0] evict_cand;
  logic [RSLOTS-1:0] oldest;

  assign al_same_tag = (al_req_q.blk == lk_req_q.blk) && (al_req_q.ctx == lk_req_q.ctx) &&
      (al_req_q.epoch == lk_req_q.epoch);

  always_comb begin
    for (int unsigned i = 0; i < RSLOTS; i++) begin
      if (al_alloc_look && al_onehot_look[i]) begin
        tag_match[i] = al_same_tag;
        claimable[i] = al_same_tag && al_pf_q;
      end else begin
        tag_match[i] = alloc_q[i] && !dropping_q[i] && !drop_look[i] &&
            (blk_q[i] == lk_req_q.blk) && (ctx_q[i] == lk_req_q.ctx) &&
            (epoch_q[i] == lk_req_q.epoch);
        claimable[i] = tag_match[i] && !claimed_q[i] && !al_onehot_look[i];
      end
      free_slots[i] = !alloc_q[i] && !(al_alloc_look && al_onehot_look[i]);
      evict_cand[i] = alloc_q[i] && !claimed_q[i] && landed_q[i] && !dropping_q[i] &&
          !drop_look[i] && !al_onehot_look[i];
    end
    for (int unsigned i = 0; i < RSLOTS; i++) begin
      oldest[i] = evict_cand[i] && (&(older_q[i] | ~evict_cand | (RSLOTS'(1) << i)));
    end
  end

  // Landing bursts and descriptor reads share the port's limit of RSLOTS
  // reads. Lookup counts the burst that allocate issues, and a descriptor read
  // leaves one read for the lookup decision of the same cycle.
  localparam int unsigned READS_W = $clog2(RSLOTS + DF_ENTRIES + 2);
  logic [READS_W-1:0] df_reads_q;
  logic [READS_W-1:0] reads_out;
  logic [READS_W-1:0] reads_view;
  logic read_room;
  logic df_room;

  assign reads_out  = READS_W'($countones(alloc_q & ~landed_q)) + df_reads_q;
  assign reads_view = reads_out + READS_W'(al_alloc_look);
  assign read_room  = (32'(reads_view) < RSLOTS);
  assign df_room    = (32'(reads_view) + 1 < RSLOTS);

  // The AR queue takes the burst of allocate, so lookup keeps room for it
  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned AR_PTR_W = $clog2(AR_DEPTH);
  localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam int unsigned WAITS_W = $clog2(WSLOTS + 1);
  logic [AR_CNT_W-1:0] ar_count;
  logic ar_room;

  typedef struct packed {
    rslot_t slot;
    blk_t   blk;
  } ar_entry_t;

  ar_entry_t [AR_DEPTH-1:0] arq_q;
  logic [AR_DEPTH-1:0][WAITS_W-1:0] arq_writes_q;
  logic [AR_PTR_W-1:0] arq_rd_q;
  logic [AR_PTR_W-1:0] arq_wr_q;
  ar_entry_t arq_head;
  logic arq_withdraw;

  assign ar_room = (32'(ar_count) + 32'(al_alloc_look) < AR_DEPTH);

  // Lookup decision
  logic   have_free;
  logic   have_evict;
  logic   lk_claim;
  logic   lk_alloc;
  logic   lk_miss;
  logic   lk_cancel;
  rslot_t claim_slot;
  rslot_t alloc_slot;
  rslot_t lk_slot;

  assign have_free  = |free_slots;
  assign have_evict = |oldest;
  assign claim_slot = first_one(claimable);
  assign alloc_slot = have_free ? first_one(free_slots) : first_one(oldest);
  assign lk_cancel  = job_end_valid_i || job_abort_i[lk_req_q.job];

  always_comb begin
    lk_claim = 1'b0;
    lk_alloc = 1'b0;
    lk_miss  = 1'b0;
    lk_leave = 1'b0;
    if (wdrop_valid_i) begin
      lk_leave = 1'b0;
    end else if (lk_valid_q && lk_pf_q) begin
      lk_leave = 1'b1;
      if (!raw_hit_i && !(|tag_match) && have_free && ar_room && read_room && !lk_cancel) begin
        lk_alloc = 1'b1;
      end
    end else if (lk_valid_q && !raw_hit_i) begin
      if (|claimable) begin
        lk_claim = 1'b1;
        lk_leave = 1'b1;
      end else if ((have_free || have_evict) && ar_room && read_room) begin
        lk_alloc = 1'b1;
        lk_leave = 1'b1;
        lk_miss  = !(|tag_match);
      end
    end
  end

  assign lk_slot    = lk_claim ? claim_slot : alloc_slot;
  assign dm_slot_o  = lk_slot;
  assign dm_entry_o = lk_req_q.entry;

  always_comb begin
    dm_slot_valid_o = '0;
    if (lk_valid_q && !lk_pf_q && lk_leave) begin
      dm_slot_valid_o[lk_stream_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      al_claim_q <= 1'b0;
      al_alloc_q <= 1'b0;
      al_fill_q <= '0;
      al_pf_q <= 1'b0;
      al_slot_q <= '0;
      al_stream_q <= '0;
      al_req_q <= '0;
    end else begin
      al_claim_q <= lk_claim;
      al_alloc_q <= lk_alloc;
      al_fill_q <= lk_alloc ? (RSLOTS'(1) << lk_slot) : '0;
      al_pf_q <= lk_pf_q;
      if (lk_claim || lk_alloc) begin
        al_slot_q <= lk_slot;
        al_stream_q <= lk_stream_q;
        al_req_q <= lk_req_q;
      end
    end
  end

  // Allocate needs neither the operand end nor the table entry
  logic unused_al_req;
  assign unused_al_req = ^{al_req_q.oper_end, al_req_q.entry};

  // Misses go to the prefetcher from lookup, except in a cycle that flushes
  // the prefetcher for the miss's job
  assign miss_valid_o = lk_miss && !job_abort_i[lk_req_q.job] &&
      !(job_end_valid_i && job_end_i == lk_req_q.job);
  assign miss_o = '{
          ctx: lk_req_q.ctx,
          epoch: lk_req_q.epoch,
          job: lk_req_q.job,
          blk: lk_req_q.blk,
          oper_end: lk_req_q.oper_end
      };

  // Read data beats
  logic   r_fire;
  rslot_t r_slot;
  logic   r_last;

  assign r_fire = r_valid_i;
  assign r_slot = rslot_t'(r_i.id);
  assign r_last = (beats_q[r_slot] == BEAT_IDX_W'(AXI_BURST_BEATS - 1));

  // Slot next state, with allocate applied after the landing and the drops
  always_comb begin
    alloc_d = alloc_q;
    claimed_d = claimed_q;
    landed_d = landed_q;
    dropping_d = dropping_q;
    withdrawn_d = withdrawn_q;
    err_d = err_q;
    beats_d = beats_q;
    older_d = older_q;

    for (int unsigned i = 0; i < RSLOTS; i++) begin
      logic beat_here;
      logic last_here;
      beat_here = r_fire && (r_slot == rslot_t'(i));
      last_here = beat_here && r_last;

      // Landing
      if (beat_here) begin
        beats_d[i] = beats_q[i] + 1'b1;
        err_d[i]   = err_q[i] || r_i.resp[1];
      end
      if (last_here) begin
        if (dropping_q[i] || drop_now[i]) begin
          alloc_d[i] = 1'b0;
        end else begin
          landed_d[i] = 1'b1;
        end
      end else if (drop_now[i]) begin
        if (landed_q[i] || withdrawn_q[i]) begin
          alloc_d[i] = 1'b0;
        end else begin
          dropping_d[i] = 1'b1;
        end
      end

      // Burst withdrawn from the AR queue. A slot still claimed by a stream of
      // the aborted job stays until that stream's sweep frees it.
      if (arq_withdraw && arq_head.slot == rslot_t'(i)) begin
        if (dropping_q[i] || drop_now[i]) begin
          alloc_d[i] = 1'b0;
        end else begin
          withdrawn_d[i] = 1'b1;
        end
      end

      // Consumed by the unpacker
      if (free_valid_i && free_slot_i == rslot_t'(i)) begin
        alloc_d[i] = 1'b0;
      end

      // Claim of a prefetched slot
      if (al_claim_q && al_onehot[i]) begin
        claimed_d[i] = 1'b1;
      end

      // New burst, youngest in age order
      if (al_alloc_go && al_onehot[i]) begin
        alloc_d[i] = 1'b1;
        claimed_d[i] = !al_pf_q;
        landed_d[i] = 1'b0;
        dropping_d[i] = 1'b0;
        withdrawn_d[i] = 1'b0;
        err_d[i] = 1'b0;
        beats_d[i] = '0;
        older_d[i] = '0;
      end
      if (al_alloc_go && !al_onehot[i]) begin
        older_d[i][al_slot_q] = 1'b1;
      end
      if (!alloc_d[i]) begin
        dropping_d[i]  = 1'b0;
        withdrawn_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      claimed_q <= '0;
      landed_q <= '0;
      dropping_q <= '0;
      withdrawn_q <= '0;
      err_q <= '0;
      beats_q <= '0;
      older_q <= '0;
    end else begin
      alloc_q <= alloc_d;
      claimed_q <= claimed_d;
      landed_q <= landed_d;
      dropping_q <= dropping_d;
      withdrawn_q <= withdrawn_d;
      err_q <= err_d;
      beats_q <= beats_d;
      older_q <= older_d;
    end
  end

  // Tags, written on allocation and claim
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RSLOTS; i++) begin
      if (al_alloc_go && al_onehot[i]) begin
        ctx_q[i]   <= al_req_q.ctx;
        epoch_q[i] <= al_req_q.epoch;
        job_q[i]   <= al_req_q.job;
        blk_q[i]   <= al_req_q.blk;
        owner_q[i] <= al_stream_q;
      end else if (al_claim_q && al_onehot[i]) begin
        job_q[i]   <= al_req_q.job;
        owner_q[i] <= al_stream_q;
      end
    end
  end

  // Slot status. A demand miss that evicts a landed slot hands the slot to
  // its stream from lookup, one cycle before allocate clears the landing, so
  // the slot in allocate is not reported landed. Otherwise the stream would
  // take the evicted block's old data for its own. The streams read landed_o
  // late in the cycle, so we mask it with a decoded copy of the allocate slot
  // rather than with al_alloc_q, whose fanout tree is too slow.
  always_comb begin
    stream_busy_o = '0;
    job_busy_o = '0;
    for (int unsigned i = 0; i < RSLOTS; i++) begin
      landed_o[i] = alloc_q[i] && landed_q[i] && !al_fill_q[i];
      err_o[i] = err_q[i];
      if (alloc_q[i] && claimed_q[i]) begin
        stream_busy_o[owner_q[i]] = 1'b1;
      end
      if (alloc_q[i]) begin
        job_busy_o[job_q[i]] = 1'b1;
      end
    end
  end

  // Prefetch events, a burst issued and a claim
  assign pf_issue_o = al_alloc_go && al_pf_q;
  assign pf_claim_o = al_claim_q;

  // Landing RAMs, beat b of a slot in lane b mod CHUNK_BEATS
  logic [LANE_W-1:0] r_lane;
  logic [RAM_ADDR_W-1:0] r_addr;
  logic [RAM_ADDR_W-1:0] ur_addr;
  logic [CHUNK_BEATS-1:0][BEAT_W-1:0] ur_lanes;

  if (CHUNK_BEATS > 1) begin : g_lane_multi
    assign r_lane = beats_q[r_slot][LOG_CB-1:0];
  end else begin : g_lane_single
    assign r_lane = '0;
  end
  assign r_addr  = {r_slot, beats_q[r_slot][BEAT_IDX_W-1:LOG_CB]};
  assign ur_addr = {ur_slot_i, ur_cib_i};

  for (genvar lane = 0; lane < CHUNK_BEATS; lane++) begin : g_lane
    agt_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ur_en_i),
        .rd_addr_i(ur_addr),
        .rd_data_o(ur_lanes[lane]),
        .wr_en_i  (r_fire && r_lane == LANE_W'(lane)),
        .wr_addr_i(r_addr),
        .wr_data_i(r_i.data)
    );
  end
  assign ur_data_o = ur_lanes;

  // AR queue. Each entry counts the writes of its block issued since its
  // lookup that have no B yet. Lookup held any read whose block had a write
  // outstanding, so every B of the block answers one of the counted writes.
  logic arq_push;
  logic arq_pop;
  logic arq_valid;
  logic arq_dropped;
  logic arq_wait;
  logic arq_ready;
  agt_job_t arq_job;
  logic [AR_DEPTH-1:0] arq_wdrop_hit;
  logic [AR_DEPTH-1:0] arq_wb_hit;
  agt_axi_ax_t ar_head;

  assign arq_push  = al_alloc_go;
  assign arq_valid = (ar_count != '0);
  assign arq_head  = arq_q[arq_rd_q];

  for (genvar e = 0; e < AR_DEPTH; e++) begin : g_arq_match
    assign arq_wdrop_hit[e] = wdrop_valid_i && wdrop_blk_i == arq_q[e].blk;
    assign arq_wb_hit[e] = wb_valid_i && wb_blk_i == arq_q[e].blk;
  end

  // A claim in allocate retags the head slot with the claimer's job this cycle
  assign arq_job = (al_claim_q && al_slot_q == arq_head.slot) ? al_req_q.job : job_q[arq_head.slot];
  assign arq_dropped = dropping_q[arq_head.slot] || drop_now[arq_head.slot];
  assign arq_withdraw = arq_valid && (arq_dropped || job_abort_i[arq_job]);
  assign arq_wait = (arq_writes_q[arq_rd_q] != '0) || arq_wdrop_hit[arq_rd_q];
  assign arq_ready = arq_valid && !arq_withdraw && !arq_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_rd_q <= '0;
      arq_wr_q <= '0;
      ar_count <= '0;
    end else begin
      if (arq_push) begin
        arq_wr_q <= arq_wr_q + 1'b1;
      end
      if (arq_pop) begin
        arq_rd_q <= arq_rd_q + 1'b1;
      end
      ar_count <= ar_count + AR_CNT_W'(arq_push) - AR_CNT_W'(arq_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_writes_q <= '0;
    end else begin
      for (int unsigned e = 0; e < AR_DEPTH; e++) begin
        if (arq_push && arq_wr_q == AR_PTR_W'(e)) begin
          arq_writes_q[e] <= WAITS_W'(wdrop_valid_i && wdrop_blk_i == al_req_q.blk);
        end else if (arq_wdrop_hit[e] && !arq_wb_hit[e]) begin
          arq_writes_q[e] <= arq_writes_q[e] + 1'b1;
        end else if (arq_wb_hit[e] && !arq_wdrop_hit[e] && arq_writes_q[e] != '0) begin
          arq_writes_q[e] <= arq_writes_q[e] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arq_push) begin
      arq_q[arq_wr_q] <= '{slot: al_slot_q, blk: al_req_q.blk};
    end
  end

  assign ar_head = '{
          id: AXI_ID_W'(arq_head.slot),
          addr: blk_addr(arq_head.blk),
          len: 8'(AXI_BURST_BEATS - 1),
          size: 3'd6,
          burst: AXI_BURST_INCR,
          default: '0
      };

  // AR register, shared with descriptor fetches. The queue bids on its count
  // alone, so df_ar_ready_o does not wait for the head's drop and write checks.
  // A head that cannot go when granted leaves the register empty for a cycle.
  logic ar_load;
  logic arq_issue;
  logic df_ok;
  logic [1:0] ar_src_req;
  logic [1:0] ar_src_gnt;
  logic unused_ar_idx;
  logic unused_ar_any;

  assign df_raw_blk_o = blk_t'(df_ar_i.addr >> BLOCK_SHIFT);
  assign df_ok = df_ar_valid_i && !df_raw_hit_i && df_room;
  assign ar_load = !ar_valid_o || ar_ready_i;
  assign ar_src_req = {df_ok, arq_valid};
  assign arq_issue = ar_load && ar_src_gnt[0] && arq_ready;
  assign arq_pop = arq_withdraw || arq_issue;
  assign df_ar_ready_o = ar_load && ar_src_gnt[1];

  agt_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_src_req),
      .advance_i(ar_load),
      .gnt_o    (ar_src_gnt),
      .gnt_idx_o(unused_ar_idx),
      .valid_o  (unused_ar_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_reads_q <= '0;
    end else begin
      df_reads_q <= df_reads_q + READS_W'(df_ar_valid_i && df_ar_ready_o) - READS_W'(df_r_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
      ar_o <= '0;
    end else if (ar_load) begin
      ar_valid_o <= ar_src_gnt[1] || (ar_src_gnt[0] && arq_ready);
      ar_o <= ar_src_gnt[1] ? df_ar_i : ar_head;
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < REQS; s++) begin : g_dm_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dm_valid_i[s] && !dm_ready_o[s] |=> job_end_valid_i || job_abort_i[dm_req_i[s].job] ||
                         (dm_valid_i[s] && $stable(
        dm_req_i[s]
    )))
    else $error("agt_strm_rd_port demand request dropped or changed while stalled");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   df_ar_valid_i && !df_ar_ready_o |=> df_ar_valid_i && $stable(
      df_ar_i
  ))
  else $error("agt_strm_rd_port descriptor read dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("agt_strm_rd_port AR changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> alloc_q[r_slot] && !landed_q[r_slot])
  else $error("agt_strm_rd_port read data for a slot with no burst in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> (r_i.last == r_last))
  else $error("agt_strm_rd_port RLAST does not match the beat count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i |-> alloc_q[free_slot_i] && claimed_q[free_slot_i] &&
                   landed_q[free_slot_i])
  else $error("agt_strm_rd_port freed a slot that was not landed and claimed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ur_en_i |-> alloc_q[ur_slot_i] && landed_q[ur_slot_i])
  else $error("agt_strm_rd_port unpacker read of a slot that has not landed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_out) <= RSLOTS)
  else $error("agt_strm_rd_port more reads outstanding than the port allows");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest))
  else $error("agt_strm_rd_port age order not unique");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dropping_q & ~alloc_q) == '0)
  else $error("agt_strm_rd_port dropping flag on a free slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(claimable))
  else $error("agt_strm_rd_port two prefetched slots of one block");

  // Pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lk_valid_q && !lk_leave |=> lk_valid_q && $stable(
      lk_req_q
  ) && $stable(
      lk_pf_q
  ) && $stable(
      lk_stream_q
  ))
  else $error("agt_strm_rd_port held request left lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(al_claim_q && al_alloc_q))
  else $error("agt_strm_rd_port allocate both claims and allocates");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   al_fill_q == (al_alloc_q ? (RSLOTS'(1) << al_slot_q) : '0))
  else $error("agt_strm_rd_port allocate slot mask differs from its slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   al_claim_q |-> alloc_q[al_slot_q] && !claimed_q[al_slot_q] &&
                   !dropping_q[al_slot_q] && blk_q[al_slot_q] == al_req_q.blk)
  else $error("agt_strm_rd_port claim of a slot that changed after lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   al_alloc_go |-> !alloc_q[al_slot_q] ||
                   (landed_q[al_slot_q] && !claimed_q[al_slot_q] && !dropping_q[al_slot_q]))
  else $error("agt_strm_rd_port burst allocated on a slot in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   al_take && !al_pf_q |-> !sweep_i[al_stream_q])
  else $error("agt_strm_rd_port claim in the cycle its stream is swept");
  assert property (@(posedge clk_i) disable iff (!rst_ni) al_alloc_go |-> 32'(ar_count) < AR_DEPTH)
  else $error("agt_strm_rd_port AR queue full at allocate");

  // AR queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ar_count) <= AR_DEPTH)
  else $error("agt_strm_rd_port AR queue count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arq_valid |-> alloc_q[arq_head.slot] && !landed_q[arq_head.slot] &&
                   blk_q[arq_head.slot] == arq_head.blk)
  else $error("agt_strm_rd_port queued burst for a slot not waiting for it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (withdrawn_q & ~(alloc_q & claimed_q & ~landed_q & ~dropping_q)) == '0)
  else $error("agt_strm_rd_port withdrawn burst on a slot that is not claimed and open");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arq_valid |-> 32'(arq_writes_q[arq_rd_q]) <= WSLOTS)
  else $error("agt_strm_rd_port more writes counted than the port allows");
  cover property (@(posedge clk_i) disable iff (!rst_ni) arq_withdraw && !arq_dropped);
  cover property (@(posedge clk_i) disable iff (!rst_ni) arq_valid && arq_wait && !arq_withdraw);
`endif

endmodule
