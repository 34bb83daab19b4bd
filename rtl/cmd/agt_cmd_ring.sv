// Context table, doorbells, descriptor fetch and context events
//
// Every context keeps its ring indices, its state and up to two fetched
// descriptors, which sit in a shared RAM of two entries per context. Fetches
// are picked round robin over the contexts that have room and unfetched
// descriptors. A context has one fetch in flight at a time because the fetch
// response carries no tag to order two of them. Doorbells, kills, faults and
// the ends of jobs all update the same table, and every event towards agt_csr
// leaves through one register.
module agt_cmd_ring
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter type dfetch_req_t = agt_dfetch_req_t,
    parameter type dfetch_rsp_t = agt_dfetch_rsp_t,
    localparam int unsigned CONTEXTS = AGT_CFG.contexts,
    localparam type ring_idx_t = logic [RING_IDX_W-1:0]
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  agt_ctx_cfg_t    [CONTEXTS-1:0] ctx_cfg_i,
    input  logic                           doorbell_valid_i,
    input  agt_doorbell_t                  doorbell_i,
    input  logic                           kill_valid_i,
    input  agt_ctx_t                       kill_ctx_i,
    input  logic                           clear_valid_i,
    input  agt_ctx_t                       clear_ctx_i,
    output agt_ctx_state_t  [CONTEXTS-1:0] ctx_state_o,
    output ring_idx_t       [CONTEXTS-1:0] ctx_tail_o,
    output logic                           ctx_event_valid_o,
    output agt_ctx_event_t                 ctx_event_o,
    output logic                           dfetch_req_valid_o,
    input  logic                           dfetch_req_ready_i,
    output dfetch_req_t                    dfetch_req_o,
    input  logic                           dfetch_rsp_valid_i,
    output logic                           dfetch_rsp_ready_o,
    input  dfetch_rsp_t                    dfetch_rsp_i,
    output logic            [CONTEXTS-1:0] ctx_ready_o,
    input  logic                           desc_rd_en_i,
    input  agt_ctx_t                       desc_rd_ctx_i,
    output logic            [  DESC_W-1:0] desc_rd_data_o,
    input  logic                           dispatch_valid_i,
    input  agt_ctx_t                       dispatch_ctx_i,
    input  logic                           finish_valid_i,
    output logic                           finish_ready_o,
    input  agt_cmd_finish_t                finish_i
);

  localparam int unsigned ENTRY_W = 12;
  localparam int unsigned BASE_W = AXI_ADDR_W - 6;
  localparam int unsigned LIMIT_W = RING_IDX_W + 1;

  typedef logic [ENTRY_W-1:0] ring_entry_t;
  typedef logic [BASE_W-1:0] ring_base_t;

  typedef struct packed {
    ring_idx_t tail;
    ring_idx_t head;
    ring_idx_t fetch_idx;
    logic [1:0] fetched;
    logic rd_entry;
    logic busy;
    logic faulted;
    logic killing;
    logic fetch_busy;
    logic fetch_drop;
  } ctx_rec_t;

  localparam ctx_rec_t CTX_IDLE = '0;

  function automatic ring_entry_t ring_entry(input ring_entry_t idx, input logic [3:0] log2);
    return idx & ~({ENTRY_W{1'b1}} << log2);
  endfunction

  ctx_rec_t [CONTEXTS-1:0] ctx_q;
  ctx_rec_t [CONTEXTS-1:0] ctx_d;

  // Doorbell check
  logic db_valid_q;
  agt_doorbell_t db_q;
  ring_idx_t db_pending;
  logic [LIMIT_W-1:0] db_limit;
  logic db_live;
  logic db_over;
  logic db_fault;
  logic db_tail_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_valid_q <= 1'b0;
    end else begin
      db_valid_q <= doorbell_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (doorbell_valid_i) begin
      db_q <= doorbell_i;
    end
  end

  assign db_pending = db_q.tail - ctx_q[db_q.ctx].head;
  assign db_limit = LIMIT_W'(1) << ctx_cfg_i[db_q.ctx].ring_log2;
  assign db_over = LIMIT_W'(db_pending) > db_limit;
  assign db_live = db_valid_q && !ctx_q[db_q.ctx].killing;
  assign db_fault = db_live && db_over;
  assign db_tail_write = db_live && !db_over;

  // Fetch pick
  logic [CONTEXTS-1:0] fetch_elig;
  logic [CONTEXTS-1:0] fetch_gnt;
  agt_ctx_t fetch_ctx;
  logic fetch_any;
  logic pick_fire;
  logic pick_valid_q;
  agt_ctx_t pick_ctx_q;
  ring_entry_t pick_entry_q;
  ring_base_t pick_base_q;
  logic req_valid_q;
  dfetch_req_t req_q;
  logic req_load;

  // A context whose fetch failed waits here until the fault is decided
  logic ffault_valid_q;
  agt_ctx_t ffault_ctx_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_fetch_elig
    assign fetch_elig[c] = ctx_cfg_i[c].enable && !ctx_q[c].faulted && !ctx_q[c].killing &&
        !ctx_q[c].fetch_busy && !ctx_q[c].fetched[1] && (ctx_q[c].tail != ctx_q[c].fetch_idx) &&
        !(ffault_valid_q && ffault_ctx_q == agt_ctx_t'(c));
  end

  agt_rr_arb #(
      .N(CONTEXTS)
  ) u_fetch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fetch_elig),
      .advance_i(pick_fire),
      .gnt_o    (fetch_gnt),
      .gnt_idx_o(fetch_ctx),
      .valid_o  (fetch_any)
  );

  assign req_load  = pick_valid_q && (!req_valid_q || dfetch_req_ready_i);
  assign pick_fire = fetch_any && (!pick_valid_q || req_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else begin
      if (pick_fire) begin
        pick_valid_q <= 1'b1;
      end else if (req_load) begin
        pick_valid_q <= 1'b0;
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (dfetch_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Descriptor address, one wide add after the pick
  always_ff @(posedge clk_i) begin
    if (pick_fire) begin
      pick_ctx_q <= fetch_ctx;
      pick_entry_q <= ring_entry(
          ENTRY_W'(ctx_q[fetch_ctx].fetch_idx), ctx_cfg_i[fetch_ctx].ring_log2
      );
      pick_base_q <= ctx_cfg_i[fetch_ctx].ring_base;
    end
    if (req_load) begin
      req_q.ctx  <= pick_ctx_q;
      req_q.addr <= {pick_base_q + BASE_W'(pick_entry_q), 6'b0};
    end
  end

  assign dfetch_req_valid_o = req_valid_q;
  assign dfetch_req_o = req_q;

  // Fetch response
  ring_entry_t rsp_entry;
  logic rsp_entry_slot;
  logic rsp_fire;
  logic rsp_drop;
  logic rsp_keep;
  logic rsp_fault;
  ring_entry_t ffault_entry_q;
  logic ffault_emit;
  agt_addr_t ffault_addr;

  assign dfetch_rsp_ready_o = !ffault_valid_q;
  assign rsp_fire = dfetch_rsp_valid_i && dfetch_rsp_ready_o;
  assign rsp_entry = ENTRY_W'(ctx_q[dfetch_rsp_i.ctx].fetch_idx) - 1'b1;
  assign rsp_entry_slot = ctx_q[dfetch_rsp_i.ctx].rd_entry ^ ctx_q[dfetch_rsp_i.ctx].fetched[0];
  assign rsp_drop = ctx_q[dfetch_rsp_i.ctx].fetch_drop || ctx_q[dfetch_rsp_i.ctx].killing ||
      (kill_valid_i && (kill_ctx_i == dfetch_rsp_i.ctx));
  assign rsp_keep = rsp_fire && !rsp_drop && !dfetch_rsp_i.err;
  assign rsp_fault = rsp_fire && !rsp_drop && dfetch_rsp_i.err;

  // The failed fetch is the one before the fetch index, so its address is
  // formed a cycle later from the held entry. The context is marked faulted in
  // the cycle its event is registered, like every other fault, so a clear in
  // that cycle loses and a later one wins in both agt_cmd and agt_csr.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffault_valid_q <= 1'b0;
    end else if (rsp_fault) begin
      ffault_valid_q <= 1'b1;
    end else if (ffault_emit) begin
      ffault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fault) begin
      ffault_ctx_q   <= dfetch_rsp_i.ctx;
      ffault_entry_q <= ring_entry(rsp_entry, ctx_cfg_i[dfetch_rsp_i.ctx].ring_log2);
    end
  end

  assign ffault_addr = {ctx_cfg_i[ffault_ctx_q].ring_base + BASE_W'(ffault_entry_q), 6'b0};

  // Descriptor store
  logic [$clog2(2*CONTEXTS)-1:0] ram_wr_addr;
  logic [$clog2(2*CONTEXTS)-1:0] ram_rd_addr;

  assign ram_wr_addr = {dfetch_rsp_i.ctx, rsp_entry_slot};
  assign ram_rd_addr = {desc_rd_ctx_i, ctx_q[desc_rd_ctx_i].rd_entry};

  agt_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(2 * CONTEXTS)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .rd_en_i  (desc_rd_en_i),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(desc_rd_data_o),
      .wr_en_i  (rsp_keep),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(dfetch_rsp_i.desc[DESC_W-1:0])
  );

  // Job ends
  logic fin_fire;
  logic fin_killed;
  logic fin_fault;
  logic fin_event;

  assign finish_ready_o = !db_fault && !ffault_valid_q;
  assign fin_fire = finish_valid_i && finish_ready_o;
  assign fin_killed = (finish_i.code == CODE_KILLED);
  assign fin_fault = !fin_killed && (finish_i.err || (finish_i.code == CODE_FAULT));
  assign fin_event = fin_fire && !fin_killed;

  // Kill completion, once the job and any fetch of the context are done
  logic [CONTEXTS-1:0] kdone_req;
  logic [CONTEXTS-1:0] kdone_gnt;
  agt_ctx_t kdone_ctx;
  logic kdone_any;
  logic kdone_fire;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_kdone_req
    assign kdone_req[c] = ctx_q[c].killing && !ctx_q[c].busy && !ctx_q[c].fetch_busy;
  end

  assign ffault_emit = ffault_valid_q && !db_fault;
  assign kdone_fire  = kdone_any && !db_fault && !ffault_valid_q && !fin_event;

  agt_rr_arb #(
      .N(CONTEXTS)
  ) u_kdone_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (kdone_req),
      .advance_i(kdone_fire),
      .gnt_o    (kdone_gnt),
      .gnt_idx_o(kdone_ctx),
      .valid_o  (kdone_any)
  );

  // Context table update
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      logic hit_tail;
      logic hit_pick;
      logic hit_rsp;
      logic hit_disp;
      logic hit_fin;
      logic hit_kill;
      logic hit_clear;
      logic fault_now;
      ctx_rec_t rec;

      rec = ctx_q[c];
      hit_tail = db_tail_write && (db_q.ctx == agt_ctx_t'(c));
      hit_pick = pick_fire && fetch_gnt[c];
      hit_rsp = rsp_fire && (dfetch_rsp_i.ctx == agt_ctx_t'(c));
      hit_disp = dispatch_valid_i && (dispatch_ctx_i == agt_ctx_t'(c));
      hit_fin = fin_fire && (finish_i.ctx == agt_ctx_t'(c));
      hit_kill = kill_valid_i && (kill_ctx_i == agt_ctx_t'(c)) && !rec.killing;
      hit_clear = clear_valid_i && (clear_ctx_i == agt_ctx_t'(c)) && !rec.killing;
      fault_now = (db_fault && (db_q.ctx == agt_ctx_t'(c))) ||
          (ffault_emit && (ffault_ctx_q == agt_ctx_t'(c))) || (hit_fin && fin_fault);

      if (hit_tail) begin
        rec.tail = db_q.tail;
      end
      if (hit_pick) begin
        rec.fetch_busy = 1'b1;
        rec.fetch_idx  = rec.fetch_idx + 1'b1;
      end
      if (hit_rsp) begin
        rec.fetch_busy = 1'b0;
        rec.fetch_drop = 1'b0;
      end
      rec.fetched = rec.fetched + 2'(hit_rsp && rsp_keep) - 2'(hit_disp);
      if (hit_disp) begin
        rec.busy = 1'b1;
        rec.rd_entry = !rec.rd_entry;
      end
      if (hit_fin) begin
        rec.busy = 1'b0;
        rec.head = rec.head + 1'b1;
      end
      if (hit_clear) begin
        rec.faulted = 1'b0;
      end
      if (fault_now) begin
        rec.faulted = 1'b1;
      end
      if (hit_kill) begin
        rec.killing = 1'b1;
      end

      // Discard what was fetched ahead, and drop the data of a fetch in flight
      if (fault_now || hit_kill || (hit_rsp && rsp_fault)) begin
        rec.fetched = '0;
        rec.fetch_idx = rec.head + RING_IDX_W'(rec.busy);
        rec.fetch_drop = rec.fetch_busy;
      end

      if (kdone_fire && kdone_gnt[c]) begin
        rec = CTX_IDLE;
      end

      ctx_d[c] = rec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '{default: CTX_IDLE};
    end else begin
      ctx_q <= ctx_d;
    end
  end

  // Events, one per cycle
  logic event_valid_q;
  agt_ctx_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= db_fault || ffault_emit || fin_event || kdone_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_fault) begin
      event_q <= '{ctx: db_q.ctx, kind: EVENT_FAULT, cause: CAUSE_DOORBELL, addr: '0};
    end else if (ffault_emit) begin
      event_q <= '{ctx: ffault_ctx_q, kind: EVENT_FAULT, cause: CAUSE_FETCH, addr: ffault_addr};
    end else if (fin_event) begin
      if (finish_i.err) begin
        event_q <= '{
            ctx: finish_i.ctx,
            kind: EVENT_FAULT,
            cause: CAUSE_STATUS,
            addr: finish_i.desc_addr
        };
      end else if (finish_i.code == CODE_FAULT) begin
        event_q <= '{
            ctx: finish_i.ctx,
            kind: EVENT_FAULT,
            cause: finish_i.cause,
            addr: finish_i.fault_addr
        };
      end else begin
        event_q <= '{ctx: finish_i.ctx, kind: EVENT_DONE, cause: CAUSE_NONE, addr: '0};
      end
    end else if (kdone_fire) begin
      event_q <= '{ctx: kdone_ctx, kind: EVENT_KILLED, cause: CAUSE_NONE, addr: '0};
    end
  end

  assign ctx_event_valid_o = event_valid_q;
  assign ctx_event_o = event_q;

  // Context outputs
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx_out
    assign ctx_state_o[c] = '{
            head: ctx_q[c].head,
            busy: ctx_q[c].busy,
            faulted: ctx_q[c].faulted,
            killing: ctx_q[c].killing
        };
    assign ctx_tail_o[c] = ctx_q[c].tail;
    assign ctx_ready_o[c] = ctx_cfg_i[c].enable && !ctx_q[c].faulted && !ctx_q[c].killing &&
        !ctx_q[c].busy && (ctx_q[c].fetched != '0);
  end

`ifndef SYNTHESIS
  // Fetch request handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dfetch_req_valid_o && !dfetch_req_ready_i |=>
                   dfetch_req_valid_o && $stable(
      dfetch_req_o
  ))
  else $error("agt_cmd_ring fetch request changed while stalled");

  // Responses and ends only for contexts waiting on them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dfetch_rsp_valid_i |-> ctx_q[dfetch_rsp_i.ctx].fetch_busy)
  else $error("agt_cmd_ring fetch response without a fetch in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_valid_i |-> ctx_q[finish_i.ctx].busy)
  else $error("agt_cmd_ring job end for a context without a job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dispatch_valid_i |-> ctx_ready_o[dispatch_ctx_i])
  else $error("agt_cmd_ring dispatch of a context that is not ready");
  // A kill or fault can empty the buffer between the dispatcher's pick and its
  // read. The read is then harmless, because the dispatcher drops the job at issue.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   desc_rd_en_i |-> ctx_q[desc_rd_ctx_i].fetched != '0
                   || ctx_q[desc_rd_ctx_i].killing || ctx_q[desc_rd_ctx_i].faulted
                   || (ffault_valid_q && ffault_ctx_q == desc_rd_ctx_i))
  else $error("agt_cmd_ring read of an empty descriptor buffer");

  // Two descriptors ahead at most
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(ctx_q[c].fetched) + 32'(ctx_q[c].fetch_busy && !ctx_q[c].fetch_drop) <= 2)
    else $error("agt_cmd_ring context %0d holds more than two descriptors", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_q[c].fetch_drop |-> ctx_q[c].fetch_busy)
    else $error("agt_cmd_ring context %0d drops a fetch that is not in flight", c);

    // agt_csr shows the fault record exactly while faulted is set, so
    // faulted rises only with the fault event and falls only at a clear or
    // at the end of a kill
    logic fault_event;
    logic killed_event;
    logic faulted_q;
    logic clear_q;

    assign fault_event = event_valid_q && event_q.ctx == agt_ctx_t'(c) &&
        event_q.kind == EVENT_FAULT;
    assign killed_event = event_valid_q && event_q.ctx == agt_ctx_t'(c) &&
        event_q.kind == EVENT_KILLED;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        faulted_q <= 1'b0;
        clear_q   <= 1'b0;
      end else begin
        faulted_q <= ctx_q[c].faulted;
        clear_q   <= clear_valid_i && clear_ctx_i == agt_ctx_t'(c);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !faulted_q && ctx_q[c].faulted |-> fault_event)
    else $error("agt_cmd_ring context %0d faulted without its fault event", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     faulted_q && !ctx_q[c].faulted |-> clear_q || killed_event)
    else $error("agt_cmd_ring context %0d fault cleared without a clear or kill", c);
  end
`endif

endmodule
