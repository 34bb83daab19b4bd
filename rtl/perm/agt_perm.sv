// Corner turn between the scratchpad and the butterfly ring
//
// The gather issues the vector reads of a block group in order, lands each
// response in a corner-turn buffer and, once the group is complete, reads its
// blocks out through the lane map of the pass. The scatter takes blocks from
// the ring, turns them back into vectors and writes them with the headers that
// agt_ntt supplies. Row passes use the same path with groups of one vector.
module agt_perm
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i,
    output rd_req_t                    rd_req_o,
    input  logic                       rd_rsp_valid_i,
    input  rd_rsp_t                    rd_rsp_i,
    output logic                       wr_req_valid_o,
    input  logic                       wr_req_ready_i,
    output wr_req_t                    wr_req_o,
    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  rd_cmd_t                    cmd_i,
    output logic                       blk_valid_o,
    input  logic                       blk_ready_i,
    output blk_t                       blk_o,
    output blk_info_t                  blk_info_o,
    input  logic                       exit_valid_i,
    input  blk_t                       exit_i,
    input  logic         [  MAP_W-1:0] exit_wmap_i,
    input  logic         [LOG_G_W-1:0] exit_log_g_i,
    output logic                       slot_free_o,
    input  logic                       whdr_valid_i,
    output logic                       whdr_ready_o,
    input  agt_vrd_req_t               whdr_i
);

  localparam int unsigned GATHER_W = $clog2(GATHER_SLOTS);
  localparam int unsigned SCATTER_W = $clog2(SCATTER_SLOTS);
  localparam int unsigned PENDING = 8;
  // The output FIFOs sit in RAM and show an entry two cycles after its push,
  // so three entries keep a block a cycle flowing
  localparam int unsigned OUT_DEPTH = 3;

  typedef logic [GATHER_W-1:0] gslot_t;
  typedef logic [SCATTER_W-1:0] sslot_t;

  typedef struct packed {
    gslot_t base;
    logic [LOG_G_W-1:0] log_g;
    logic [MAP_W-1:0] rmap;
    blk_info_t info;
  } ggroup_t;

  typedef struct packed {
    ggroup_t group;
    logic [1:0] index;
    logic last;
  } pending_t;

  typedef struct packed {
    blk_t data;
    blk_info_t info;
  } gout_t;

  typedef struct packed {
    sslot_t base;
    logic [LOG_G_W-1:0] log_g;
  } sgroup_t;

  function automatic logic [1:0] group_last(input logic [LOG_G_W-1:0] log_g);
    return 2'((3'd1 << log_g) - 3'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // Gather: vector reads

  logic [GATHER_W:0] gather_free_q;
  gslot_t gather_slot_q;
  logic [1:0] gather_index_q;
  logic gather_room;
  logic rd_take;
  logic pending_ready;
  logic pending_valid;
  pending_t pending_in;
  pending_t pending_out;
  logic [$clog2(PENDING+1)-1:0] pending_count;
  logic [GATHER_W:0] gather_release;

  assign gather_room = (gather_free_q != '0) && pending_ready;
  assign rd_req_valid_o = cmd_valid_i && gather_room;
  assign rd_req_o = cmd_i.req;
  assign cmd_ready_o = rd_req_ready_i && gather_room;
  assign rd_take = rd_req_valid_o && rd_req_ready_i;

  always_comb begin
    pending_in.group.base = gather_slot_q - gslot_t'(gather_index_q);
    pending_in.group.log_g = cmd_i.log_g;
    pending_in.group.rmap = cmd_i.rmap;
    pending_in.group.info = cmd_i.info;
    pending_in.index = gather_index_q;
    pending_in.last = (gather_index_q == group_last(cmd_i.log_g));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_free_q  <= (GATHER_W + 1)'(GATHER_SLOTS);
      gather_slot_q  <= '0;
      gather_index_q <= '0;
    end else begin
      gather_free_q <= gather_free_q - (GATHER_W + 1)'(rd_take) + gather_release;
      if (rd_take) begin
        gather_slot_q  <= gather_slot_q + 1'b1;
        gather_index_q <= pending_in.last ? 2'd0 : gather_index_q + 1'b1;
      end
    end
  end

  agt_fifo #(
      .T    (pending_t),
      .DEPTH(PENDING)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_take),
      .in_ready_o (pending_ready),
      .in_i       (pending_in),
      .out_valid_o(pending_valid),
      .out_ready_i(rd_rsp_valid_i),
      .out_o      (pending_out),
      .count_o    (pending_count)
  );

  // Gather: landing and complete groups
  logic ggroup_valid;
  logic ggroup_ready;
  ggroup_t ggroup;
  logic [$clog2(GATHER_SLOTS+1)-1:0] ggroup_count;
  logic ggroup_in_ready;

  agt_fifo #(
      .T    (ggroup_t),
      .DEPTH(GATHER_SLOTS)
  ) u_ggroups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_rsp_valid_i && pending_out.last),
      .in_ready_o (ggroup_in_ready),
      .in_i       (pending_out.group),
      .out_valid_o(ggroup_valid),
      .out_ready_i(ggroup_ready),
      .out_o      (ggroup),
      .count_o    (ggroup_count)
  );

  // Gather: block read-out
  logic [1:0] gather_beta_q;
  logic gather_issue;
  logic gather_issued_q;
  logic [MAP_W-1:0] gather_map_q;
  blk_info_t gather_info_q;
  blk_t gather_data;
  gout_t gout_in;
  logic gout_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] gout_count;
  logic gout_pop;
  logic gather_space;

  assign gout_pop = blk_valid_o && blk_ready_i;
  assign gather_space = (32'(gout_count) + 32'(gather_issued_q)) < OUT_DEPTH + 32'(gout_pop);
  assign gather_issue = ggroup_valid && gather_space;
  assign ggroup_ready = gather_issue && (gather_beta_q == group_last(ggroup.log_g));
  assign gather_release = ggroup_ready ? (GATHER_W + 1)'(3'd1 << ggroup.log_g) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_beta_q   <= '0;
      gather_issued_q <= 1'b0;
    end else begin
      gather_issued_q <= gather_issue;
      if (gather_issue) begin
        gather_beta_q <= ggroup_ready ? 2'd0 : gather_beta_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_issue) begin
      gather_map_q  <= ggroup.rmap;
      gather_info_q <= ggroup.info;
    end
  end

  agt_perm_turn #(
      .SCATTER(1'b0),
      .SLOTS  (GATHER_SLOTS)
  ) u_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (rd_rsp_valid_i),
      .wr_base_i (pending_out.group.base),
      .wr_index_i(pending_out.index),
      .wr_log_g_i(pending_out.group.log_g),
      .wr_data_i (blk_t'(rd_rsp_i.data)),
      .rd_en_i   (gather_issue),
      .rd_base_i (ggroup.base),
      .rd_index_i(gather_beta_q),
      .rd_log_g_i(ggroup.log_g),
      .rd_data_o (gather_data)
  );

  agt_perm_lanes #(
      .WRITE(1'b0)
  ) u_read_lanes (
      .map_i(gather_map_q),
      .blk_i(gather_data),
      .blk_o(gout_in.data)
  );

  assign gout_in.info = gather_info_q;

  gout_t gout;

  agt_ram_fifo #(
      .T    (gout_t),
      .DEPTH(OUT_DEPTH)
  ) u_gout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (gather_issued_q),
      .in_ready_o (gout_ready),
      .in_i       (gout_in),
      .out_valid_o(blk_valid_o),
      .out_ready_i(blk_ready_i),
      .out_o      (gout),
      .count_o    (gout_count)
  );

  assign blk_o = gout.data;
  assign blk_info_o = gout.info;

  // ---------------------------------------------------------------------------
  // Scatter: blocks from the ring

  logic exit_valid_q;
  blk_t exit_q;
  logic [MAP_W-1:0] exit_wmap_q;
  logic [LOG_G_W-1:0] exit_log_g_q;
  blk_t exit_lanes;
  sslot_t scatter_base_q;
  logic [1:0] scatter_beta_q;
  logic scatter_group_done;
  sgroup_t sgroup_in;
  logic sgroup_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_valid_q <= 1'b0;
    end else begin
      exit_valid_q <= exit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exit_valid_i) begin
      exit_q <= exit_i;
      exit_wmap_q <= exit_wmap_i;
      exit_log_g_q <= exit_log_g_i;
    end
  end

  agt_perm_lanes #(
      .WRITE(1'b1)
  ) u_write_lanes (
      .map_i(exit_wmap_q),
      .blk_i(exit_q),
      .blk_o(exit_lanes)
  );

  assign scatter_group_done = exit_valid_q && (scatter_beta_q == group_last(exit_log_g_q));
  assign sgroup_in.base = scatter_base_q;
  assign sgroup_in.log_g = exit_log_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scatter_base_q <= '0;
      scatter_beta_q <= '0;
    end else if (exit_valid_q) begin
      if (scatter_group_done) begin
        scatter_base_q <= scatter_base_q + (sslot_t'(1) << exit_log_g_q);
        scatter_beta_q <= '0;
      end else begin
        scatter_beta_q <= scatter_beta_q + 1'b1;
      end
    end
  end

  // Scatter: vector read-out
  logic sgroup_valid;
  logic sgroup_ready;
  sgroup_t sgroup;
  logic [$clog2(SCATTER_SLOTS+1)-1:0] sgroup_count;
  logic [1:0] scatter_index_q;
  logic scatter_issue;
  logic scatter_issued_q;
  logic scatter_space;
  blk_t scatter_data;
  logic sout_valid;
  logic sout_ready;
  logic sout_in_ready;
  blk_t sout;
  logic [$clog2(OUT_DEPTH+1)-1:0] sout_count;

  agt_fifo #(
      .T    (sgroup_t),
      .DEPTH(SCATTER_SLOTS)
  ) u_sgroups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (scatter_group_done),
      .in_ready_o (sgroup_in_ready),
      .in_i       (sgroup_in),
      .out_valid_o(sgroup_valid),
      .out_ready_i(sgroup_ready),
      .out_o      (sgroup),
      .count_o    (sgroup_count)
  );

  agt_perm_turn #(
      .SCATTER(1'b1),
      .SLOTS  (SCATTER_SLOTS)
  ) u_scatter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (exit_valid_q),
      .wr_base_i (scatter_base_q),
      .wr_index_i(scatter_beta_q),
      .wr_log_g_i(exit_log_g_q),
      .wr_data_i (exit_lanes),
      .rd_en_i   (scatter_issue),
      .rd_base_i (sgroup.base),
      .rd_index_i(scatter_index_q),
      .rd_log_g_i(sgroup.log_g),
      .rd_data_o (scatter_data)
  );

  assign sout_ready = wr_req_valid_o && wr_req_ready_i;
  assign scatter_space = (32'(sout_count) + 32'(scatter_issued_q)) < OUT_DEPTH + 32'(sout_ready);
  assign scatter_issue = sgroup_valid && scatter_space;
  assign sgroup_ready = scatter_issue && (scatter_index_q == group_last(sgroup.log_g));
  assign slot_free_o = scatter_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scatter_index_q  <= '0;
      scatter_issued_q <= 1'b0;
    end else begin
      scatter_issued_q <= scatter_issue;
      if (scatter_issue) begin
        scatter_index_q <= sgroup_ready ? 2'd0 : scatter_index_q + 1'b1;
      end
    end
  end

  agt_ram_fifo #(
      .T    (blk_t),
      .DEPTH(OUT_DEPTH)
  ) u_sout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (scatter_issued_q),
      .in_ready_o (sout_in_ready),
      .in_i       (scatter_data),
      .out_valid_o(sout_valid),
      .out_ready_i(sout_ready),
      .out_o      (sout),
      .count_o    (sout_count)
  );

  // An uncorrectable word is faulted by the scratchpad itself, so the gather
  // lands the data as it is and carries on.
  logic unused_rsp_err;
  assign unused_rsp_err = rd_rsp_i.err;

  // Scratchpad writes pair each vector with its header
  assign wr_req_valid_o = sout_valid && whdr_valid_i;
  assign whdr_ready_o   = sout_ready;

  always_comb begin
    wr_req_o.job  = whdr_i.job;
    wr_req_o.addr = whdr_i.addr;
    wr_req_o.rot  = whdr_i.rot;
    wr_req_o.data = agt_vec_t'(sout);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(pending_count) <= PENDING && 32'(ggroup_count) <= GATHER_SLOTS
                   && 32'(sgroup_count) <= SCATTER_SLOTS)
  else $error("agt_perm queue count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> pending_valid)
  else $error("agt_perm read response without request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_rsp_valid_i && pending_out.last |-> ggroup_in_ready)
  else $error("agt_perm gather group queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gather_issued_q |-> gout_ready)
  else $error("agt_perm gather output overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) scatter_group_done |-> sgroup_in_ready)
  else $error("agt_perm scatter group queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) scatter_issued_q |-> sout_in_ready)
  else $error("agt_perm scatter output overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gather_free_q <= (GATHER_W + 1)'(GATHER_SLOTS))
  else $error("agt_perm gather slot count overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("agt_perm read command changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("agt_perm read request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("agt_perm write request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blk_valid_o && !blk_ready_i |=> blk_valid_o && $stable(
      blk_o
  ))
  else $error("agt_perm block changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   whdr_valid_i && !whdr_ready_o |=> whdr_valid_i && $stable(
      whdr_i
  ))
  else $error("agt_perm write header changed while stalled");
`endif

endmodule
