// Routing checker of agt_strm_rd_port's landing slots, on every slot or one tracked slot
module agt_strm_route_check
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter bit ALL_SLOTS = 1'b1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input rslot_t                              track_slot_i,
    // Requests
    input logic        [             REQS-1:0] dm_valid_i,
    input logic        [             REQS-1:0] dm_ready_i,
    input rd_req_t     [             REQS-1:0] dm_req_i,
    input logic        [             REQS-1:0] dm_slot_valid_i,
    input rslot_t                              dm_slot_i,
    input logic        [            CAP_W-1:0] dm_entry_i,
    input logic                                pf_valid_i,
    input logic                                pf_ready_i,
    input pf_req_t                             pf_req_i,
    // Drops and frees
    input logic                                wdrop_valid_i,
    input blk_t                                wdrop_blk_i,
    input logic                                job_end_valid_i,
    input agt_job_t                            job_end_i,
    input logic        [AGT_CFG.job_slots-1:0] job_abort_i,
    input logic        [             REQS-1:0] sweep_i,
    input logic                                free_valid_i,
    input rslot_t                              free_slot_i,
    // Slot status and allocate events
    input logic        [           RSLOTS-1:0] landed_i,
    input logic                                pf_issue_i,
    input logic                                pf_claim_i,
    input rslot_t                              alloc_slot_i,
    // Burst withdrawn from the AR queue
    input logic                                withdraw_valid_i,
    input rslot_t                              withdraw_slot_i,
    // AXI read channels
    input logic                                ar_valid_i,
    input logic                                ar_ready_i,
    input agt_axi_ax_t                         ar_i,
    input logic                                r_valid_i,
    input agt_axi_r_t                          r_i
);

  localparam int unsigned CHECKED = ALL_SLOTS ? RSLOTS : 1;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FETCHING,
    SLOT_VALID,
    SLOT_DROPPING
  } slot_state_e;

  typedef struct packed {
    agt_ctx_t   ctx;
    agt_epoch_t epoch;
    agt_job_t   job;
    blk_t       blk;
  } slot_tag_t;

  // Request accepted into lookup
  logic   dm_accept;
  logic   pf_accept;
  owner_t accept_stream;

  assign dm_accept = |(dm_valid_i & dm_ready_i);
  assign pf_accept = pf_valid_i && pf_ready_i;

  always_comb begin
    accept_stream = '0;
    for (int unsigned stream = 0; stream < REQS; stream++) begin
      if (dm_valid_i[stream] && dm_ready_i[stream]) begin
        accept_stream = owner_t'(stream);
      end
    end
  end

  // Lookup shadow
  logic lookup_valid_q;
  logic lookup_pf_q;
  owner_t lookup_stream_q;
  slot_tag_t lookup_tag_q;
  logic [CAP_W-1:0] lookup_entry_q;
  logic lookup_leave;

  // A prefetch lookup leaves in its first cycle without a write's AW
  assign lookup_leave = lookup_valid_q && ((lookup_pf_q && !wdrop_valid_i) || (|dm_slot_valid_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_pf_q <= 1'b0;
      lookup_stream_q <= '0;
      lookup_tag_q <= '0;
      lookup_entry_q <= '0;
    end else if (dm_accept || pf_accept) begin
      lookup_valid_q <= 1'b1;
      lookup_pf_q <= pf_accept;
      lookup_stream_q <= accept_stream;
      if (pf_accept) begin
        lookup_tag_q <= '{
            ctx: pf_req_i.ctx,
            epoch: pf_req_i.epoch,
            job: pf_req_i.job,
            blk: pf_req_i.blk
        };
        lookup_entry_q <= '0;
      end else begin
        lookup_tag_q <= '{
            ctx: dm_req_i[accept_stream].ctx,
            epoch: dm_req_i[accept_stream].epoch,
            job: dm_req_i[accept_stream].job,
            blk: dm_req_i[accept_stream].blk
        };
        lookup_entry_q <= dm_req_i[accept_stream].entry;
      end
    end else if (lookup_leave) begin
      lookup_valid_q <= 1'b0;
    end
  end

  // Allocate shadow
  logic alloc_valid_q;
  logic alloc_pf_q;
  owner_t alloc_stream_q;
  slot_tag_t alloc_tag_q;
  rslot_t alloc_hand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_pf_q <= 1'b0;
      alloc_stream_q <= '0;
      alloc_tag_q <= '0;
      alloc_hand_q <= '0;
    end else begin
      alloc_valid_q <= lookup_leave;
      alloc_pf_q <= lookup_pf_q;
      alloc_stream_q <= lookup_stream_q;
      alloc_tag_q <= lookup_tag_q;
      alloc_hand_q <= dm_slot_i;
    end
  end

  // Allocate outcome
  logic alloc_cancel;
  logic demand_claim;
  logic demand_fill;
  logic pf_fill;

  assign alloc_cancel = job_end_valid_i || job_abort_i[alloc_tag_q.job] ||
      (wdrop_valid_i && wdrop_blk_i == alloc_tag_q.blk);
  assign demand_claim = alloc_valid_q && !alloc_pf_q && pf_claim_i;
  assign demand_fill = alloc_valid_q && !alloc_pf_q && !pf_claim_i;
  assign pf_fill = alloc_valid_q && alloc_pf_q && pf_issue_i;

  // Request path
  logic accept_ok;
  logic hand_ok;
  logic claim_ok;
  logic issue_ok;

  assign accept_ok = !lookup_valid_q || lookup_leave;
  assign hand_ok = lookup_valid_q && !lookup_pf_q &&
      dm_slot_valid_i == (REQS'(1) << lookup_stream_q) && dm_entry_i == lookup_entry_q;
  assign claim_ok = alloc_valid_q && !alloc_pf_q;
  assign issue_ok = alloc_valid_q && alloc_pf_q && !alloc_cancel;

  logic ar_fire;
  logic ar_slot_ok;
  logic ar_held_q;
  logic ar_new;
  logic unused_channel_fields;

  assign ar_fire = ar_valid_i && ar_ready_i;
  assign ar_slot_ok = ((ar_i.id >> RSLOT_W) == '0);
  assign ar_new = ar_valid_i && !ar_held_q && ar_slot_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
    end else begin
      ar_held_q <= ar_valid_i && !ar_ready_i;
    end
  end
  assign unused_channel_fields = ^{ar_i, r_i};

  // Checked slots
  logic [CHECKED-1:0] fill_at;
  logic [CHECKED-1:0] claim_at;
  logic [CHECKED-1:0] ar_at;
  logic [CHECKED-1:0] beat_at;
  logic [CHECKED-1:0] landed_at;
  logic [CHECKED-1:0] free_at;
  logic [CHECKED-1:0] withdraw_at;
  logic [CHECKED-1:0] new_ar_at;
  logic [CHECKED-1:0] fill_ok;
  logic [CHECKED-1:0] slot_claim_ok;
  logic [CHECKED-1:0] ar_ok;
  logic [CHECKED-1:0] beat_ok;
  logic [CHECKED-1:0] landed_ok;
  logic [CHECKED-1:0] free_ok;
  logic [CHECKED-1:0] withdraw_ok;
  logic [CHECKED-1:0] new_ar_ok;

  for (genvar k = 0; k < CHECKED; k++) begin : g_slot
    rslot_t slot;
    assign slot = ALL_SLOTS ? rslot_t'(k) : track_slot_i;

    slot_state_e state_q;
    logic claimed_q;
    logic pf_q;
    owner_t owner_q;
    slot_tag_t tag_q;
    logic ar_due_q;
    logic in_flight_q;
    logic withdrawn_q;
    logic stop_q;
    blk_t burst_blk_q;

    // Events on this slot
    logic claim_here;
    logic fill_here;
    logic ar_here;
    logic beat_here;
    logic last_here;
    logic free_here;
    logic withdraw_here;
    logic live;
    logic retire;
    logic aborted;

    assign claim_here = demand_claim && alloc_hand_q == slot;
    assign fill_here = (demand_fill && alloc_hand_q == slot) || (pf_fill && alloc_slot_i == slot);
    assign ar_here = ar_fire && ar_slot_ok && rslot_t'(ar_i.id) == slot;
    assign beat_here = r_valid_i && rslot_t'(r_i.id) == slot;
    assign last_here = beat_here && r_i.last;
    assign free_here = free_valid_i && free_slot_i == slot;
    assign withdraw_here = withdraw_valid_i && withdraw_slot_i == slot;
    assign live = (state_q == SLOT_FETCHING) || (state_q == SLOT_VALID);

    // Retire rules of the read slot protocol. A claim in allocate wins over a
    // drop of the same cycle, because lookup saw no drop when it claimed.
    assign retire = live && (
        (!claimed_q && !claim_here && (
            (wdrop_valid_i && wdrop_blk_i == tag_q.blk) ||
            (job_end_valid_i && job_end_i == tag_q.job) ||
            job_abort_i[tag_q.job])) ||
        (claimed_q && sweep_i[owner_q]));

    // The job a claim in allocate gives the slot counts from that cycle
    assign aborted = live && job_abort_i[claim_here?alloc_tag_q.job : tag_q.job];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= SLOT_FREE;
        claimed_q <= 1'b0;
        pf_q <= 1'b0;
        owner_q <= '0;
        tag_q <= '0;
        ar_due_q <= 1'b0;
        in_flight_q <= 1'b0;
        withdrawn_q <= 1'b0;
        stop_q <= 1'b0;
        burst_blk_q <= '0;
      end else begin
        stop_q <= (state_q == SLOT_DROPPING) || retire || aborted;

        // Landing and retire. A slot whose burst was withdrawn has none in
        // flight, so a retire frees it at once.
        if (last_here) begin
          state_q <= (state_q == SLOT_FETCHING && !retire) ? SLOT_VALID : SLOT_FREE;
          in_flight_q <= 1'b0;
        end else if (retire) begin
          state_q <= (state_q == SLOT_VALID || withdrawn_q) ? SLOT_FREE : SLOT_DROPPING;
          withdrawn_q <= 1'b0;
        end

        // Withdrawn before its AR, freed if already retired
        if (withdraw_here) begin
          ar_due_q <= 1'b0;
          if (state_q == SLOT_DROPPING || retire) begin
            state_q <= SLOT_FREE;
          end else begin
            withdrawn_q <= 1'b1;
          end
        end

        // Consumed
        if (free_here) begin
          state_q <= SLOT_FREE;
        end

        // Claim of a prefetched slot
        if (claim_here) begin
          claimed_q <= 1'b1;
          owner_q   <= alloc_stream_q;
          tag_q.job <= alloc_tag_q.job;
        end

        // New burst, evicting a landed block
        if (fill_here) begin
          state_q <= SLOT_FETCHING;
          claimed_q <= !alloc_pf_q;
          pf_q <= alloc_pf_q;
          owner_q <= alloc_stream_q;
          tag_q <= alloc_tag_q;
          ar_due_q <= 1'b1;
          withdrawn_q <= 1'b0;
          burst_blk_q <= alloc_tag_q.blk;
        end

        if (ar_here) begin
          ar_due_q <= 1'b0;
          in_flight_q <= 1'b1;
        end
      end
    end

    // A burst fills a free slot, or evicts a landed unclaimed prefetch for a demand
    assign fill_at[k] = fill_here;
    assign fill_ok[k] = (state_q == SLOT_FREE && !ar_due_q && !in_flight_q) ||
        (state_q == SLOT_VALID && !claimed_q && !alloc_pf_q);

    // A claim takes an unclaimed live prefetch of the demand's context, epoch and block
    assign claim_at[k] = claim_here;
    assign slot_claim_ok[k] = live && pf_q && !claimed_q && tag_q.ctx == alloc_tag_q.ctx &&
        tag_q.epoch == alloc_tag_q.epoch && tag_q.blk == alloc_tag_q.blk;

    // The AR of a slot carries the block it was filled for, and the R beats
    // answer only that burst
    assign ar_at[k] = ar_here;
    assign ar_ok[k] = ar_due_q && !in_flight_q && ar_i.addr == blk_addr(burst_blk_q);
    assign beat_at[k] = beat_here;
    assign beat_ok[k] = in_flight_q;

    // Landed only with the slot's own complete burst, never in the cycle a
    // demand evicts it
    assign landed_at[k] = landed_i[slot];
    assign landed_ok[k] = (state_q == SLOT_VALID) && !fill_here;

    // Consumed only once, by its owner
    assign free_at[k] = free_here;
    assign free_ok[k] = (state_q == SLOT_VALID) && claimed_q;

    // A queued burst is withdrawn only once its slot is retired or its job
    // aborted, and no new AR follows a cycle that retired or aborted the slot
    assign withdraw_at[k] = withdraw_here;
    assign withdraw_ok[k] = ar_due_q && !in_flight_q &&
        (state_q == SLOT_DROPPING || retire || (aborted && (claimed_q || claim_here)));
    assign new_ar_at[k] = ar_new && rslot_t'(ar_i.id) == slot;
    assign new_ar_ok[k] = !stop_q;
  end

`ifdef FORMAL
  assert property (@(posedge clk_i) !rst_ni || !(dm_accept || pf_accept) || accept_ok);
  assert property (@(posedge clk_i) !rst_ni || !(|dm_slot_valid_i) || hand_ok);
  assert property (@(posedge clk_i) !rst_ni || !pf_claim_i || claim_ok);
  assert property (@(posedge clk_i) !rst_ni || !pf_issue_i || issue_ok);
  assert property (@(posedge clk_i) !rst_ni || ((fill_at & ~fill_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((claim_at & ~slot_claim_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((ar_at & ~ar_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((beat_at & ~beat_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((landed_at & ~landed_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((free_at & ~free_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((withdraw_at & ~withdraw_ok) == '0));
  assert property (@(posedge clk_i) !rst_ni || ((new_ar_at & ~new_ar_ok) == '0));
`else
`ifndef SYNTHESIS
  // Request path
  assert property (@(posedge clk_i) disable iff (!rst_ni) dm_accept || pf_accept |-> accept_ok)
  else $error("agt_strm_route_check request accepted over one still in lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |dm_slot_valid_i |-> hand_ok)
  else $error("agt_strm_route_check slot returned to a stream or entry without its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_claim_i |-> claim_ok)
  else $error("agt_strm_route_check claim without a demand in allocate");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_issue_i |-> issue_ok)
  else $error("agt_strm_route_check prefetch issued without a live prefetch in allocate");

  // Checked slots
  for (genvar k = 0; k < CHECKED; k++) begin : g_slot_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_at[k] |-> fill_ok[k])
    else $error("agt_strm_route_check slot %0d filled while in use", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) claim_at[k] |-> slot_claim_ok[k])
    else $error("agt_strm_route_check slot %0d claimed with other tags", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) ar_at[k] |-> ar_ok[k])
    else $error("agt_strm_route_check AR on slot %0d not the burst allocated", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_at[k] |-> beat_ok[k])
    else $error("agt_strm_route_check R beat on slot %0d without a burst", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) landed_at[k] |-> landed_ok[k])
    else $error("agt_strm_route_check slot %0d landed without its own burst", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_at[k] |-> free_ok[k])
    else $error("agt_strm_route_check slot %0d consumed twice or unowned", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_at[k] |-> withdraw_ok[k])
    else $error("agt_strm_route_check burst of slot %0d withdrawn without cause", g_slot[k].slot);
    assert property (@(posedge clk_i) disable iff (!rst_ni) new_ar_at[k] |-> new_ar_ok[k])
    else
      $error("agt_strm_route_check AR of slot %0d after it was retired or aborted", g_slot[k].slot);
  end
`endif
`endif

endmodule
