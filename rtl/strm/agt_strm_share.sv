// Landing slot budget of the load streams and pass read streams
//
// Every limit is the same on all ports, so one sum covers them. A load stream
// counts its limit from its admission until it is idle, and a read stream
// engine counts its cap from its opening until its end. A load stream is
// admitted, a narrowed one widened and a read stream opened only while the sum
// stays within a port's slots, and the boost is held only with no read stream.
// The engine caps are summed into a register, and the cap of an opening taken
// in the cycle before is added to it, so a cap that an engine frees is counted
// for one cycle more.
module agt_strm_share
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Load streams
    input  logic     [          STREAMS-1:0]                   want_i,
    input  logic     [          STREAMS-1:0]                   active_i,
    input  logic     [          STREAMS-1:0][       PORTS-1:0] over_i,
    input  logic     [          STREAMS-1:0]                   over_narrow_i,
    input  logic     [          STREAMS-1:0]                   done_fire_i,
    output logic     [          STREAMS-1:0]                   boost_o,
    output logic     [          STREAMS-1:0]                   admit_o,
    output logic     [          STREAMS-1:0]                   narrow_o,
    // Read stream engines and openings
    input  logic     [         RSTREAMS-1:0][STREAM_CAP_W-1:0] cap_i,
    input  logic     [AGT_CFG.job_slots-1:0]                   job_open_i,
    input  logic                                               open_valid_i,
    input  agt_job_t                                           open_job_i,
    input  logic     [     STREAM_CAP_W-1:0]                   open_cap_i,
    input  logic                                               open_fire_i,
    output logic                                               open_room_o
);

  localparam int unsigned SUM_W = $clog2(RSLOTS + RSTREAMS * (1 << STREAM_CAP_W) + 1);

  typedef logic [SUM_W-1:0] sum_t;

  // Boost
  logic boost_valid_q;
  logic boost_return_q;
  stream_t boost_owner_q;
  logic [STREAMS-1:0] boost_gnt;
  logic [STREAM_W-1:0] boost_idx;
  logic boost_any;
  logic boost_grant;
  logic boost_block;
  logic [STREAMS-1:0] owner_onehot;
  logic owner_yield;
  logic owner_over;
  logic unused_boost_gnt;

  // A pass read stream that is open or waiting to open, or a load stream
  // still narrowed, keeps the boost away
  assign boost_block = (|job_open_i) || open_valid_i || (|narrow_o);
  assign boost_grant = !boost_valid_q && boost_any && !boost_block;
  assign owner_onehot = STREAMS'(1) << boost_owner_q;
  assign owner_yield = !(|(want_i & owner_onehot)) || boost_block ||
      ((|(want_i & ~owner_onehot)) && (|(done_fire_i & owner_onehot)));
  assign owner_over = |over_i[boost_owner_q];
  assign unused_boost_gnt = ^boost_gnt;

  agt_rr_arb #(
      .N(STREAMS)
  ) u_boost_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_i),
      .advance_i(boost_grant),
      .gnt_o    (boost_gnt),
      .gnt_idx_o(boost_idx),
      .valid_o  (boost_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_valid_q  <= 1'b0;
      boost_return_q <= 1'b0;
      boost_owner_q  <= '0;
    end else if (!boost_valid_q) begin
      if (boost_grant) begin
        boost_valid_q  <= 1'b1;
        boost_return_q <= 1'b0;
        boost_owner_q  <= stream_t'(boost_idx);
      end
    end else if (!boost_return_q) begin
      if (owner_yield) begin
        boost_return_q <= 1'b1;
      end
    end else if (!owner_over) begin
      boost_valid_q <= 1'b0;
    end
  end

  assign boost_o = (boost_valid_q && !boost_return_q) ? owner_onehot : '0;

  // Limits counted in the sum
  logic [STREAMS-1:0] admitted_q;
  logic [STREAMS-1:0] narrow_q;
  logic [STREAMS-1:0] narrow_keep;
  sum_t [STREAMS-1:0] counted;
  sum_t [STREAMS-1:0] raised;
  sum_t load_total;
  sum_t [STREAMS-1:0] raise_used;
  sum_t [STREAMS-1:0] open_used;
  sum_t alone_used;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      narrow_keep[s] = job_open_i[s] || (open_valid_i && open_job_i == agt_job_t'(s));
      if (!admitted_q[s]) begin
        counted[s] = '0;
      end else if (boost_valid_q && boost_owner_q == stream_t'(s)) begin
        counted[s] = sum_t'(CAP_BASE + CAP_BOOST);
      end else if (narrow_q[s] && !over_narrow_i[s]) begin
        counted[s] = sum_t'(KSW_LOAD_CAP);
      end else begin
        counted[s] = sum_t'(CAP_BASE);
      end
      if (!admitted_q[s] && narrow_q[s]) begin
        raised[s] = sum_t'(KSW_LOAD_CAP);
      end else begin
        raised[s] = sum_t'(CAP_BASE);
      end
    end
  end

  // Load limits after each possible raise
  always_comb begin
    load_total = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      load_total += counted[s];
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      raise_used[s] = load_total - counted[s] + raised[s];
      open_used[s]  = raise_used[s] + sum_t'(open_cap_i);
    end
    alone_used = load_total + sum_t'(open_cap_i);
  end

  // Engine caps as a balanced adder tree
  localparam int unsigned TREE_LEVELS = $clog2(RSTREAMS);
  localparam int unsigned TREE_LEAVES = 1 << TREE_LEVELS;

  sum_t [TREE_LEAVES-1:0] leaf;
  sum_t cap_total;

  always_comb begin
    leaf = '0;
    for (int unsigned e = 0; e < RSTREAMS; e++) begin
      leaf[e] = sum_t'(cap_i[e]);
    end
  end

  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_tree
    sum_t [(TREE_LEAVES >> level)-1:0] node;
    if (level == 0) begin : g_leaves
      assign node = leaf;
    end else begin : g_adders
      for (genvar n = 0; n < (TREE_LEAVES >> level); n++) begin : g_node
        assign node[n] = g_tree[level-1].node[2*n] + g_tree[level-1].node[2*n+1];
      end
    end
  end

  assign cap_total = g_tree[TREE_LEVELS].node[0];

  // Counted caps
  sum_t cap_total_q;
  sum_t cap_open_q;
  sum_t cap_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_total_q <= '0;
      cap_open_q  <= '0;
    end else begin
      cap_total_q <= cap_total;
      cap_open_q  <= open_fire_i ? sum_t'(open_cap_i) : '0;
    end
  end

  assign cap_used = cap_total_q + cap_open_q;

  // Each check compares the counted caps with a bound formed beside them. The
  // room for an opening is checked for every possible raise at once and picked
  // by the admission choice, to keep an add off the path to the room.
  function automatic logic fits(sum_t caps, sum_t used);
    return (used <= sum_t'(RSLOTS)) && (caps <= sum_t'(RSLOTS) - used);
  endfunction

  logic [STREAMS-1:0] raise_want;
  logic [STREAMS-1:0] raise_fit;
  logic [STREAMS-1:0] open_fit;
  logic alone_fit;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      raise_want[s] = active_i[s] && (!admitted_q[s] || (narrow_q[s] && !narrow_keep[s]));
      raise_fit[s]  = fits(cap_used, raise_used[s]);
      open_fit[s]   = fits(cap_used, open_used[s]);
    end
    alone_fit = fits(cap_used, alone_used);
  end

  // One admission or widening per cycle, lowest stream first
  logic raise_any;
  stream_t raise_idx;
  logic open_fit_pick;

  always_comb begin
    raise_any = 1'b0;
    raise_idx = '0;
    open_fit_pick = alone_fit;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (raise_want[s] && raise_fit[s]) begin
        raise_any = 1'b1;
        raise_idx = stream_t'(s);
        open_fit_pick = open_fit[s];
      end
    end
  end

  assign open_room_o = !boost_valid_q && open_fit_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
      narrow_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (!active_i[s]) begin
          admitted_q[s] <= 1'b0;
          narrow_q[s]   <= narrow_keep[s];
        end else if (narrow_keep[s]) begin
          narrow_q[s] <= 1'b1;
        end
      end
      if (raise_any) begin
        if (!admitted_q[raise_idx]) begin
          admitted_q[raise_idx] <= 1'b1;
        end else begin
          narrow_q[raise_idx] <= 1'b0;
        end
      end
    end
  end

  assign admit_o  = admitted_q;
  assign narrow_o = narrow_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(load_total) + 32'(cap_total) <= RSLOTS)
  else $error("agt_strm_share slot limits on a port add up to more than its slots");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(cap_total) <= 32'(cap_used))
  else $error("agt_strm_share counts fewer engine slots than the engines hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_fire_i |-> open_valid_i && open_room_o)
  else $error("agt_strm_share opening taken without room");
  for (genvar s = 0; s < STREAMS; s++) begin : g_limit_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     |over_i[s] |-> boost_valid_q && boost_owner_q == stream_t'(s))
    else $error("agt_strm_share stream above its base slot limit without the boost");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   boost_valid_q |-> !(|job_open_i) || boost_return_q)
  else $error("agt_strm_share boost held while a pass read stream is open");
`endif

endmodule
