// Packer for store streams
//
// Serves one store stream or one pass write stream at a time. A store's rows
// are read from the scratchpad into a row FIFO, with reads issued only against
// free FIFO space because responses cannot be held off, and a write stream's
// rows come from its vector assembler. The gearbox cuts the rows into chunks
// of CHUNK_BEATS beats, which go to the write buffer of their block's port, and
// the last chunk of a block commits it. A write stream's run is parked at the
// end of a group of nine blocks while a store waits, and resumes from there
// once the packer is free again. On abort, or when a write stream closes, the
// packer stops, waits for its reads to return and drops the partly filled
// block.
module agt_strm_pack
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Store streams
    input  logic         [          STREAMS-1:0] req_valid_i,
    input  pack_req_t    [          STREAMS-1:0] req_i,
    output logic         [          STREAMS-1:0] start_o,
    output logic         [          STREAMS-1:0] commit_o,
    output logic         [          STREAMS-1:0] finish_o,
    // Pass write streams
    input  logic                                 srun_valid_i,
    input  srun_t                                srun_i,
    output logic                                 srun_start_o,
    input  logic                                 srun_stop_i,
    input  logic                                 srow_valid_i,
    input  row_t                                 srow_i,
    output logic                                 srow_ready_o,
    output logic                                 s_commit_o,
    output logic                                 s_finish_o,
    input  logic         [AGT_CFG.job_slots-1:0] job_abort_i,
    // Scratchpad reads
    output logic                                 rd_req_valid_o,
    input  logic                                 rd_req_ready_i,
    output agt_vrd_req_t                         rd_req_o,
    input  logic                                 rd_rsp_valid_i,
    input  agt_vrd_rsp_t                         rd_rsp_i,
    // Write ports
    input  logic         [            PORTS-1:0] pk_space_i,
    output logic         [            PORTS-1:0] pk_wr_valid_o,
    output logic         [            CIB_W-1:0] pk_wr_cib_o,
    output chunk_t                               pk_wr_data_o,
    output logic         [            PORTS-1:0] pk_commit_valid_o,
    output wr_block_t                            pk_commit_o
);

  localparam int unsigned RB_DEPTH = 4;
  localparam int unsigned RB_CNT_W = $clog2(RB_DEPTH + 2);
  localparam int unsigned ROW_CNT_W = $clog2(ROWS_MAX + 1);
  localparam int unsigned OUT_W = $clog2(RB_DEPTH + 2);
  localparam int unsigned RUN_CNT_W = (CHUNK_CNT_W > SCHUNK_W) ? CHUNK_CNT_W : SCHUNK_W;

  // Nine blocks are the first block end at which the gearbox holds no part of
  // a row, so a parked run leaves nothing behind in the FIFO or the gearbox.
  localparam int unsigned GROUP_ROWS = 2 * CHUNKS_PER_BLOCK;
  localparam int unsigned GROUP_ROW_W = $clog2(GROUP_ROWS + 1);

  typedef enum logic [1:0] {
    PK_IDLE,
    PK_RUN,
    PK_FLUSH
  } pk_state_e;

  pk_state_e state_q;
  logic pass_q;
  agt_sid_t sid_q;
  stream_t stream_q;
  agt_job_t job_q;
  agt_row_t src_row_q;
  logic [ROW_CNT_W-1:0] rows_q;
  logic [ROW_CNT_W-1:0] rd_row_q;
  logic [RUN_CNT_W-1:0] chunks_q;
  logic [RUN_CNT_W-1:0] chunk_q;
  blk_t blk_q;
  logic [OUT_W-1:0] outstanding_q;
  logic abort;

  // Parked write stream run
  logic park_q;
  agt_job_t park_job_q;
  agt_sid_t park_sid_q;
  blk_t park_blk_q;
  logic [RUN_CNT_W-1:0] park_chunk_q;
  logic [RUN_CNT_W-1:0] park_chunks_q;
  logic yield_q;
  logic [GROUP_ROW_W-1:0] group_rows_q;
  logic group_full;
  logic hold_rows;
  logic park;

  assign abort = job_abort_i[job_q] || (pass_q && srun_stop_i);

  // Stream selection, the pass write stream as the last requester
  localparam int unsigned SEL_N = STREAMS + 1;
  localparam int unsigned SEL_W = $clog2(SEL_N);
  logic [SEL_N-1:0] sel_gnt;
  logic [SEL_W-1:0] sel_idx;
  logic sel_pass;
  logic sel_valid;
  logic take;
  pack_req_t sel_task;
  logic [LOGN_W-1:0] row_shift;
  logic [ROW_CNT_W-1:0] sel_rows;
  logic [CHUNK_CNT_W-1:0] sel_chunks;

  agt_rr_arb #(
      .N(SEL_N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ({srun_valid_i || park_q, req_valid_i}),
      .advance_i(take),
      .gnt_o    (sel_gnt),
      .gnt_idx_o(sel_idx),
      .valid_o  (sel_valid)
  );

  assign take = (state_q == PK_IDLE) && sel_valid;
  assign sel_pass = sel_gnt[STREAMS];

  // The pass write stream is told apart by its grant bit
  logic unused_sel_idx;
  assign unused_sel_idx = ^sel_idx;
  assign sel_task = req_i[stream_t'(sel_idx)];
  assign row_shift = sel_task.log_n - LOGN_W'(LOG_ROW_COEFS);
  assign sel_rows = ROW_CNT_W'(1) << row_shift;
  assign sel_chunks = CHUNK_CNT_W'(sel_rows >> 1) * CHUNK_CNT_W'(PAIR_CHUNKS);
  assign start_o = take ? sel_gnt[STREAMS-1:0] : '0;
  assign srun_start_o = take && sel_pass && !park_q;

  // Scratchpad read requests, held in a register until accepted
  logic [RB_CNT_W-1:0] rb_count;
  logic rd_load;
  logic rd_issue;

  assign rd_load = !rd_req_valid_o || rd_req_ready_i;
  assign rd_issue = rd_load && (state_q == PK_RUN) && !pass_q && !abort && (rd_row_q != rows_q) &&
      (32'(outstanding_q) + 32'(rb_count) < RB_DEPTH + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o <= '0;
    end else if (rd_load) begin
      rd_req_valid_o <= rd_issue;
      rd_req_o.job   <= job_q;
      rd_req_o.addr  <= {BANKS{src_row_q + agt_row_t'(rd_row_q)}};
      rd_req_o.rot   <= agt_row_skew(agt_row_t'(rd_row_q));
    end
  end

  // Uncorrectable words fault the job in the scratchpad itself
  logic unused_rsp_err;
  assign unused_rsp_err = rd_rsp_i.err;

  // Row FIFO
  logic rb_valid;
  logic rb_ready;
  row_t rb_row;
  logic flush;
  logic srow_fire;

  assign flush = (state_q == PK_FLUSH);

  // A write stream's rows take the FIFO space that scratchpad reads would
  assign srow_ready_o = (state_q == PK_RUN) && pass_q && !abort && !hold_rows &&
      (32'(rb_count) < RB_DEPTH + 1);
  assign srow_fire = srow_valid_i && srow_ready_o;

  agt_strm_row_buf #(
      .WIDTH(ROW_BITS),
      .DEPTH(RB_DEPTH)
  ) u_row_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i ((rd_rsp_valid_i || srow_fire) && !flush),
      .in_i       (pass_q ? srow_i : rd_rsp_i.data),
      .out_valid_o(rb_valid),
      .out_ready_i(rb_ready),
      .out_o      (rb_row),
      .count_o    (rb_count)
  );

  // Rows to chunks
  logic   gb_valid;
  logic   gb_ready;
  chunk_t gb_chunk;
  logic   gb_empty;

  agt_strm_gearbox #(
      .UNIT_W   (UNIT_BITS),
      .IN_UNITS (ROW_UNITS),
      .OUT_UNITS(CHUNK_UNITS)
  ) u_gearbox (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (rb_valid && !flush),
      .in_ready_o (rb_ready),
      .in_i       (rb_row),
      .out_valid_o(gb_valid),
      .out_ready_i(gb_ready),
      .out_o      (gb_chunk),
      .empty_o    (gb_empty)
  );

  // Yield to a waiting store at the end of the group
  assign group_full = (32'(group_rows_q) == GROUP_ROWS);
  assign hold_rows = yield_q && group_full;
  assign park = (state_q == PK_RUN) && pass_q && !abort && hold_rows && (rb_count == '0) &&
      gb_empty && (chunk_q != chunks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q <= 1'b0;
      group_rows_q <= '0;
    end else begin
      yield_q <= (req_valid_i != '0);
      if (take) begin
        group_rows_q <= '0;
      end else if (srow_fire) begin
        group_rows_q <= group_full ? GROUP_ROW_W'(1) : group_rows_q + 1'b1;
      end
    end
  end

  // Chunks to write ports
  logic [CIB_W-1:0] cib;
  port_t port;
  logic chunk_fire;
  logic block_end;
  logic limb_end;

  assign cib = chunk_q[CIB_W-1:0];
  assign port = blk_port(blk_q);
  assign gb_ready = (state_q == PK_RUN) && !abort && pk_space_i[port];
  assign chunk_fire = gb_valid && gb_ready;
  assign block_end = (cib == CIB_W'(CHUNKS_PER_BLOCK - 1));
  assign limb_end = (chunk_q == chunks_q - 1'b1);
  assign pk_wr_cib_o = cib;
  assign pk_wr_data_o = gb_chunk;
  assign pk_commit_o = '{
          blk: blk_q,
          writer: '{pass: pass_q, stream: stream_q, sid: sid_q},
          job: job_q
      };

  always_comb begin
    pk_wr_valid_o = '0;
    pk_commit_valid_o = '0;
    commit_o = '0;
    finish_o = '0;
    s_commit_o = 1'b0;
    s_finish_o = 1'b0;
    if (chunk_fire) begin
      pk_wr_valid_o[port] = 1'b1;
      if (block_end) begin
        pk_commit_valid_o[port] = 1'b1;
        commit_o[stream_q] = !pass_q;
        s_commit_o = pass_q;
      end
      if (limb_end) begin
        finish_o[stream_q] = !pass_q;
        s_finish_o = pass_q;
      end
    end
    if (flush && outstanding_q == '0 && !rd_req_valid_o) begin
      finish_o[stream_q] = !pass_q;
      s_finish_o = pass_q;
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PK_IDLE;
      pass_q <= 1'b0;
      sid_q <= '0;
      stream_q <= '0;
      job_q <= '0;
      src_row_q <= '0;
      rows_q <= '0;
      rd_row_q <= '0;
      chunks_q <= '0;
      chunk_q <= '0;
      blk_q <= '0;
      outstanding_q <= '0;
      park_q <= 1'b0;
      park_job_q <= '0;
      park_sid_q <= '0;
      park_blk_q <= '0;
      park_chunk_q <= '0;
      park_chunks_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(rd_issue) - OUT_W'(rd_rsp_valid_i);
      if (rd_issue) begin
        rd_row_q <= rd_row_q + 1'b1;
      end
      if (chunk_fire) begin
        chunk_q <= chunk_q + 1'b1;
        if (block_end) begin
          blk_q <= blk_q + 1'b1;
        end
      end
      unique case (state_q)
        PK_IDLE: begin
          if (take) begin
            state_q <= PK_RUN;
            pass_q <= sel_pass;
            sid_q <= srun_i.sid;
            stream_q <= stream_t'(sel_idx);
            src_row_q <= sel_task.src_row;
            rows_q <= sel_rows;
            rd_row_q <= '0;
            chunk_q <= '0;
            if (sel_pass && park_q) begin
              park_q <= 1'b0;
              sid_q <= park_sid_q;
              job_q <= park_job_q;
              chunk_q <= park_chunk_q;
              chunks_q <= park_chunks_q;
              blk_q <= park_blk_q;
            end else if (sel_pass) begin
              job_q <= srun_i.job;
              chunks_q <= RUN_CNT_W'(srun_i.chunks);
              blk_q <= srun_i.blk;
            end else begin
              job_q <= sel_task.job;
              chunks_q <= RUN_CNT_W'(sel_chunks);
              blk_q <= sel_task.blk;
            end
          end
        end
        PK_RUN: begin
          if (abort) begin
            state_q <= PK_FLUSH;
          end else if (chunk_fire && limb_end) begin
            state_q <= PK_IDLE;
          end else if (park) begin
            state_q <= PK_IDLE;
            park_q <= 1'b1;
            park_job_q <= job_q;
            park_sid_q <= sid_q;
            park_blk_q <= blk_q;
            park_chunk_q <= chunk_q;
            park_chunks_q <= chunks_q;
          end
        end
        PK_FLUSH: begin
          if (outstanding_q == '0 && !rd_req_valid_o) begin
            state_q <= PK_IDLE;
          end
        end
        default: state_q <= PK_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("agt_strm_pack scratchpad read changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> outstanding_q != '0)
  else $error("agt_strm_pack scratchpad response with no read outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == PK_IDLE) |-> gb_empty)
  else $error("agt_strm_pack limb ended with data left in the gearbox");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == PK_IDLE) |-> outstanding_q == '0)
  else $error("agt_strm_pack idle with scratchpad reads outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q |-> outstanding_q == '0)
  else $error("agt_strm_pack scratchpad read during a write stream run");
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_q |-> !srun_valid_i)
  else $error("agt_strm_pack new write stream run while another is parked");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   park_q |-> !((state_q != PK_IDLE) && pass_q))
  else $error("agt_strm_pack write stream run beside a parked one");
  assert property (@(posedge clk_i) disable iff (!rst_ni) park |-> chunk_q[CIB_W-1:0] == '0)
  else $error("agt_strm_pack write stream parked inside a block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) park |-> yield_q)
  else $error("agt_strm_pack write stream parked with no store waiting");
`endif

endmodule
