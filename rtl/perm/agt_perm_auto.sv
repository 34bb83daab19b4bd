// Automorphism X to X^g of one limb, a task unit of the scratchpad
//
// A task runs as two or three passes over the limb, and each pass applies the
// map to one bit field of the coefficient index. The vectors of a pass are
// read in corner-turn groups that hold whole field groups, and each block
// crosses a self-routing Omega network under tags from agt_perm_auto_tag on
// its way to the scatter side of a second corner turn. The first pass writes
// the destination buffer and later passes rework it in place, and reads are
// issued against credits for both corner turns, so a response never waits.
module agt_perm_auto
  import agt_pkg::*;
  import agt_perm_auto_pkg::*;
#(
    parameter type task_t   = agt_task_t,
    parameter type done_t   = agt_done_t,
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic    [SEQS-1:0] task_valid_i,
    output logic    [SEQS-1:0] task_ready_o,
    input  task_t   [SEQS-1:0] task_i,
    output logic               done_valid_o,
    input  logic               done_ready_i,
    output done_t              done_o,
    output logic               rd_req_valid_o,
    input  logic               rd_req_ready_i,
    output rd_req_t            rd_req_o,
    input  logic               rd_rsp_valid_i,
    input  rd_rsp_t            rd_rsp_i,
    output logic               wr_req_valid_o,
    input  logic               wr_req_ready_i,
    output wr_req_t            wr_req_o
);

  localparam int unsigned GATHER_SLOTS = 16;
  localparam int unsigned SCATTER_SLOTS = 32;
  localparam int unsigned GATHER_W = $clog2(GATHER_SLOTS);
  localparam int unsigned SCATTER_W = $clog2(SCATTER_SLOTS);
  localparam int unsigned DELAY = SPAD_RD_LATENCY;

  typedef logic [GATHER_W-1:0] gslot_t;

  typedef enum logic [1:0] {
    READ_IDLE  = 2'd0,
    READ_WAIT  = 2'd1,
    READ_SETUP = 2'd2,
    READ_RUN   = 2'd3
  } read_state_e;

  typedef struct packed {
    span_t      base_index;
    sum_t       base_term;
    beta_t      vector;
    logic [1:0] log_g;
    logic       group_last;
    logic       pass_last;
    twist_e     twist;
  } rd_side_t;

  typedef struct packed {
    gslot_t     base;
    logic [1:0] log_g;
    logic       pass_last;
    sum_t       base_term;
  } ggroup_t;

  // ---------------------------------------------------------------------------
  // Task intake and the inverse of g

  ctx_t [1:0] ctx_q;
  logic [1:0] ctx_valid_q;
  logic [1:0] ctx_ready_q;
  logic writer_finish;
  logic w_ctx_q;
  pass_idx_t w_pass_q;
  logic w_idle;

  agt_perm_auto_intake #(
      .task_t(task_t)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .task_valid_i(task_valid_i),
      .task_ready_o(task_ready_o),
      .task_i      (task_i),
      .finish_i    (writer_finish),
      .finish_ctx_i(w_ctx_q),
      .ctx_o       (ctx_q),
      .ctx_valid_o (ctx_valid_q),
      .ctx_ready_o (ctx_ready_q)
  );

  // ---------------------------------------------------------------------------
  // Read sequencer

  read_state_e r_state_q;
  logic r_ctx_q;
  pass_idx_t r_pass_q;
  index_t r_index_q;
  logic r_primed_q;
  ctx_t r_ctx;
  kind_e r_kind;
  logic [1:0] r_log_g;
  index_t r_group_mask;
  logic r_pass_end;
  logic r_task_end;
  agt_bank_addr_t r_addr;
  agt_rot_t r_rot;
  span_t r_span;
  pass_const_t setup_q;
  logic setup_valid;
  logic tag_idle;
  logic tag_loaded;
  logic drained;
  logic [GATHER_W:0] g_used_q;
  logic [SCATTER_W:0] s_used_q;
  logic [2:0] g_release;
  logic s_issue;
  logic rd_valid_q;
  rd_req_t rd_req_q;
  rd_side_t rd_side_q;
  logic rd_load;
  logic rd_take;

  assign r_ctx = ctx_q[r_ctx_q];
  assign r_kind = pass_kind(r_ctx.log_n, r_ctx.eval, r_pass_q);
  assign r_log_g = pass_log_g(r_kind, r_ctx.log_n);
  assign r_group_mask = (index_t'(1) << r_log_g) - index_t'(1);
  assign r_pass_end = (r_index_q == last_index(r_ctx.log_n));
  assign r_task_end = r_pass_end && (r_pass_q == pass_count(r_ctx.log_n) - 2'd1);

  agt_perm_auto_addr u_rd_addr (
      .kind_i (r_kind),
      .log_n_i(r_ctx.log_n),
      .base_i ((r_pass_q == '0) ? r_ctx.src_row : r_ctx.dst_row),
      .index_i(r_index_q),
      .addr_o (r_addr),
      .rot_o  (r_rot),
      .span_o (r_span)
  );

  // The table of a pass fills while the previous pass drains, and its reads
  // wait for every write of that pass
  assign setup_valid = (r_state_q == READ_WAIT) && r_primed_q && tag_idle;
  assign rd_load = (r_state_q == READ_RUN) && (!rd_valid_q || rd_req_ready_i)
      && (32'(g_used_q) < GATHER_SLOTS) && (32'(s_used_q) < SCATTER_SLOTS);
  assign rd_take = rd_valid_q && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_state_q <= READ_IDLE;
      r_ctx_q <= 1'b0;
      r_pass_q <= '0;
      r_index_q <= '0;
      r_primed_q <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      r_primed_q <= (r_state_q == READ_WAIT);
      case (r_state_q)
        READ_IDLE: begin
          if (ctx_valid_q[r_ctx_q] && ctx_ready_q[r_ctx_q]) begin
            r_state_q <= READ_WAIT;
            r_pass_q  <= '0;
            r_index_q <= '0;
          end
        end
        READ_WAIT: begin
          if (setup_valid) begin
            r_state_q <= READ_SETUP;
          end
        end
        READ_SETUP: begin
          if (tag_loaded && ((r_pass_q == '0) || drained)) begin
            r_state_q <= READ_RUN;
          end
        end
        default: begin
          if (rd_load) begin
            r_index_q <= r_index_q + 1'b1;
            if (r_task_end) begin
              r_state_q <= READ_IDLE;
              r_ctx_q   <= !r_ctx_q;
            end else if (r_pass_end) begin
              r_state_q <= READ_WAIT;
              r_pass_q  <= r_pass_q + 1'b1;
              r_index_q <= '0;
            end
          end
        end
      endcase
      if (rd_load) begin
        rd_valid_q <= 1'b1;
      end else if (rd_req_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_state_q == READ_WAIT) begin
      setup_q <=
          pass_setup(r_ctx.log_n, r_ctx.eval, r_pass_q, r_ctx.multiplier, r_ctx.offset, r_ctx.q);
    end
    if (rd_load) begin
      rd_req_q.job <= r_ctx.job;
      rd_req_q.addr <= r_addr;
      rd_req_q.rot <= r_rot;
      rd_side_q.base_index <= r_ctx.eval ? span_reverse(r_span, r_ctx.log_n) : r_span;
      rd_side_q.base_term <= '0;
      rd_side_q.vector <= beta_t'(r_index_q & r_group_mask);
      rd_side_q.log_g <= r_log_g;
      rd_side_q.group_last <= ((r_index_q & r_group_mask) == r_group_mask);
      rd_side_q.pass_last <= r_pass_end;
      rd_side_q.twist <= pass_twist(r_kind, r_ctx.log_n);
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o = rd_req_q;

  // Credits of both corner turns, taken when a read is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_used_q <= '0;
      s_used_q <= '0;
    end else begin
      g_used_q <= g_used_q + (GATHER_W + 1)'(rd_load) - (GATHER_W + 1)'(g_release);
      s_used_q <= s_used_q + (SCATTER_W + 1)'(rd_load) - (SCATTER_W + 1)'(s_issue);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side-band, and the block base term formed while the read is in flight

  logic [DELAY-1:0] sb_valid_q;
  rd_side_t [DELAY-1:0] sb_q;
  sum_t a_shift;
  sum_t b_shift;
  sum_t product_low_q;
  sum_t product_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= '0;
    end else begin
      sb_valid_q <= {sb_valid_q[DELAY-2:0], rd_take};
    end
  end

  always_ff @(posedge clk_i) begin
    sb_q[0] <= rd_side_q;
    product_low_q <= sum_t'(a_shift * sum_t'(sb_q[0].base_index[7:0]));
    product_high_q <= sum_t'(a_shift * sum_t'(sb_q[0].base_index[15:8])) << 8;
    sb_q[1] <= sb_q[0];
    sb_q[2] <= sb_q[1];
    sb_q[2].base_term <= product_low_q + product_high_q + b_shift;
    for (int unsigned i = 3; i < DELAY; i++) begin
      sb_q[i] <= sb_q[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Gather corner turn

  rd_side_t rsp_side;
  agt_vec_t rsp_words;
  gslot_t g_slot_q;
  gslot_t g_wr_base;
  ggroup_t ggroup_in;
  ggroup_t ggroup;
  logic ggroup_valid;
  logic ggroup_in_ready;
  logic ggroup_pop;
  logic [$clog2(GATHER_SLOTS+1)-1:0] ggroup_count;
  beta_t g_beta_q;
  logic g_issue;
  logic [1:0] g_last_beta;
  lanes_t gather_data;

  assign rsp_side  = sb_q[DELAY-1];
  assign rsp_words = untwist(rd_rsp_i.data, rsp_side.twist);
  assign g_wr_base = g_slot_q - gslot_t'(rsp_side.vector);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_slot_q <= '0;
    end else if (rd_rsp_valid_i) begin
      g_slot_q <= g_slot_q + 1'b1;
    end
  end

  assign ggroup_in.base = g_wr_base;
  assign ggroup_in.log_g = rsp_side.log_g;
  assign ggroup_in.pass_last = rsp_side.pass_last;
  assign ggroup_in.base_term = rsp_side.base_term;

  agt_fifo #(
      .T    (ggroup_t),
      .DEPTH(GATHER_SLOTS)
  ) u_ggroups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_rsp_valid_i && rsp_side.group_last),
      .in_ready_o (ggroup_in_ready),
      .in_i       (ggroup_in),
      .out_valid_o(ggroup_valid),
      .out_ready_i(ggroup_pop),
      .out_o      (ggroup),
      .count_o    (ggroup_count)
  );

  assign g_issue = ggroup_valid;
  assign g_last_beta = (2'd1 << ggroup.log_g) - 2'd1;
  assign ggroup_pop = g_issue && (g_beta_q == g_last_beta);
  assign g_release = ggroup_pop ? (3'd1 << ggroup.log_g) : 3'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_beta_q <= '0;
    end else if (g_issue) begin
      g_beta_q <= ggroup_pop ? '0 : g_beta_q + 1'b1;
    end
  end

  agt_perm_turn #(
      .SCATTER(1'b0),
      .SLOTS  (GATHER_SLOTS)
  ) u_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (rd_rsp_valid_i),
      .wr_base_i (g_wr_base),
      .wr_index_i(rsp_side.vector),
      .wr_log_g_i(rsp_side.log_g),
      .wr_data_i (lanes_t'(rsp_words)),
      .rd_en_i   (g_issue),
      .rd_base_i (ggroup.base),
      .rd_index_i(g_beta_q),
      .rd_log_g_i(ggroup.log_g),
      .rd_data_o (gather_data)
  );

  // ---------------------------------------------------------------------------
  // Tags, network and the scatter corner turn

  blk_side_t tag_side_in;
  logic tagged_valid;
  lanes_t tagged_data;
  lane_t [LANES-1:0] tagged_tag;
  blk_side_t tagged_side;
  logic tagged_eval;
  logic tagged_single;
  net_side_t net_side_in;
  logic net_valid;
  lanes_t net_data;
  net_side_t net_side;
  lanes_t scatter_in;

  assign tag_side_in.beta  = g_beta_q;
  assign tag_side_in.log_g = ggroup.log_g;

  agt_perm_auto_tag #(
      .side_t(blk_side_t)
  ) u_tag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .setup_valid_i(setup_valid),
      .setup_i      (setup_q),
      .idle_o       (tag_idle),
      .loaded_o     (tag_loaded),
      .a_shift_o    (a_shift),
      .b_shift_o    (b_shift),
      .blk_valid_i  (g_issue),
      .blk_base_i   (ggroup.base_term),
      .blk_beta_i   (g_beta_q),
      .blk_last_i   (ggroup.pass_last && ggroup_pop),
      .blk_side_i   (tag_side_in),
      .blk_data_i   (gather_data),
      .out_valid_o  (tagged_valid),
      .out_data_o   (tagged_data),
      .out_tag_o    (tagged_tag),
      .out_side_o   (tagged_side),
      .out_eval_o   (tagged_eval),
      .out_single_o (tagged_single)
  );

  assign net_side_in.blk = tagged_side;
  assign net_side_in.eval = tagged_eval;
  assign net_side_in.single = tagged_single;

  agt_perm_omega #(
      .LANES (LANES),
      .data_t(agt_coef_t),
      .side_t(net_side_t)
  ) u_omega (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tagged_valid),
      .data_i (tagged_data),
      .tag_i  (tagged_tag),
      .side_i (net_side_in),
      .valid_o(net_valid),
      .data_o (net_data),
      .side_o (net_side)
  );

  // Network order back to block order
  for (genvar z = 0; z < LANES; z++) begin : g_block_lane
    localparam lane_t LANE = lane_t'(z);

    always_comb begin
      case ({
        net_side.eval, net_side.single
      })
        2'b01:   scatter_in[z] = net_data[block_source(LANE, 1'b0, 1'b1)];
        2'b10:   scatter_in[z] = net_data[block_source(LANE, 1'b1, 1'b0)];
        2'b11:   scatter_in[z] = net_data[block_source(LANE, 1'b1, 1'b1)];
        default: scatter_in[z] = net_data[z];
      endcase
    end
  end

  // Scatter corner turn, write sequencer and completions
  agt_perm_auto_wr #(
      .done_t       (done_t),
      .wr_req_t     (wr_req_t),
      .SCATTER_SLOTS(SCATTER_SLOTS)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx_q),
      .ctx_valid_i   (ctx_valid_q),
      .net_valid_i   (net_valid),
      .net_side_i    (net_side.blk),
      .net_data_i    (scatter_in),
      .issue_o       (s_issue),
      .finish_o      (writer_finish),
      .ctx_sel_o     (w_ctx_q),
      .pass_o        (w_pass_q),
      .idle_o        (w_idle),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

  assign drained = (w_ctx_q == r_ctx_q) && (w_pass_q == r_pass_q) && w_idle;

  // An uncorrectable word is faulted by the scratchpad, which ends the job
  logic unused_rsp_err;
  logic unused_fields;

  assign unused_rsp_err = rd_rsp_i.err;
  assign unused_fields  = ^{r_ctx.tag, rsp_side.base_index};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i == sb_valid_q[DELAY-1])
  else $error("agt_perm_auto read response out of step with its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(g_used_q) <= GATHER_SLOTS && 32'(s_used_q) <= SCATTER_SLOTS)
  else $error("agt_perm_auto credit count past its buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_rsp_valid_i && rsp_side.group_last |-> ggroup_in_ready)
  else $error("agt_perm_auto gather group queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ggroup_count) <= GATHER_SLOTS)
  else $error("agt_perm_auto queue count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("agt_perm_auto read request changed while stalled");
  if (DELAY < 3) begin : g_delay_check
    $error("agt_perm_auto forms the base term over three cycles of read latency");
  end
`endif

endmodule
