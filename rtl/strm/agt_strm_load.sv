// Load stream of one sequencer
//
// Requests the limb's blocks in order, at most CAP_TOTAL ahead of the
// unpacker, and records the landing slot each block got. A port accepts a
// request before its lookup and returns the slot later with the request's
// table entry, so slots can come back out of order across ports. The stream
// offers the unpacker its next row pair once all of the pair's blocks have
// landed. An abort or a read error stops the requests, lets the pairs already
// handed out finish, sweeps the stream's slots and waits until its bursts in
// flight have drained before the completion.
module agt_strm_load
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Task
    input  logic                                          start_i,
    input  agt_task_t                                     task_i,
    output logic                                          idle_o,
    input  logic      [AGT_CFG.job_slots-1:0]             job_abort_i,
    output logic                                          done_valid_o,
    input  logic                                          done_ready_i,
    output agt_done_t                                     done_o,
    // Block requests to the ports
    output logic      [            PORTS-1:0]             dm_valid_o,
    input  logic      [            PORTS-1:0]             dm_ready_i,
    output rd_req_t                                       dm_req_o,
    input  logic      [            PORTS-1:0]             dm_slot_valid_i,
    input  rslot_t    [            PORTS-1:0]             dm_slot_i,
    input  logic      [            PORTS-1:0][ CAP_W-1:0] dm_entry_i,
    // Slot status of every port
    input  logic      [            PORTS-1:0][RSLOTS-1:0] landed_i,
    input  logic      [            PORTS-1:0][RSLOTS-1:0] err_i,
    input  logic      [            PORTS-1:0]             busy_i,
    input  logic      [AGT_CFG.job_slots-1:0]             job_busy_i,
    output logic                                          sweep_o,
    // Unpacker
    output logic                                          win_valid_o,
    output win_t                                          win_o,
    input  logic                                          accept_i,
    input  logic                                          consumed_i,
    input  logic                                          written_i
);

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_RUN,
    LD_DRAIN,
    LD_SWEEP,
    LD_WAIT,
    LD_DONE
  } ld_state_e;

  ld_state_e state_q;
  agt_job_t job_q;
  agt_tag_t tag_q;
  agt_ctx_t ctx_q;
  agt_epoch_t epoch_q;
  agt_row_t dst_row_q;
  blk_t end_q;
  blk_t base_q;
  nblk_t nblk_q;
  logic [PAIR_W-1:0] npairs_q;
  nblk_t req_q;
  blk_t req_blk_q;
  nblk_t consumed_q;
  logic [PAIR_W-1:0] started_q;
  logic [PAIR_W-1:0] written_q;
  logic [CHUNK_CNT_W-1:0] chunk_q;
  logic hold_q;
  logic killed_q;
  logic read_err_q;
  blk_t err_blk_q;
  logic abort;

  // Landing slot of each block in flight, and the requests still in a lookup
  logic [CAP_TOTAL-1:0] have_q;
  logic [CAP_TOTAL-1:0] pend_q;
  rslot_t [CAP_TOTAL-1:0] slot_q;

  assign abort  = job_abort_i[job_q];
  assign idle_o = (state_q == LD_IDLE);

  // Task fields that only the other units use
  logic unused_task;
  assign unused_task = ^{task_i.op, task_i.subop, task_i.limb, task_i.consts, task_i.src_row,
                         task_i.src1_row, task_i.src2_row, task_i.table_row, task_i.table_idx,
                         task_i.count, task_i.galois, task_i.mem_addr[BLOCK_SHIFT-1:0],
                         task_i.oper_end[BLOCK_SHIFT-1:0]};

  // Block sizes of the limb
  logic [LOGN_W-1:0] blk_shift;
  logic [LOGN_W-1:0] pair_shift;

  assign blk_shift  = task_i.log_n - LOGN_W'(11);
  assign pair_shift = task_i.log_n - LOGN_W'(LOG_ROW_COEFS + 1);

  // Block requests
  logic  req_open;
  logic  req_fire;
  port_t req_port;

  assign req_port = blk_port(req_blk_q);
  assign req_open = (state_q == LD_RUN) && !abort && (req_q != nblk_q) &&
      (32'(req_q - consumed_q) < CAP_TOTAL);
  assign req_fire = |(dm_valid_o & dm_ready_i);

  always_comb begin
    dm_valid_o = '0;
    if (hold_q || req_open) begin
      dm_valid_o[req_port] = 1'b1;
    end
  end

  assign dm_req_o = '{
          ctx: ctx_q,
          epoch: epoch_q,
          job: job_q,
          blk: req_blk_q,
          oper_end: end_q,
          entry: CAP_W'(req_q)
      };

  // Slots returned this cycle
  logic [CAP_TOTAL-1:0] slot_back;

  always_comb begin
    slot_back = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (dm_slot_valid_i[p]) begin
        slot_back[dm_entry_i[p]] = 1'b1;
      end
    end
  end

  // Window of the next pair
  nblk_t first_blk;
  logic [CIB_W-1:0] offset;
  logic [WIN_BLOCKS-1:0] need;
  logic [WIN_BLOCKS-1:0] ready;
  logic [WIN_BLOCKS-1:0] bad;
  blk_t bad_blk;

  assign first_blk = nblk_t'(chunk_q >> CIB_W);
  assign offset = chunk_q[CIB_W-1:0];

  always_comb begin
    bad_blk = '0;
    for (int w = WIN_BLOCKS - 1; w >= 0; w--) begin
      nblk_t blk_index;
      logic [CAP_W-1:0] entry;
      port_t port;
      blk_index = first_blk + nblk_t'(w);
      entry = CAP_W'(blk_index);
      port = blk_port(base_q + blk_t'(blk_index));
      need[w] = (32'(offset) + PAIR_CHUNKS - 1 >= 32'(w) * CHUNKS_PER_BLOCK);
      win_o.port[w] = port;
      win_o.slot[w] = slot_q[entry];
      ready[w] = !need[w] || (have_q[entry] && landed_i[port][slot_q[entry]]);
      bad[w] = need[w] && have_q[entry] && landed_i[port][slot_q[entry]] &&
          err_i[port][slot_q[entry]];
      if (bad[w]) begin
        bad_blk = base_q + blk_t'(blk_index);
      end
    end
  end

  assign win_o.job = job_q;
  assign win_o.dst_row = dst_row_q;
  assign win_o.pair = started_q;
  assign win_o.offset = offset;
  assign win_valid_o = (state_q == LD_RUN) && !abort && (started_q != npairs_q) && (&ready) &&
      !(|bad);

  // Completion
  always_comb begin
    done_o = '0;
    done_o.job = job_q;
    done_o.tag = tag_q;
    if (killed_q) begin
      done_o.err   = 1'b1;
      done_o.cause = CAUSE_KILL;
    end else if (read_err_q) begin
      done_o.err = 1'b1;
      done_o.cause = CAUSE_READ;
      done_o.err_addr = blk_addr(err_blk_q);
    end
  end
  assign done_valid_o = (state_q == LD_DONE);
  assign sweep_o = (state_q == LD_SWEEP);

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LD_IDLE;
      job_q <= '0;
      tag_q <= '0;
      ctx_q <= '0;
      epoch_q <= '0;
      dst_row_q <= '0;
      end_q <= '0;
      base_q <= '0;
      nblk_q <= '0;
      npairs_q <= '0;
      req_q <= '0;
      req_blk_q <= '0;
      consumed_q <= '0;
      started_q <= '0;
      written_q <= '0;
      chunk_q <= '0;
      hold_q <= 1'b0;
      killed_q <= 1'b0;
      read_err_q <= 1'b0;
      err_blk_q <= '0;
      have_q <= '0;
      pend_q <= '0;
    end else begin
      hold_q <= |(dm_valid_o & ~dm_ready_i);
      have_q <= have_q | slot_back;
      pend_q <= pend_q & ~slot_back;
      if (req_fire) begin
        req_q <= req_q + 1'b1;
        req_blk_q <= req_blk_q + 1'b1;
        pend_q[CAP_W'(req_q)] <= 1'b1;
      end
      if (consumed_i) begin
        consumed_q <= consumed_q + 1'b1;
        have_q[CAP_W'(consumed_q)] <= 1'b0;
      end
      if (accept_i) begin
        started_q <= started_q + 1'b1;
        chunk_q   <= chunk_q + CHUNK_CNT_W'(PAIR_CHUNKS);
      end
      if (written_i) begin
        written_q <= written_q + 1'b1;
      end

      unique case (state_q)
        LD_IDLE: begin
          if (start_i) begin
            job_q <= task_i.job;
            tag_q <= task_i.tag;
            ctx_q <= task_i.ctx;
            epoch_q <= task_i.epoch;
            dst_row_q <= task_i.dst_row;
            end_q <= blk_t'(task_i.oper_end >> BLOCK_SHIFT);
            base_q <= blk_t'(task_i.mem_addr >> BLOCK_SHIFT);
            req_blk_q <= blk_t'(task_i.mem_addr >> BLOCK_SHIFT);
            nblk_q <= nblk_t'(9) << blk_shift;
            npairs_q <= PAIR_W'(1) << pair_shift;
            req_q <= '0;
            consumed_q <= '0;
            started_q <= '0;
            written_q <= '0;
            chunk_q <= '0;
            have_q <= '0;
            read_err_q <= 1'b0;
            killed_q <= job_abort_i[task_i.job];
            state_q <= job_abort_i[task_i.job] ? LD_DONE : LD_RUN;
          end
        end
        LD_RUN: begin
          if (abort) begin
            killed_q <= 1'b1;
            state_q  <= LD_DRAIN;
          end else if (|bad) begin
            read_err_q <= 1'b1;
            err_blk_q <= bad_blk;
            state_q <= LD_DRAIN;
          end else if (written_q == npairs_q) begin
            state_q <= LD_DONE;
          end
        end
        LD_DRAIN: begin
          if (abort) begin
            killed_q <= 1'b1;
          end
          // The sweep must not pass a request whose slot is still to come
          if (!hold_q && pend_q == '0 && started_q == written_q) begin
            state_q <= LD_SWEEP;
          end
        end
        LD_SWEEP: begin
          state_q <= LD_WAIT;
        end
        LD_WAIT: begin
          // A kill also waits for the job's prefetched bursts, which the abort retires
          if (busy_i == '0 && !(killed_q && job_busy_i[job_q])) begin
            state_q <= LD_DONE;
          end
        end
        LD_DONE: begin
          if (done_ready_i) begin
            state_q <= LD_IDLE;
          end
        end
        default: state_q <= LD_IDLE;
      endcase
    end
  end

  // Landing slot table
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (dm_slot_valid_i[p]) begin
        slot_q[dm_entry_i[p]] <= dm_slot_i[p];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dm_valid_o != '0 && (dm_valid_o & dm_ready_i) == '0 |=>
                   dm_valid_o != '0 && $stable(
      dm_req_o
  ) && $stable(
      dm_valid_o
  ))
  else $error("agt_strm_load block request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_strm_load completion changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(req_q - consumed_q) <= CAP_TOTAL)
  else $error("agt_strm_load more blocks held than its cap");
  assert property (@(posedge clk_i) disable iff (!rst_ni) consumed_i |-> consumed_q < req_q)
  else $error("agt_strm_load block consumed before it was requested");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dm_valid_o))
  else $error("agt_strm_load request to two ports");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_back & ~pend_q) == '0)
  else $error("agt_strm_load slot returned for no request in lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      dm_slot_valid_i
  ) == $countones(
      slot_back
  ))
  else $error("agt_strm_load two slots returned for one entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (have_q & pend_q) == '0)
  else $error("agt_strm_load entry both pending and landed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == LD_IDLE) |-> pend_q == '0)
  else $error("agt_strm_load idle stream with a request in lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == LD_IDLE) |-> !win_valid_o && dm_valid_o == '0)
  else $error("agt_strm_load idle stream still active");
`endif

endmodule
