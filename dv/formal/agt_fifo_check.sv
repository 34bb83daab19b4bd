// Property wrapper of agt_fifo
//
// We follow one entry through the FIFO. The entry is picked by the free input
// track_i on its push, and a shadow counter keeps the number of entries ahead
// of it. It must reach the head after exactly those pops and leave with the
// data it was pushed with, which rules out a lost, duplicated or reordered
// entry for every entry, because the solver may pick any one of them.
module agt_fifo_check #(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned DATA_W = 2,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              in_valid_i,
    input logic [DATA_W-1:0] in_i,
    input logic              out_ready_i,
    input logic              track_i
);

  typedef logic [DATA_W-1:0] data_t;

  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic [CNT_W-1:0] count;
  logic push;
  logic pop;

  agt_fifo #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // Shadow occupancy
  logic [CNT_W:0] occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (flush_i) begin
      occupancy_q <= '0;
    end else if (push && !pop) begin
      occupancy_q <= occupancy_q + 1'b1;
    end else if (pop && !push) begin
      occupancy_q <= occupancy_q - 1'b1;
    end
  end

  // Tracked entry
  logic tracked_q;
  data_t tracked_data_q;
  logic [CNT_W:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (flush_i) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (pop && (ahead_q == '0)) begin
        tracked_q <= 1'b0;
      end else if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (push && track_i) begin
      tracked_q <= 1'b1;
      tracked_data_q <= in_i;
      ahead_q <= occupancy_q - (CNT_W + 1)'(pop);
    end
  end

  logic occupancy_match;
  logic flags_match;
  logic tracked_at_head;

  assign occupancy_match = ((CNT_W + 1)'(count) == occupancy_q);
  assign flags_match = (in_ready == (occupancy_q < (CNT_W + 1)'(DEPTH)))
      && (out_valid == (occupancy_q != '0));
  assign tracked_at_head = out_valid && (out_data == tracked_data_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Head held while stalled
  logic  stalled_q;
  data_t stalled_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      stalled_q <= out_valid && !out_ready_i && !flush_i;
      stalled_data_q <= out_data;
    end
  end

  assert property (@(posedge clk_i) !rst_ni || occupancy_match);
  assert property (@(posedge clk_i) !rst_ni || flags_match);
  assert property (@(posedge clk_i) !rst_ni || !tracked_q || (ahead_q < occupancy_q));
  assert property (@(posedge clk_i) !rst_ni || !tracked_q || (ahead_q != '0) || tracked_at_head);
  assert property (@(posedge clk_i) !rst_ni || !stalled_q
                   || (out_valid && (out_data == stalled_data_q)));
  cover property (@(posedge clk_i) rst_ni && tracked_q && (ahead_q == (CNT_W + 1)'(DEPTH - 1))
                  && pop);
`else
`ifndef SYNTHESIS
  // Full and empty follow the occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_match)
  else $error("agt_fifo_check count differs from pushes less pops");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   occupancy_q == (CNT_W + 1)'(DEPTH) |-> !in_ready && out_valid)
  else $error("agt_fifo_check full flags wrong");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   occupancy_q == '0 |-> in_ready && !out_valid)
  else $error("agt_fifo_check empty flags wrong");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_match)
  else $error("agt_fifo_check flags differ from occupancy");

  // Tracked entry leaves at its turn with its data
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_q |-> ahead_q < occupancy_q)
  else $error("agt_fifo_check tracked entry lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracked_q && ahead_q == '0 |-> tracked_at_head)
  else $error("agt_fifo_check tracked entry not at the head in its turn");

  // Head held while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && !out_ready_i && !flush_i |=> out_valid && $stable(
      out_data
  ))
  else $error("agt_fifo_check head changed while stalled");

  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracked_q && ahead_q == (CNT_W + 1)'(DEPTH - 1) && pop);
`endif
`endif

endmodule
