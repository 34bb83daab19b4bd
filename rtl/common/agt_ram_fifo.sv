// FIFO with valid/ready on both sides and its entries in agt_ram_1r1w
//
// Entries wait in the RAM, and the head is read ahead into the RAM's read
// register, which holds it until it is taken. A pushed entry reaches the
// output two cycles after its push, one cycle later than in agt_fifo. The
// count covers the head, so a push never writes the address being read.
module agt_ram_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_o,
    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned WIDTH = $bits(T);

  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] stored_q;
  logic head_q;
  logic push;
  logic pop;
  logic fetch;
  logic [WIDTH-1:0] head_data;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = head_q;
  assign out_o = T'(head_data);
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = head_q && out_ready_i;
  assign fetch = (stored_q != '0) && (!head_q || out_ready_i);

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers, counts and head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      stored_q <= '0;
      head_q   <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (fetch) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
      if (push && !fetch) begin
        stored_q <= stored_q + 1'b1;
      end else if (fetch && !push) begin
        stored_q <= stored_q - 1'b1;
      end
      if (fetch) begin
        head_q <= 1'b1;
      end else if (pop) begin
        head_q <= 1'b0;
      end
    end
  end

  // Storage
  agt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (fetch),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(head_data),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(WIDTH'(in_i))
  );

`ifndef SYNTHESIS
  if ((1 << CNT_W) != DEPTH + 1) begin : g_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CNT_W'(DEPTH))
    else $error("agt_ram_fifo count past depth");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == stored_q + CNT_W'(head_q))
  else $error("agt_ram_fifo count differs from stored entries and head");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && fetch |-> wr_ptr_q != rd_ptr_q)
  else $error("agt_ram_fifo write meets the read of its address");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("agt_ram_fifo head changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count_q == CNT_W'(DEPTH)) |-> !in_ready_o)
  else $error("agt_ram_fifo ready while full");
  cover property (@(posedge clk_i) disable iff (!rst_ni) push && fetch && pop);
`endif

endmodule
