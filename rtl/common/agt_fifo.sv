// Register FIFO with valid/ready on both sides
module agt_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_o,
    output logic [CNT_W-1:0] count_o
);

  T entries_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_o = entries_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[wr_ptr_q] <= in_i;
    end
  end

`ifndef SYNTHESIS
  if ((1 << CNT_W) != DEPTH + 1) begin : g_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CNT_W'(DEPTH))
    else $error("agt_fifo count past depth");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("agt_fifo head changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   (count_q == CNT_W'(DEPTH)) |-> !in_ready_o)
  else $error("agt_fifo ready while full");
  cover property (@(posedge clk_i) disable iff (!rst_ni) push && pop && count_q != '0);
`endif

endmodule
