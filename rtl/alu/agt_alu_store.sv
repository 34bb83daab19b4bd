// Result rows and completions of the element-wise unit
//
// A row is booked in the descriptor FIFO before its first chunk enters the
// lanes, so the result RAMs always have room for everything in flight and the
// lanes never stall. Chunks fill the booked rows in order, and a full row is
// read out and written to the scratchpad, or sent to the write stream one
// chunk per cycle. A row holding a dropped chunk is not written, and its
// chunks go to the write stream as zeros with err set. The end of a task's
// last row pushes its completion, and waits while the completion FIFO is full.
module agt_alu_store
  import agt_pkg::*;
  import agt_alu_pkg::*;
#(
    parameter type wr_req_t = agt_vwr_req_t,
    parameter type done_t   = agt_done_t,
    parameter type stream_t = agt_stream_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      row_valid_i,
    output logic      row_ready_o,
    input  row_wr_t   row_i,
    input  logic      valid_i,
    input  logic      drop_i,
    input  lane_vec_t r_i,
    output logic      wr_req_valid_o,
    input  logic      wr_req_ready_i,
    output wr_req_t   wr_req_o,
    output logic      stream_valid_o,
    input  logic      stream_ready_i,
    output stream_t   stream_o,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output done_t     done_o
);

  localparam int unsigned DONES = 2;
  localparam int unsigned ROW_CNT_W = $clog2(OUT_ROWS + 1);

  typedef logic [OUT_ROW_W-1:0] out_row_t;

  function automatic out_row_t next_row(input out_row_t row);
    return (row == out_row_t'(OUT_ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  // Booked rows
  logic row_head_valid;
  row_wr_t row_head;
  logic wr_take;
  logic row_done;
  logic [ROW_CNT_W-1:0] unused_row_count;

  agt_fifo #(
      .T    (row_wr_t),
      .DEPTH(OUT_ROWS)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (row_valid_i),
      .in_ready_o (row_ready_o),
      .in_i       (row_i),
      .out_valid_o(row_head_valid),
      .out_ready_i(row_done),
      .out_o      (row_head),
      .count_o    (unused_row_count)
  );

  // Kind of each result RAM row. Rows are booked, filled and drained in the
  // same circular order, so the k-th booked row sits in RAM row k mod OUT_ROWS.
  out_row_t book_row_q;
  logic [OUT_ROWS-1:0] row_stream_q;
  logic [OUT_ROWS-1:0] row_drop_q;
  logic book;

  assign book = row_valid_i && row_ready_o;

  // Fill
  out_row_t fill_row_q;
  logic [CHUNK_IDX_W-1:0] fill_chunk_q;
  logic fill_end;
  logic [ROW_CNT_W-1:0] full_q;

  assign fill_end = valid_i && (fill_chunk_q == CHUNK_IDX_W'(CHUNKS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      book_row_q <= '0;
    end else if (book) begin
      book_row_q <= next_row(book_row_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (book) begin
      row_stream_q[book_row_q] <= row_i.stream;
      row_drop_q[book_row_q]   <= 1'b0;
    end
    if (valid_i && drop_i) begin
      row_drop_q[fill_row_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_row_q   <= '0;
      fill_chunk_q <= '0;
    end else if (valid_i) begin
      fill_chunk_q <= fill_chunk_q + 1'b1;
      if (fill_end) begin
        fill_row_q <= next_row(fill_row_q);
      end
    end
  end

  // Drain. A drained row is written whole (out_valid_q), sent chunk by chunk
  // (send_valid_q) or, when dropped on the way to the scratchpad, skipped.
  out_row_t drain_row_q;
  logic out_valid_q;
  logic send_valid_q;
  logic skip_valid_q;
  logic out_drop_q;
  logic [CHUNK_IDX_W-1:0] send_chunk_q;
  logic send_last;
  logic stream_take;
  logic send_done;
  logic skip_done;
  logic drain;
  logic done_in_ready;
  lane_vec_t [CHUNKS-1:0] out_data;

  assign drain = (full_q != '0) && (!(out_valid_q || send_valid_q || skip_valid_q) || row_done);
  assign wr_req_valid_o = out_valid_q && (!row_head.last || done_in_ready);
  assign wr_take = wr_req_valid_o && wr_req_ready_i;

  assign send_last = (send_chunk_q == CHUNK_IDX_W'(CHUNKS - 1));
  assign stream_valid_o = send_valid_q && (!(row_head.last && send_last) || done_in_ready);
  assign stream_take = stream_valid_o && stream_ready_i;
  assign send_done = stream_take && send_last;
  assign skip_done = skip_valid_q && (!row_head.last || done_in_ready);
  assign row_done = wr_take || send_done || skip_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_row_q <= '0;
      out_valid_q <= 1'b0;
      send_valid_q <= 1'b0;
      skip_valid_q <= 1'b0;
      out_drop_q <= 1'b0;
      send_chunk_q <= '0;
      full_q <= '0;
    end else begin
      full_q <= full_q + ROW_CNT_W'(fill_end) - ROW_CNT_W'(drain);
      if (drain) begin
        drain_row_q  <= next_row(drain_row_q);
        out_valid_q  <= !row_stream_q[drain_row_q] && !row_drop_q[drain_row_q];
        send_valid_q <= row_stream_q[drain_row_q];
        skip_valid_q <= !row_stream_q[drain_row_q] && row_drop_q[drain_row_q];
        out_drop_q   <= row_drop_q[drain_row_q];
      end else if (row_done) begin
        out_valid_q  <= 1'b0;
        send_valid_q <= 1'b0;
        skip_valid_q <= 1'b0;
      end
      if (stream_take) begin
        send_chunk_q <= send_chunk_q + 1'b1;
      end
    end
  end

  // One RAM per chunk, built from macros where it is over 4,096 bits
  for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
    agt_ram_1r1w #(
        .WIDTH($bits(lane_vec_t)),
        .DEPTH(OUT_ROWS)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (drain),
        .rd_addr_i(drain_row_q),
        .rd_data_o(out_data[k]),
        .wr_en_i  (valid_i && (fill_chunk_q == CHUNK_IDX_W'(k))),
        .wr_addr_i(fill_row_q),
        .wr_data_i(r_i)
    );
  end

  always_comb begin
    wr_req_o.job  = row_head.job;
    wr_req_o.addr = {BANKS{row_head.addr}};
    wr_req_o.rot  = row_head.rot;
    wr_req_o.data = agt_vec_t'(out_data);
  end

  always_comb begin
    stream_o = '0;
    stream_o.job = row_head.job;
    stream_o.sid = row_head.sid;
    stream_o.data = out_drop_q ? '0 : out_data[send_chunk_q];
    stream_o.last = row_head.last && send_last;
    stream_o.err = out_drop_q;
  end

  // Completions
  done_t done_in;
  logic [$clog2(DONES+1)-1:0] unused_done_count;

  always_comb begin
    done_in = '0;
    done_in.job = row_head.job;
    done_in.tag = row_head.tag;
    done_in.err = out_drop_q;
    done_in.cause = out_drop_q ? CAUSE_READ : CAUSE_NONE;
  end

  agt_fifo #(
      .T    (done_t),
      .DEPTH(DONES)
  ) u_dones (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (row_done && row_head.last),
      .in_ready_o (done_in_ready),
      .in_i       (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_o      (done_o),
      .count_o    (unused_done_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && fill_chunk_q == '0 |-> row_head_valid)
  else $error("agt_alu_store result without a booked row");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_q || send_valid_q || skip_valid_q |-> row_head_valid)
  else $error("agt_alu_store row without its descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {out_valid_q, send_valid_q, skip_valid_q}
  ))
  else $error("agt_alu_store drained row of two kinds");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_q || send_valid_q || skip_valid_q |-> row_head.stream == send_valid_q)
  else $error("agt_alu_store row kind differs from its descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send_valid_q |-> send_chunk_q == '0)
  else $error("agt_alu_store send left in mid-row");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ))
  else $error("agt_alu_store stream vector changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q <= ROW_CNT_W'(OUT_ROWS))
  else $error("agt_alu_store result rows overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("agt_alu_store write request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("agt_alu_store completion changed while stalled");
`endif

endmodule
