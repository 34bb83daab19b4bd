// Write engine of one AXI port
//
// The packer fills whole blocks into a small buffer of WBUF_BLOCKS blocks and
// commits each one. Committed blocks and status write-backs take a write-table
// entry, whose index is the AWID, and their data follows in AW order. An AW
// also drops the port's unclaimed landing slots of its block, and the table
// holds back reads of a block until its B response. Committed blocks of an
// aborted job that have no AW yet are skipped.
module agt_strm_wr_port
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Packer side
    output logic                                pk_space_o,
    input  logic                                pk_wr_valid_i,
    input  logic        [            CIB_W-1:0] pk_wr_cib_i,
    input  chunk_t                              pk_wr_data_i,
    input  logic                                pk_commit_valid_i,
    input  wr_block_t                           pk_commit_i,
    // Status write-back beat
    input  logic                                swb_valid_i,
    output logic                                swb_ready_o,
    input  swb_beat_t                           swb_i,
    input  logic        [AGT_CFG.job_slots-1:0] job_abort_i,
    // Outstanding write checks for the read side
    input  blk_t        [                  1:0] q_blk_i,
    output logic        [                  1:0] q_hit_o,
    output logic                                wdrop_valid_o,
    output blk_t                                wdrop_blk_o,
    // Completions
    output logic                                b_valid_o,
    output writer_t                             b_writer_o,
    output agt_job_t                            b_job_o,
    output logic                                b_err_o,
    output blk_t                                b_blk_o,
    output logic                                skip_valid_o,
    output writer_t                             skip_writer_o,
    output agt_job_t                            skip_job_o,
    output logic                                swb_done_valid_o,
    output logic                                swb_done_err_o,
    // AXI write channels
    output logic                                aw_valid_o,
    input  logic                                aw_ready_i,
    output agt_axi_ax_t                         aw_o,
    output logic                                w_valid_o,
    input  logic                                w_ready_i,
    output agt_axi_w_t                          w_o,
    input  logic                                b_valid_i,
    input  agt_axi_b_t                          b_i
);

  localparam int unsigned RAM_DEPTH = WBUF_BLOCKS * CHUNKS_PER_BLOCK;
  localparam int unsigned RAM_ADDR_W = WBUF_W + CIB_W;
  localparam int unsigned CNT_W = $clog2(WBUF_BLOCKS + 1);
  localparam int unsigned STATUS_LSB = AXI_DATA_W - 64;

  typedef enum logic [1:0] {
    WO_BLOCK,
    WO_SKIP,
    WO_SWB
  } worder_e;

  function automatic logic [WSLOT_W-1:0] first_free(input logic [WSLOTS-1:0] used);
    logic [WSLOT_W-1:0] idx;
    idx = '0;
    for (int i = WSLOTS - 1; i >= 0; i--) begin
      if (!used[i]) begin
        idx = WSLOT_W'(i);
      end
    end
    return idx;
  endfunction

  // Block queue
  wr_block_t [WBUF_BLOCKS-1:0] queue_q;
  logic [WBUF_W-1:0] fill_ptr_q;
  logic [WBUF_W-1:0] aw_ptr_q;
  logic [WBUF_W-1:0] send_ptr_q;
  logic [CNT_W-1:0] held_q;
  logic [CNT_W-1:0] pending_q;
  wr_block_t head;

  assign pk_space_o = (held_q != CNT_W'(WBUF_BLOCKS));
  assign head = queue_q[aw_ptr_q];

  // Status write-back holding register
  logic swb_busy_q;
  logic swb_issued_q;
  swb_beat_t swb_q;

  assign swb_ready_o = !swb_busy_q;

  // Write table, indexed by AWID
  logic [WSLOTS-1:0] wt_valid_q;
  logic [WSLOTS-1:0] wt_swb_q;
  blk_t [WSLOTS-1:0] wt_blk_q;
  writer_t [WSLOTS-1:0] wt_writer_q;
  agt_job_t [WSLOTS-1:0] wt_job_q;
  logic [WSLOT_W-1:0] wt_slot;
  logic wt_has_free;

  assign wt_has_free = ~&wt_valid_q;
  assign wt_slot = first_free(wt_valid_q);

  // AW issue
  logic aw_load;
  logic worder_ready;
  logic issue_swb;
  logic issue_block;
  logic issue_skip;
  logic issue_aw;
  blk_t issue_blk;
  worder_e worder_in;

  // A new address is issued only into an empty AW register. This keeps
  // aw_ready_i off the issue and drop paths into the read engine, at one idle
  // cycle per burst on AW, which the 16 W beats of a burst hide.
  assign aw_load = !aw_valid_o;

  always_comb begin
    issue_swb   = 1'b0;
    issue_block = 1'b0;
    issue_skip  = 1'b0;
    if (aw_load && worder_ready) begin
      if (swb_busy_q && !swb_issued_q && wt_has_free) begin
        issue_swb = 1'b1;
      end else if (pending_q != '0 && job_abort_i[head.job]) begin
        issue_skip = 1'b1;
      end else if (pending_q != '0 && wt_has_free) begin
        issue_block = 1'b1;
      end
    end
  end

  assign issue_aw = issue_swb || issue_block;
  assign issue_blk = issue_swb ? blk_t'(swb_q.addr >> BLOCK_SHIFT) : head.blk;
  assign wdrop_valid_o = issue_aw;
  assign wdrop_blk_o = issue_blk;
  assign skip_valid_o = issue_skip;
  assign skip_writer_o = head.writer;
  assign skip_job_o = head.job;

  always_comb begin
    if (issue_swb) begin
      worder_in = WO_SWB;
    end else if (issue_skip) begin
      worder_in = WO_SKIP;
    end else begin
      worder_in = WO_BLOCK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      aw_o <= '0;
    end else if (aw_load) begin
      aw_valid_o <= issue_aw;
      if (issue_swb) begin
        aw_o <= '{
            id: AXI_ID_W'(wt_slot),
            addr: swb_q.addr,
            len: 8'd0,
            size: 3'd6,
            burst: AXI_BURST_INCR,
            default: '0
        };
      end else begin
        aw_o <= '{
            id: AXI_ID_W'(wt_slot),
            addr: blk_addr(head.blk),
            len: 8'(AXI_BURST_BEATS - 1),
            size: 3'd6,
            burst: AXI_BURST_INCR,
            default: '0
        };
      end
    end else if (aw_ready_i) begin
      aw_valid_o <= 1'b0;
    end
  end

  // Outstanding write checks, including the AW issued this cycle
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      q_hit_o[k] = issue_aw && (issue_blk == q_blk_i[k]);
      for (int unsigned i = 0; i < WSLOTS; i++) begin
        if (wt_valid_q[i] && wt_blk_q[i] == q_blk_i[k]) begin
          q_hit_o[k] = 1'b1;
        end
      end
    end
  end

  // W order
  logic worder_valid;
  worder_e worder_head;
  logic worder_pop;
  logic [$clog2(WBUF_BLOCKS+2)-1:0] unused_worder_count;

  agt_fifo #(
      .T    (worder_e),
      .DEPTH(WBUF_BLOCKS + 1)
  ) u_worder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_aw || issue_skip),
      .in_ready_o (worder_ready),
      .in_i       (worder_in),
      .out_valid_o(worder_valid),
      .out_ready_i(worder_pop),
      .out_o      (worder_head),
      .count_o    (unused_worder_count)
  );

  // W beats, read one cycle ahead from the buffer lanes
  logic [BEAT_IDX_W-1:0] send_beat_q;
  logic [LANE_W-1:0] w_lane_q;
  logic w_swb_q;
  logic w_last_q;
  logic w_advance;
  logic send_read;
  logic send_swb;
  logic send_skip;
  logic send_last;
  logic block_freed;
  logic [LANE_W-1:0] send_lane;
  logic [CHUNK_BEATS-1:0][BEAT_W-1:0] lane_data;

  assign w_advance = !w_valid_o || w_ready_i;
  assign send_skip = worder_valid && worder_head == WO_SKIP;
  assign send_read = w_advance && worder_valid && worder_head == WO_BLOCK;
  assign send_swb = w_advance && worder_valid && worder_head == WO_SWB;
  assign send_last = (send_beat_q == BEAT_IDX_W'(AXI_BURST_BEATS - 1));
  assign worder_pop = send_skip || send_swb || (send_read && send_last);
  assign block_freed = send_skip || (send_read && send_last);

  if (CHUNK_BEATS > 1) begin : g_send_lane_multi
    assign send_lane = send_beat_q[LOG_CB-1:0];
  end else begin : g_send_lane_single
    assign send_lane = '0;
  end

  for (genvar lane = 0; lane < CHUNK_BEATS; lane++) begin : g_lane
    agt_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (send_read && send_lane == LANE_W'(lane)),
        .rd_addr_i(RAM_ADDR_W'({send_ptr_q, send_beat_q[BEAT_IDX_W-1:LOG_CB]})),
        .rd_data_o(lane_data[lane]),
        .wr_en_i  (pk_wr_valid_i),
        .wr_addr_i(RAM_ADDR_W'({fill_ptr_q, pk_wr_cib_i})),
        .wr_data_i(pk_wr_data_i[lane*BEAT_W+:BEAT_W])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= 1'b0;
      w_lane_q <= '0;
      w_swb_q <= 1'b0;
      w_last_q <= 1'b0;
      send_beat_q <= '0;
    end else if (w_advance) begin
      w_valid_o <= send_read || send_swb;
      w_lane_q  <= send_lane;
      w_swb_q   <= send_swb;
      w_last_q  <= send_swb || send_last;
      if (send_read) begin
        send_beat_q <= send_beat_q + 1'b1;
      end
    end
  end

  always_comb begin
    w_o.last = w_last_q;
    if (w_swb_q) begin
      w_o.data = {swb_q.status, STATUS_LSB'(0)};
      w_o.strb = {8'hFF, (AXI_STRB_W - 8)'(0)};
    end else begin
      w_o.data = lane_data[w_lane_q];
      w_o.strb = '1;
    end
  end

  // Queue and holding register state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= '0;
      aw_ptr_q <= '0;
      send_ptr_q <= '0;
      held_q <= '0;
      pending_q <= '0;
      swb_busy_q <= 1'b0;
      swb_issued_q <= 1'b0;
    end else begin
      if (pk_commit_valid_i) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (issue_block || issue_skip) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (block_freed) begin
        send_ptr_q <= send_ptr_q + 1'b1;
      end
      held_q <= held_q + CNT_W'(pk_commit_valid_i) - CNT_W'(block_freed);
      pending_q <= pending_q + CNT_W'(pk_commit_valid_i) - CNT_W'(issue_block || issue_skip);
      if (swb_valid_i && swb_ready_o) begin
        swb_busy_q   <= 1'b1;
        swb_issued_q <= 1'b0;
      end else begin
        if (issue_swb) begin
          swb_issued_q <= 1'b1;
        end
        if (w_valid_o && w_ready_i && w_swb_q) begin
          swb_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pk_commit_valid_i) begin
      queue_q[fill_ptr_q] <= pk_commit_i;
    end
    if (swb_valid_i && swb_ready_o) begin
      swb_q <= swb_i;
    end
  end

  // Write table
  logic [WSLOT_W-1:0] b_slot;

  assign b_slot = WSLOT_W'(b_i.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < WSLOTS; i++) begin
        if (issue_aw && wt_slot == WSLOT_W'(i)) begin
          wt_valid_q[i] <= 1'b1;
        end else if (b_valid_i && b_slot == WSLOT_W'(i)) begin
          wt_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_aw) begin
      wt_swb_q[wt_slot] <= issue_swb;
      wt_blk_q[wt_slot] <= issue_blk;
      wt_writer_q[wt_slot] <= head.writer;
      wt_job_q[wt_slot] <= head.job;
    end
  end

  assign b_valid_o = b_valid_i && !wt_swb_q[b_slot];
  assign b_writer_o = wt_writer_q[b_slot];
  assign b_job_o = wt_job_q[b_slot];
  assign b_err_o = b_i.resp[1];
  assign b_blk_o = wt_blk_q[b_slot];
  assign swb_done_valid_o = b_valid_i && wt_swb_q[b_slot];
  assign swb_done_err_o = b_i.resp[1];

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("agt_strm_wr_port AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("agt_strm_wr_port W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   swb_valid_i && !swb_ready_o |=> swb_valid_i && $stable(
      swb_i
  ))
  else $error("agt_strm_wr_port status beat dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> wt_valid_q[b_slot])
  else $error("agt_strm_wr_port B response with no write outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pk_wr_valid_i || pk_commit_valid_i) |-> pk_space_o)
  else $error("agt_strm_wr_port packer write with no free buffer block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= held_q)
  else $error("agt_strm_wr_port more blocks waiting for AW than held");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_aw |-> !(b_valid_i && b_slot == wt_slot))
  else $error("agt_strm_wr_port write table entry reused in its B cycle");
`endif

endmodule
