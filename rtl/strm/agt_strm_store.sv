// Store stream of one sequencer
//
// Waits for the packer, counts the blocks it commits and the B responses and
// skips that come back for them, and completes after the last one. The first
// write error is kept for the completion, and an abort turns it into a kill.
module agt_strm_store
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Task
    input  logic                              start_i,
    input  agt_task_t                         task_i,
    output logic                              idle_o,
    input  logic      [AGT_CFG.job_slots-1:0] job_abort_i,
    output logic                              done_valid_o,
    input  logic                              done_ready_i,
    output agt_done_t                         done_o,
    // Packer
    output logic                              pack_valid_o,
    output pack_req_t                         pack_req_o,
    input  logic                              pack_start_i,
    input  logic                              pack_commit_i,
    input  logic                              pack_finish_i,
    // Write responses of every port
    input  logic      [            PORTS-1:0] b_valid_i,
    input  logic      [            PORTS-1:0] b_err_i,
    input  blk_t      [            PORTS-1:0] b_blk_i,
    input  logic      [            PORTS-1:0] skip_valid_i
);

  localparam int unsigned CNT_W = NBLK_W + 1;
  localparam int unsigned ACK_W = $clog2(2 * PORTS + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_QUEUE,
    ST_PACK,
    ST_WAIT,
    ST_DONE
  } st_state_e;

  st_state_e state_q;
  agt_job_t job_q;
  agt_tag_t tag_q;
  agt_row_t src_row_q;
  agt_logn_t log_n_q;
  blk_t blk_q;
  logic [CNT_W-1:0] committed_q;
  logic [CNT_W-1:0] acked_q;
  logic killed_q;
  logic write_err_q;
  blk_t err_blk_q;
  logic abort;

  assign abort = job_abort_i[job_q];
  assign idle_o = (state_q == ST_IDLE);
  assign pack_valid_o = (state_q == ST_QUEUE) && !abort;
  assign pack_req_o = '{job: job_q, src_row: src_row_q, log_n: log_n_q, blk: blk_q};

  // Task fields that only the other units use
  logic unused_task;
  assign unused_task = ^{task_i.ctx, task_i.epoch, task_i.op, task_i.subop, task_i.limb,
                         task_i.consts, task_i.src1_row, task_i.src2_row, task_i.dst_row, task_i.table_row,
                         task_i.table_idx, task_i.count, task_i.galois, task_i.oper_end,
                         task_i.mem_addr[BLOCK_SHIFT-1:0], task_i.src_sel, task_i.src1_sel,
                         task_i.src2_sel, task_i.dst_sel};

  // Responses this cycle
  logic [ACK_W-1:0] acks;
  logic any_err;
  blk_t first_err_blk;

  always_comb begin
    acks = '0;
    any_err = 1'b0;
    first_err_blk = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      acks = acks + ACK_W'(b_valid_i[p]) + ACK_W'(skip_valid_i[p]);
      if (b_valid_i[p] && b_err_i[p]) begin
        any_err = 1'b1;
        first_err_blk = b_blk_i[p];
      end
    end
  end

  // Completion
  always_comb begin
    done_o = '0;
    done_o.job = job_q;
    done_o.tag = tag_q;
    if (killed_q) begin
      done_o.err   = 1'b1;
      done_o.cause = CAUSE_KILL;
    end else if (write_err_q) begin
      done_o.err = 1'b1;
      done_o.cause = CAUSE_WRITE;
      done_o.err_addr = blk_addr(err_blk_q);
    end
  end
  assign done_valid_o = (state_q == ST_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      job_q <= '0;
      tag_q <= '0;
      src_row_q <= '0;
      log_n_q <= '0;
      blk_q <= '0;
      committed_q <= '0;
      acked_q <= '0;
      killed_q <= 1'b0;
      write_err_q <= 1'b0;
      err_blk_q <= '0;
    end else begin
      if (pack_commit_i) begin
        committed_q <= committed_q + 1'b1;
      end
      acked_q <= acked_q + CNT_W'(acks);
      if (any_err && !write_err_q) begin
        write_err_q <= 1'b1;
        err_blk_q   <= first_err_blk;
      end
      if (abort && state_q != ST_IDLE && state_q != ST_DONE) begin
        killed_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            job_q <= task_i.job;
            tag_q <= task_i.tag;
            src_row_q <= task_i.src_row;
            log_n_q <= task_i.log_n;
            blk_q <= blk_t'(task_i.mem_addr >> BLOCK_SHIFT);
            committed_q <= '0;
            acked_q <= '0;
            write_err_q <= 1'b0;
            killed_q <= job_abort_i[task_i.job];
            state_q <= job_abort_i[task_i.job] ? ST_DONE : ST_QUEUE;
          end
        end
        ST_QUEUE: begin
          if (pack_start_i) begin
            state_q <= ST_PACK;
          end else if (abort) begin
            state_q <= ST_WAIT;
          end
        end
        ST_PACK: begin
          if (pack_finish_i) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (committed_q == acked_q) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (done_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_strm_store completion changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) acked_q <= committed_q)
  else $error("agt_strm_store more responses than committed blocks");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pack_commit_i || pack_finish_i) |-> state_q == ST_PACK)
  else $error("agt_strm_store packer event outside packing");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (acks != '0) |-> state_q inside {ST_PACK, ST_WAIT})
  else $error("agt_strm_store write response while no store is running");
`endif

endmodule
