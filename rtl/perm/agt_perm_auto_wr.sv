// Write side of agt_perm_auto
//
// Blocks leave the Omega network in read order and fill the scatter corner
// turn, which issues whole vectors once a group is complete. The write
// sequencer walks the same passes as the read side and gives each vector its
// scratchpad address, and a task completes after its last vector is written.
module agt_perm_auto_wr
  import agt_pkg::*;
  import agt_perm_auto_pkg::*;
#(
    parameter type         done_t        = agt_done_t,
    parameter type         wr_req_t      = agt_vwr_req_t,
    parameter int unsigned SCATTER_SLOTS = 32
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  ctx_t      [1:0] ctx_i,
    input  logic      [1:0] ctx_valid_i,
    input  logic            net_valid_i,
    input  blk_side_t       net_side_i,
    input  lanes_t          net_data_i,
    output logic            issue_o,
    output logic            finish_o,
    output logic            ctx_sel_o,
    output pass_idx_t       pass_o,
    output logic            idle_o,
    output logic            wr_req_valid_o,
    input  logic            wr_req_ready_i,
    output wr_req_t         wr_req_o,
    output logic            done_valid_o,
    input  logic            done_ready_i,
    output done_t           done_o
);

  localparam int unsigned SCATTER_W = $clog2(SCATTER_SLOTS);
  // One entry more than a register FIFO needs, because an entry of the RAM
  // FIFO reaches its output a cycle later
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned FINISH_DEPTH = 2;

  typedef logic [SCATTER_W-1:0] sslot_t;

  typedef struct packed {
    sslot_t     base;
    logic [1:0] log_g;
  } sgroup_t;

  typedef struct packed {
    agt_job_t       job;
    agt_bank_addr_t addr;
    agt_rot_t       rot;
    logic           task_last;
    agt_tag_t       tag;
    twist_e         twist;
  } header_t;

  typedef struct packed {
    header_t  header;
    agt_vec_t data;
  } out_t;

  typedef struct packed {
    agt_job_t job;
    agt_tag_t tag;
  } finish_t;

  // Scatter corner turn
  sslot_t s_base_q;
  sgroup_t sgroup_in;
  sgroup_t sgroup;
  logic sgroup_valid;
  logic sgroup_in_ready;
  logic sgroup_pop;
  logic [$clog2(SCATTER_SLOTS+1)-1:0] sgroup_count;
  logic s_group_end;
  logic s_issue;
  beta_t s_index_q;
  logic s_issue_q;
  logic s_space;
  lanes_t scatter_data;
  logic out_valid;
  logic out_in_ready;
  logic out_pop;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  out_t out_in;
  out_t out_head;

  assign s_group_end = net_valid_i && (net_side_i.beta == beta_t'((3'd1 << net_side_i.log_g) - 3'd1));
  assign sgroup_in.base = s_base_q;
  assign sgroup_in.log_g = net_side_i.log_g;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_base_q <= '0;
    end else if (s_group_end) begin
      s_base_q <= s_base_q + (sslot_t'(1) << net_side_i.log_g);
    end
  end

  agt_fifo #(
      .T    (sgroup_t),
      .DEPTH(SCATTER_SLOTS)
  ) u_sgroups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s_group_end),
      .in_ready_o (sgroup_in_ready),
      .in_i       (sgroup_in),
      .out_valid_o(sgroup_valid),
      .out_ready_i(sgroup_pop),
      .out_o      (sgroup),
      .count_o    (sgroup_count)
  );

  agt_perm_turn #(
      .SCATTER(1'b1),
      .SLOTS  (SCATTER_SLOTS)
  ) u_scatter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (net_valid_i),
      .wr_base_i (s_base_q),
      .wr_index_i(net_side_i.beta),
      .wr_log_g_i(net_side_i.log_g),
      .wr_data_i (net_data_i),
      .rd_en_i   (s_issue),
      .rd_base_i (sgroup.base),
      .rd_index_i(s_index_q),
      .rd_log_g_i(sgroup.log_g),
      .rd_data_o (scatter_data)
  );

  assign s_space = (32'(out_count) + 32'(s_issue_q)) < OUT_DEPTH + 32'(out_pop);
  assign s_issue = sgroup_valid && s_space;
  assign sgroup_pop = s_issue && (s_index_q == beta_t'((3'd1 << sgroup.log_g) - 3'd1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_index_q <= '0;
      s_issue_q <= 1'b0;
    end else begin
      s_issue_q <= s_issue;
      if (s_issue) begin
        s_index_q <= sgroup_pop ? '0 : s_index_q + 1'b1;
      end
    end
  end

  assign issue_o = s_issue;

  // Write sequencer, one header per vector in read order
  logic w_ctx_q;
  pass_idx_t w_pass_q;
  index_t w_index_q;
  ctx_t w_ctx;
  kind_e w_kind;
  logic w_pass_end;
  logic w_task_end;
  agt_bank_addr_t w_addr;
  agt_rot_t w_rot;
  span_t unused_w_span;
  header_t header_q;

  assign w_ctx = ctx_i[w_ctx_q];
  assign w_kind = pass_kind(w_ctx.log_n, w_ctx.eval, w_pass_q);
  assign w_pass_end = (w_index_q == last_index(w_ctx.log_n));
  assign w_task_end = w_pass_end && (w_pass_q == pass_count(w_ctx.log_n) - 2'd1);
  assign finish_o = s_issue && w_task_end;

  agt_perm_auto_addr u_wr_addr (
      .kind_i (w_kind),
      .log_n_i(w_ctx.log_n),
      .base_i (w_ctx.dst_row),
      .index_i(w_index_q),
      .addr_o (w_addr),
      .rot_o  (w_rot),
      .span_o (unused_w_span)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ctx_q   <= 1'b0;
      w_pass_q  <= '0;
      w_index_q <= '0;
    end else if (s_issue) begin
      w_index_q <= w_index_q + 1'b1;
      if (w_task_end) begin
        w_ctx_q   <= !w_ctx_q;
        w_pass_q  <= '0;
        w_index_q <= '0;
      end else if (w_pass_end) begin
        w_pass_q  <= w_pass_q + 1'b1;
        w_index_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_issue) begin
      header_q.job <= w_ctx.job;
      header_q.addr <= w_addr;
      header_q.rot <= w_rot;
      header_q.task_last <= w_task_end;
      header_q.tag <= w_ctx.tag;
      header_q.twist <= pass_twist(w_kind, w_ctx.log_n);
    end
  end

  // Position for the read side's drain check
  assign ctx_sel_o = w_ctx_q;
  assign pass_o = w_pass_q;
  assign idle_o = (w_index_q == '0) && !s_issue_q && (out_count == '0);

  assign out_in.header = header_q;
  assign out_in.data = retwist(agt_vec_t'(scatter_data), header_q.twist);

  agt_ram_fifo #(
      .T    (out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_issue_q),
      .in_ready_o (out_in_ready),
      .in_i       (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_o      (out_head),
      .count_o    (out_count)
  );

  // Completions, one per task after its last write
  logic finish_in_ready;
  logic [$clog2(FINISH_DEPTH+1)-1:0] finish_count;
  finish_t finish_in;
  finish_t finish;

  assign wr_req_valid_o = out_valid && !(out_head.header.task_last && !finish_in_ready);
  assign out_pop = wr_req_valid_o && wr_req_ready_i;

  always_comb begin
    wr_req_o.job  = out_head.header.job;
    wr_req_o.addr = out_head.header.addr;
    wr_req_o.rot  = out_head.header.rot;
    wr_req_o.data = out_head.data;
  end

  assign finish_in.job = out_head.header.job;
  assign finish_in.tag = out_head.header.tag;

  agt_fifo #(
      .T    (finish_t),
      .DEPTH(FINISH_DEPTH)
  ) u_finish (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_pop && out_head.header.task_last),
      .in_ready_o (finish_in_ready),
      .in_i       (finish_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_o      (finish),
      .count_o    (finish_count)
  );

  always_comb begin
    done_o     = '0;
    done_o.job = finish.job;
    done_o.tag = finish.tag;
  end

  logic unused_fields;
  assign unused_fields = ^{w_ctx.q, w_ctx.src_row, w_ctx.multiplier, w_ctx.offset};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_group_end |-> sgroup_in_ready)
  else $error("agt_perm_auto scatter group queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_issue_q |-> out_in_ready)
  else $error("agt_perm_auto write queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("agt_perm_auto write request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_perm_auto completion changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_issue |-> ctx_valid_i[w_ctx_q])
  else $error("agt_perm_auto write without a task");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(sgroup_count) <= SCATTER_SLOTS && 32'(finish_count) <= FINISH_DEPTH)
  else $error("agt_perm_auto queue count past depth");
`endif

endmodule
