// Pass write streams of every job slot
//
// A write stream is opened with its first block and its length and then takes
// the result vectors of one ALU pass. We assemble the vectors into rows, and
// the packer writes the rows of one stream at a time as whole blocks in order,
// starting with the stream's first vector. The stream ends when the B response
// of its last block has returned, or, once a kill, a job end or a vector with
// err has closed it, when its blocks in flight are done. A closed stream drops
// its vectors at full rate.
module agt_strm_wstream
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type open_t = agt_stream_open_t,
    parameter type vec_t  = agt_stream_t,
    parameter type end_t  = agt_stream_end_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Openings
    input  logic                             open_valid_i,
    output logic                             open_ready_o,
    input  open_t                            open_i,
    // Result vectors
    input  logic                             vec_valid_i,
    output logic                             vec_ready_o,
    input  vec_t                             vec_i,
    // Job lifecycle
    input  logic     [AGT_CFG.job_slots-1:0] job_abort_i,
    input  logic                             job_end_valid_i,
    input  agt_job_t                         job_end_i,
    // Packer
    output logic                             srun_valid_o,
    output srun_t                            srun_o,
    input  logic                             srun_start_i,
    output logic                             srun_stop_o,
    output logic                             srow_valid_o,
    output row_t                             srow_o,
    input  logic                             srow_ready_i,
    input  logic                             s_commit_i,
    input  logic                             s_finish_i,
    // Write responses and skipped blocks of every port
    input  logic     [            PORTS-1:0] b_valid_i,
    input  logic     [            PORTS-1:0] b_err_i,
    input  writer_t  [            PORTS-1:0] b_writer_i,
    input  agt_job_t [            PORTS-1:0] b_job_i,
    input  blk_t     [            PORTS-1:0] b_blk_i,
    input  logic     [            PORTS-1:0] skip_valid_i,
    input  writer_t  [            PORTS-1:0] skip_writer_i,
    input  agt_job_t [            PORTS-1:0] skip_job_i,
    // Stream ends
    output logic                             end_valid_o,
    output end_t                             end_o
);

  localparam int unsigned CNT_W = STREAM_BLOCKS_W + 1;
  localparam int unsigned ACK_W = $clog2(2 * PORTS + 1);
  localparam int unsigned VIDX_W = $clog2(ROW_VECS);

  // Nine blocks hold GROUP_VECS vectors. The group count of a length that is
  // a multiple of nine is exactly (blocks * 7282) >> 16 below 2^16 blocks.
  localparam int unsigned NINTH_MUL = 7282;
  localparam int unsigned NINTH_SHIFT = 16;

  typedef logic [PASS_W-1:0] entry_t;

  function automatic entry_t entry_of(input agt_job_t job, input agt_sid_t sid);
    return entry_t'({job, sid});
  endfunction

  // The entry is widened before the shift because one job slot leaves it no job bits
  function automatic agt_job_t job_of(input entry_t entry);
    return agt_job_t'({agt_job_t'(0), entry} >> SID_W);
  endfunction

  // Stream table
  logic [PASS_ENTRIES-1:0] open_q;
  logic [PASS_ENTRIES-1:0] closed_q;
  logic [PASS_ENTRIES-1:0] run_q;
  logic [PASS_ENTRIES-1:0] ran_q;
  logic [PASS_ENTRIES-1:0] err_q;
  logic [PASS_ENTRIES-1:0] failed_q;
  blk_t [PASS_ENTRIES-1:0] failed_blk_q;
  blk_t [PASS_ENTRIES-1:0] blk_q;
  logic [PASS_ENTRIES-1:0][SCHUNK_W-1:0] chunks_q;
  logic [PASS_ENTRIES-1:0][SVEC_W-1:0] left_q;
  logic [PASS_ENTRIES-1:0][CNT_W-1:0] committed_q;
  logic [PASS_ENTRIES-1:0][CNT_W-1:0] acked_q;

  // Opening
  entry_t open_entry;
  logic open_fire;
  logic [STREAM_BLOCKS_W+NINTH_SHIFT-1:0] ninth_product;
  logic [STREAM_BLOCKS_W-1:0] groups;

  assign open_entry = entry_of(open_i.job, open_i.sid);
  assign open_ready_o = open_i.write && !open_q[open_entry];
  assign open_fire = open_valid_i && open_ready_o;
  assign ninth_product = (STREAM_BLOCKS_W + NINTH_SHIFT)'(open_i.blocks) *
      (STREAM_BLOCKS_W + NINTH_SHIFT)'(NINTH_MUL);
  assign groups = STREAM_BLOCKS_W'(ninth_product >> NINTH_SHIFT);

  // Vector assembler, one row of one stream
  logic [ROW_VECS-1:0][VEC_BITS-1:0] asm_q;
  logic [ROW_VEC_W-1:0] asm_count_q;
  entry_t asm_entry_q;
  logic asm_full;
  logic asm_drop;

  // Packer run
  logic running_q;
  entry_t run_entry_q;

  // Vector intake
  entry_t vec_entry;
  logic vec_live;
  logic vec_fits;
  logic vec_take;
  logic vec_drop;
  logic srow_fire;
  logic [VIDX_W-1:0] vec_index;

  assign vec_entry = entry_of(vec_i.job, vec_i.sid);
  assign vec_live = open_q[vec_entry] && !closed_q[vec_entry] && !vec_i.err &&
      (left_q[vec_entry] != '0);
  assign asm_full = (32'(asm_count_q) == ROW_VECS);
  assign srow_fire = srow_valid_o && srow_ready_i;
  assign vec_fits = (asm_count_q == '0) || (asm_entry_q == vec_entry && (!asm_full || srow_fire));
  assign vec_take = vec_valid_i && vec_live && vec_fits;
  assign vec_drop = vec_valid_i && !vec_live;
  assign vec_ready_o = vec_live ? vec_fits : 1'b1;
  assign vec_index = (asm_full || asm_count_q == '0) ? '0 : VIDX_W'(asm_count_q);

  // A partial row of a closed stream is discarded
  assign asm_drop = (asm_count_q != '0) && closed_q[asm_entry_q];

  assign srow_valid_o = asm_full && running_q && (run_entry_q == asm_entry_q) && !asm_drop;
  assign srow_o = asm_q;

  // The packer starts a stream's run with its first vector
  assign srun_valid_o = (asm_count_q != '0) && !running_q && !run_q[asm_entry_q] &&
      !closed_q[asm_entry_q];
  assign srun_o = '{
          job: job_of(asm_entry_q),
          sid: agt_sid_t'(asm_entry_q),
          blk: blk_q[asm_entry_q],
          chunks: chunks_q[asm_entry_q]
      };
  assign srun_stop_o = running_q && closed_q[run_entry_q];

  always_ff @(posedge clk_i) begin
    if (vec_take) begin
      asm_q[vec_index] <= vec_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_count_q <= '0;
      asm_entry_q <= '0;
      running_q   <= 1'b0;
      run_entry_q <= '0;
    end else begin
      if (asm_drop) begin
        asm_count_q <= '0;
      end else if (vec_take) begin
        asm_count_q <= ROW_VEC_W'(vec_index) + 1'b1;
        asm_entry_q <= vec_entry;
      end else if (srow_fire) begin
        asm_count_q <= '0;
      end
      if (srun_valid_o && srun_start_i) begin
        running_q   <= 1'b1;
        run_entry_q <= asm_entry_q;
      end else if (s_finish_i) begin
        running_q <= 1'b0;
      end
    end
  end

  // Write responses and skips of each stream this cycle
  logic [PASS_ENTRIES-1:0][2*PORTS-1:0] ack_hit;
  logic [PASS_ENTRIES-1:0][ACK_W-1:0] acks;
  logic [PASS_ENTRIES-1:0] ack_err;
  blk_t [PASS_ENTRIES-1:0] ack_err_blk;

  // Each entry counts its matching sources side by side, so no entry waits on
  // another source's decode and add.
  always_comb begin
    for (int unsigned e = 0; e < PASS_ENTRIES; e++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        ack_hit[e][p] = b_valid_i[p] && b_writer_i[p].pass &&
            entry_of(b_job_i[p], b_writer_i[p].sid) == entry_t'(e);
        ack_hit[e][PORTS+p] = skip_valid_i[p] && skip_writer_i[p].pass &&
            entry_of(skip_job_i[p], skip_writer_i[p].sid) == entry_t'(e);
      end
      acks[e] = '0;
      for (int unsigned source = 0; source < 2 * PORTS; source++) begin
        acks[e] += ACK_W'(ack_hit[e][source]);
      end
    end
  end

  // A failed block on the lowest port counts first when two fail together
  always_comb begin
    ack_err = '0;
    ack_err_blk = '0;
    for (int unsigned e = 0; e < PASS_ENTRIES; e++) begin
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (ack_hit[e][p] && b_err_i[p]) begin
          ack_err[e] = 1'b1;
          ack_err_blk[e] = b_blk_i[p];
        end
      end
    end
  end

  // Ends, one per cycle, lowest entry first
  logic [PASS_ENTRIES-1:0] finished;
  logic end_any;
  entry_t end_entry;

  always_comb begin
    end_any   = 1'b0;
    end_entry = '0;
    for (int unsigned e = 0; e < PASS_ENTRIES; e++) begin
      finished[e] = open_q[e] && (committed_q[e] == acked_q[e]) &&
          (ran_q[e] || (closed_q[e] && !(running_q && run_entry_q == entry_t'(e))));
    end
    for (int e = PASS_ENTRIES - 1; e >= 0; e--) begin
      if (finished[e]) begin
        end_any   = 1'b1;
        end_entry = entry_t'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_o <= 1'b0;
      end_o <= '0;
    end else begin
      end_valid_o <= end_any;
      end_o <= '{
          job: job_of(end_entry),
          sid: agt_sid_t'(end_entry),
          err: err_q[end_entry] || closed_q[end_entry],
          err_addr: failed_q[end_entry] ? blk_addr(failed_blk_q[end_entry]) : '0
      };
    end
  end

  // Stream table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      closed_q <= '0;
      run_q <= '0;
      ran_q <= '0;
      err_q <= '0;
      failed_q <= '0;
      failed_blk_q <= '0;
      left_q <= '0;
      committed_q <= '0;
      acked_q <= '0;
    end else begin
      for (int unsigned e = 0; e < PASS_ENTRIES; e++) begin
        agt_job_t job;
        job = agt_job_t'(e >> SID_W);
        acked_q[e] <= acked_q[e] + CNT_W'(acks[e]);
        if (ack_err[e]) begin
          err_q[e] <= 1'b1;
          failed_q[e] <= 1'b1;
          if (!failed_q[e]) begin
            failed_blk_q[e] <= ack_err_blk[e];
          end
        end
        if (open_q[e] && (job_abort_i[job] || (job_end_valid_i && job_end_i == job))) begin
          closed_q[e] <= 1'b1;
        end
      end

      if (vec_take) begin
        left_q[vec_entry] <= left_q[vec_entry] - 1'b1;
      end
      if (vec_drop && vec_i.err && open_q[vec_entry]) begin
        closed_q[vec_entry] <= 1'b1;
      end
      if (vec_drop && open_q[vec_entry] && !closed_q[vec_entry]) begin
        err_q[vec_entry] <= 1'b1;
      end
      if (srun_valid_o && srun_start_i) begin
        run_q[asm_entry_q] <= 1'b1;
      end
      if (s_commit_i) begin
        committed_q[run_entry_q] <= committed_q[run_entry_q] + 1'b1;
      end
      if (s_finish_i) begin
        ran_q[run_entry_q] <= 1'b1;
      end
      if (end_any) begin
        open_q[end_entry] <= 1'b0;
      end

      if (open_fire) begin
        open_q[open_entry] <= 1'b1;
        closed_q[open_entry] <= job_abort_i[open_i.job];
        run_q[open_entry] <= 1'b0;
        ran_q[open_entry] <= 1'b0;
        err_q[open_entry] <= 1'b0;
        failed_q[open_entry] <= 1'b0;
        left_q[open_entry] <= SVEC_W'(groups) << GROUP_VEC_SHIFT;
        committed_q[open_entry] <= '0;
        acked_q[open_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_fire) begin
      blk_q[open_entry] <= blk_t'(open_i.addr >> BLOCK_SHIFT);
      chunks_q[open_entry] <= SCHUNK_W'(open_i.blocks) << CIB_W;
    end
  end

  // Opening fields that only read streams use
  logic unused_open;
  assign unused_open = ^{open_i.ctx, open_i.epoch, open_i.cap, open_i.addr[BLOCK_SHIFT-1:0],
                         vec_i.last, ninth_product[NINTH_SHIFT-1:0]};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_valid_i && !open_ready_o |=> open_valid_i && $stable(
      open_i
  ))
  else $error("agt_strm_wstream opening dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ))
  else $error("agt_strm_wstream vector dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_fire && open_i.write |-> open_i.blocks != '0 &&
                   32'(groups) * GROUP_BLOCKS == 32'(open_i.blocks))
  else $error("agt_strm_wstream write stream length not a multiple of nine blocks");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_fire |-> !(end_any && end_entry == open_entry))
  else $error("agt_strm_wstream stream opened in the cycle it ends");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_commit_i |-> running_q)
  else $error("agt_strm_wstream block committed with no stream run");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   srow_fire |-> running_q && open_q[run_entry_q])
  else $error("agt_strm_wstream row handed to the packer outside its run");
  for (genvar e = 0; e < PASS_ENTRIES; e++) begin : g_count_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     open_q[e] |-> acked_q[e] <= committed_q[e])
    else $error("agt_strm_wstream more write responses than committed blocks");
  end
`endif

endmodule
