// Row FIFO in a RAM with its read register as the output stage
//
// There is no input ready. The writer keeps count_o plus its own requests in
// flight at or below DEPTH + 1, which is what the RAM and the output register
// hold together.
module agt_strm_row_buf #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 2)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_o,
    output logic [CNT_W-1:0] count_o
);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] stored_q;
  logic read;

  assign read = (stored_q != '0) && (!out_valid_o || out_ready_i);
  assign count_o = stored_q + CNT_W'(out_valid_o);

  agt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(out_o),
      .wr_en_i  (in_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      out_valid_o <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      out_valid_o <= 1'b0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CNT_W'(in_valid_i) - CNT_W'(read);
      if (read) begin
        out_valid_o <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_o <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> stored_q < CNT_W'(DEPTH) || read)
  else $error("agt_strm_row_buf overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("agt_strm_row_buf output changed while stalled");
`endif

endmodule
