// Prefetcher
//
// Demand misses of all ports are taken one per cycle. In degree-one mode a
// miss on A prefetches A+1. In adaptive mode the context's eight table entries
// are read as one RAM word. The next stage compares them with the miss and
// takes each entry's distance from it, so the stage after only needs short
// compares and one add to pick the entry and write the word back. A miss on
// the same context waits until that write is done. No prefetch passes the
// operand's last block. The runs of blocks that result are spread over the
// ports, one block per port per cycle.
module agt_strm_pf
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  agt_pf_mode_e                         mode_i,
    // Misses of every port
    input  logic         [            PORTS-1:0] miss_valid_i,
    input  miss_t        [            PORTS-1:0] miss_i,
    // Job ends and aborts cancel every queued prefetch
    input  logic                                 job_end_valid_i,
    input  logic         [AGT_CFG.job_slots-1:0] job_abort_i,
    input  agt_ctx_t     [AGT_CFG.job_slots-1:0] job_ctx_i,
    // Prefetch requests to every port
    output logic         [            PORTS-1:0] pf_valid_o,
    input  logic         [            PORTS-1:0] pf_ready_i,
    output pf_req_t      [            PORTS-1:0] pf_o,
    // Measurement events
    output logic         [            PORTS-1:0] drop_o,
    output degree_t                              hit_degree_o
);

  localparam int unsigned CONTEXTS = AGT_CFG.contexts;
  localparam int unsigned ENTRIES = AGT_CFG.prefetch_entries;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned ROOM_W = BLK_W + 1;
  localparam int unsigned DIST_W = $clog2(PF_DEG_MAX + 2);

  typedef logic [ENTRY_W-1:0] rank_t;

  typedef struct packed {
    logic       valid;
    agt_epoch_t epoch;
    blk_t       next;
    degree_t    degree;
    rank_t      rank;
  } entry_t;

  typedef entry_t [ENTRIES-1:0] word_t;
  typedef logic [DIST_W-1:0] dist_t;

  // Cancel on a job end or the first cycle of an abort. Queued prefetches are
  // only hints, so we drop those of every job rather than track each job's.
  logic [AGT_CFG.job_slots-1:0] abort_q;
  logic cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= job_abort_i;
    end
  end
  assign cancel = job_end_valid_i || (|(job_abort_i & ~abort_q));

  // Per-port miss queues
  logic [PORTS-1:0] mq_valid;
  miss_t [PORTS-1:0] mq_head;
  logic [PORTS-1:0] mq_pop;
  logic [PORTS-1:0] mq_push;
  logic [PORTS-1:0] mq_ready;
  logic [PORTS-1:0][1:0] unused_mq_count;

  // A miss that finds its queue full is dropped
  assign mq_push = (mode_i != PF_OFF) ? miss_valid_i : '0;
  assign drop_o  = mq_push & ~mq_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_miss_queue
    agt_fifo #(
        .T    (miss_t),
        .DEPTH(2)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (cancel),
        .in_valid_i (mq_push[p]),
        .in_ready_o (mq_ready[p]),
        .in_i       (miss_i[p]),
        .out_valid_o(mq_valid[p]),
        .out_ready_i(mq_pop[p]),
        .out_o      (mq_head[p]),
        .count_o    (unused_mq_count[p])
    );
  end

  // Pipeline registers
  logic s1_valid_q;
  logic s1_adaptive_q;
  miss_t s1_miss_q;
  logic [ROOM_W-1:0] s1_room_q;
  logic s2_valid_q;
  logic s2_adaptive_q;
  miss_t s2_miss_q;
  degree_t s2_room_q;
  blk_t s2_first_q;
  word_t s2_word_q;
  logic [ENTRIES-1:0] s2_near_q;
  dist_t [ENTRIES-1:0] s2_dist_q;
  logic s2_hit_q;
  logic [ENTRY_W-1:0] s2_entry_q;
  logic s2_stall;

  // Stage 0, pick a miss and read its context's word
  logic [PORTS-1:0] sel_gnt;
  logic [PORT_W-1:0] sel_idx;
  logic sel_valid;
  miss_t sel_miss;
  logic same_ctx;
  logic s0_go;
  logic s1_go;

  agt_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (mq_valid),
      .advance_i(s0_go),
      .gnt_o    (sel_gnt),
      .gnt_idx_o(sel_idx),
      .valid_o  (sel_valid)
  );

  assign sel_miss = mq_head[sel_idx];
  assign same_ctx = (s1_valid_q && s1_adaptive_q && s1_miss_q.ctx == sel_miss.ctx) ||
      (s2_valid_q && s2_adaptive_q && s2_miss_q.ctx == sel_miss.ctx);
  assign s1_go = s1_valid_q && !s2_stall;
  assign s0_go = sel_valid && (!s1_valid_q || s1_go) && !same_ctx;
  assign mq_pop = s0_go ? sel_gnt : '0;

  // Table RAM and the valid bit of each context's word
  logic [CONTEXTS-1:0] ctx_valid_q;
  word_t rd_word;
  logic wr_en;
  word_t wr_word;

  agt_ram_1r1w #(
      .WIDTH($bits(word_t)),
      .DEPTH(CONTEXTS)
  ) u_table (
      .clk_i    (clk_i),
      .rd_en_i  (s0_go),
      .rd_addr_i(sel_miss.ctx),
      .rd_data_o(rd_word),
      .wr_en_i  (wr_en),
      .wr_addr_i(s2_miss_q.ctx),
      .wr_data_i(wr_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_adaptive_q <= 1'b0;
      s1_miss_q <= '0;
      s1_room_q <= '0;
    end else if (cancel) begin
      s1_valid_q <= 1'b0;
    end else if (s0_go || s1_go) begin
      s1_valid_q <= s0_go;
      s1_adaptive_q <= (mode_i == PF_ADAPTIVE);
      s1_miss_q <= sel_miss;
      s1_room_q <= {1'b0, sel_miss.oper_end} - {1'b0, sel_miss.blk};
    end
  end

  // Stage 1, compare the entries and take their distances from the miss
  word_t s1_word;
  logic [ENTRIES-1:0] s1_match;
  logic [ENTRIES-1:0] s1_near;
  dist_t [ENTRIES-1:0] s1_dist;
  logic s1_hit;
  logic [ENTRY_W-1:0] s1_entry;
  degree_t s1_room;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (ctx_valid_q[s1_miss_q.ctx]) begin
        s1_word[e] = rd_word[e];
      end else begin
        s1_word[e] = '{valid: 1'b0, epoch: '0, next: '0, degree: '0, rank: rank_t'(e)};
      end
      s1_match[e] = s1_word[e].valid && s1_word[e].epoch == s1_miss_q.epoch &&
          s1_word[e].next == s1_miss_q.blk;
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      blk_t distance;
      distance = s1_word[e].next - s1_miss_q.blk;
      s1_near[e] = s1_word[e].valid && s1_word[e].epoch == s1_miss_q.epoch &&
          (distance[BLK_W-1:DIST_W] == '0);
      s1_dist[e] = distance[DIST_W-1:0];
    end
    s1_hit   = |s1_match;
    s1_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (s1_match[e]) begin
        s1_entry = ENTRY_W'(e);
      end
    end
  end

  // Blocks left in the operand, clipped to the degree cap
  always_comb begin
    if (s1_room_q[ROOM_W-1]) begin
      s1_room = '0;
    end else if (s1_room_q > ROOM_W'(PF_DEG_MAX)) begin
      s1_room = degree_t'(PF_DEG_MAX);
    end else begin
      s1_room = degree_t'(s1_room_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_adaptive_q <= 1'b0;
      s2_miss_q <= '0;
      s2_room_q <= '0;
      s2_first_q <= '0;
      s2_word_q <= '0;
      s2_near_q <= '0;
      s2_dist_q <= '0;
      s2_hit_q <= 1'b0;
      s2_entry_q <= '0;
    end else if (cancel) begin
      s2_valid_q <= 1'b0;
    end else if (!s2_stall) begin
      s2_valid_q <= s1_valid_q;
      s2_adaptive_q <= s1_adaptive_q;
      s2_miss_q <= s1_miss_q;
      s2_room_q <= s1_room;
      s2_first_q <= s1_miss_q.blk + blk_t'(1);
      s2_word_q <= s1_word;
      s2_near_q <= s1_near;
      s2_dist_q <= s1_dist;
      s2_hit_q <= s1_hit;
      s2_entry_q <= s1_entry;
    end
  end

  // Stage 2, new entries and the prefetch run
  degree_t degree;
  degree_t count;
  dist_t advance;
  blk_t new_next;
  degree_t new_degree;
  logic [ENTRY_W-1:0] target;
  logic range_ready;
  pf_range_t range;

  always_comb begin
    logic [ENTRIES-1:0] holds_two;
    logic [ENTRIES-1:0] unused;
    logic found;

    degree = (s2_adaptive_q && s2_hit_q) ? s2_word_q[s2_entry_q].degree : degree_t'(1);
    count  = (s2_room_q < degree) ? s2_room_q : degree;

    // Entry to update, the hit or else the insertion victim
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      holds_two[e] = s2_near_q[e] && s2_dist_q[e] == dist_t'(2);
      unused[e] = !s2_word_q[e].valid || s2_word_q[e].epoch != s2_miss_q.epoch;
    end
    target = '0;
    found  = 1'b0;
    if (s2_hit_q) begin
      target = s2_entry_q;
      found  = 1'b1;
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!found && holds_two[e]) begin
        target = ENTRY_W'(e);
      end
    end
    found = found || (|holds_two);
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!found && unused[e]) begin
        target = ENTRY_W'(e);
      end
    end
    found = found || (|unused);
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!found && s2_word_q[e].rank == rank_t'(ENTRIES - 1)) begin
        target = ENTRY_W'(e);
      end
    end

    if (s2_hit_q) begin
      advance    = dist_t'(degree) + 1'b1;
      new_degree = (degree == degree_t'(PF_DEG_MAX)) ? degree : degree + 1'b1;
    end else begin
      advance    = dist_t'(2);
      new_degree = degree_t'(2);
    end
    new_next = s2_miss_q.blk + blk_t'(advance);

    // Write back with the target most recently used
    wr_word  = s2_word_q;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (ENTRY_W'(e) == target) begin
        wr_word[e] = '{
            valid: 1'b1,
            epoch: s2_miss_q.epoch,
            next: new_next,
            degree: new_degree,
            rank: '0
        };
      end else begin
        if (s2_word_q[e].rank < s2_word_q[target].rank) begin
          wr_word[e].rank = s2_word_q[e].rank + 1'b1;
        end
        if (s2_hit_q && s2_near_q[e] && s2_dist_q[e] == advance) begin
          wr_word[e].valid = 1'b0;
        end
      end
    end
  end

  assign range = '{
          ctx: s2_miss_q.ctx,
          epoch: s2_miss_q.epoch,
          job: s2_miss_q.job,
          first: s2_first_q,
          count: count
      };
  assign s2_stall = s2_valid_q && (count != '0) && !range_ready;
  assign wr_en = s2_valid_q && s2_adaptive_q && !s2_stall && !cancel;
  assign hit_degree_o = (wr_en && s2_hit_q) ? degree : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
    end else begin
      if (wr_en) begin
        ctx_valid_q[s2_miss_q.ctx] <= 1'b1;
      end
      for (int unsigned j = 0; j < AGT_CFG.job_slots; j++) begin
        if (job_abort_i[j]) begin
          ctx_valid_q[job_ctx_i[j]] <= 1'b0;
        end
      end
    end
  end

  // Runs of prefetch blocks
  logic rq_valid;
  pf_range_t rq_head;
  logic rq_pop;
  logic [1:0] unused_rq_count;

  agt_fifo #(
      .T    (pf_range_t),
      .DEPTH(2)
  ) u_range_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (cancel),
      .in_valid_i (s2_valid_q && count != '0),
      .in_ready_o (range_ready),
      .in_i       (range),
      .out_valid_o(rq_valid),
      .out_ready_i(rq_pop),
      .out_o      (rq_head),
      .count_o    (unused_rq_count)
  );

  // Spread a run over the ports
  logic gen_active_q;
  pf_range_t gen_q;
  logic [PORTS-1:0] port_ready;
  logic [PORTS-1:0] emit;
  logic [PORT_W:0] emitted;

  always_comb begin
    logic blocked;
    blocked = 1'b0;
    emitted = '0;
    emit = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      port_t port;
      port = blk_port(gen_q.first + blk_t'(k));
      if (gen_active_q && !blocked && 32'(gen_q.count) > k) begin
        if (port_ready[port]) begin
          emit[port] = 1'b1;
          emitted = emitted + 1'b1;
        end else begin
          blocked = 1'b1;
        end
      end
    end
  end

  assign rq_pop = rq_valid && (!gen_active_q || degree_t'(emitted) == gen_q.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_q <= '0;
    end else if (cancel) begin
      gen_active_q <= 1'b0;
    end else if (rq_pop) begin
      gen_active_q <= 1'b1;
      gen_q <= rq_head;
    end else if (gen_active_q) begin
      gen_q.first <= gen_q.first + blk_t'(emitted);
      gen_q.count <= gen_q.count - degree_t'(emitted);
      if (degree_t'(emitted) == gen_q.count) begin
        gen_active_q <= 1'b0;
      end
    end
  end

  // Per-port prefetch queues
  for (genvar p = 0; p < PORTS; p++) begin : g_pf_queue
    pf_req_t pf_in;
    logic [PORT_W-1:0] offset;
    logic [2:0] unused_count;

    assign offset = PORT_W'(p) - PORT_W'(blk_port(gen_q.first));
    assign pf_in = '{
            ctx: gen_q.ctx,
            epoch: gen_q.epoch,
            job: gen_q.job,
            blk: gen_q.first + blk_t'(offset)
        };

    agt_fifo #(
        .T    (pf_req_t),
        .DEPTH(4)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (cancel),
        .in_valid_i (emit[p]),
        .in_ready_o (port_ready[p]),
        .in_i       (pf_in),
        .out_valid_o(pf_valid_o[p]),
        .out_ready_i(pf_ready_i[p]),
        .out_o      (pf_o[p]),
        .count_o    (unused_count)
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> 32'(count) <= PF_DEG_MAX)
  else $error("agt_strm_pf degree past its cap");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_q && count != '0 |-> s2_miss_q.blk + blk_t'(count) <= s2_miss_q.oper_end)
  else $error("agt_strm_pf prefetch past the operand end");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_active_q |-> gen_q.count != '0)
  else $error("agt_strm_pf empty run in the generator");
  for (genvar p = 0; p < PORTS; p++) begin : g_abort_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pf_valid_o[p] |-> !(job_abort_i[pf_o[p].job] && abort_q[pf_o[p].job]))
    else $error("agt_strm_pf prefetch of a job aborted a cycle ago");
  end
`endif

endmodule
