// Output rows of the base-conversion unit and their completions
//
// A slot is reserved before the first chunk of a row enters the reduction, so
// results never wait. Chunks land in one RAM per chunk position, and a row whose
// last chunk has landed is read out in slot order and held in the RAM outputs
// until the scratchpad takes it. The last row of an output limb carries the
// task's completion, which is queued when its write is taken.
module agt_bconv_wbuf
  import agt_pkg::*;
  import agt_bconv_pkg::*;
#(
    parameter  type         done_t     = agt_done_t,
    parameter  type         wr_req_t   = agt_vwr_req_t,
    localparam int unsigned ROW_SLOT_W = $clog2(WRITE_ROWS)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output logic                              alloc_ready_o,
    input  logic                              alloc_valid_i,
    input  agt_bconv_dest_t                   alloc_dest_i,
    output logic             [ROW_SLOT_W-1:0] alloc_slot_o,
    input  logic                              chunk_valid_i,
    input  logic             [ROW_SLOT_W-1:0] chunk_slot_i,
    input  agt_bconv_chunk_t                  chunk_idx_i,
    input  agt_bconv_coefs_t                  chunk_i,
    output logic                              wr_req_valid_o,
    input  logic                              wr_req_ready_i,
    output wr_req_t                           wr_req_o,
    output logic                              done_valid_o,
    input  logic                              done_ready_i,
    output done_t                             done_o
);

  localparam int unsigned COUNT_W = $clog2(WRITE_ROWS + 1);
  localparam int unsigned DONE_DEPTH = 4;

  // Slot bookkeeping
  logic            [ROW_SLOT_W-1:0] alloc_ptr_q;
  logic            [ROW_SLOT_W-1:0] head_q;
  logic            [   COUNT_W-1:0] used_q;
  logic            [WRITE_ROWS-1:0] full_q;
  agt_bconv_dest_t                  dest_q      [WRITE_ROWS];
  logic                             alloc;
  logic                             read_head;
  logic                             out_valid_q;
  agt_bconv_dest_t                  out_dest_q;
  logic                             out_take;
  logic                             out_go;
  logic                             done_room;
  logic                             chunk_last;

  assign alloc_ready_o = used_q != COUNT_W'(WRITE_ROWS);
  assign alloc = alloc_valid_i && alloc_ready_o;
  assign alloc_slot_o = alloc_ptr_q;
  assign chunk_last = chunk_valid_i && chunk_idx_i == CHUNK_W'(CHUNKS - 1);
  assign out_take = out_go && (out_dest_q.factor_high || wr_req_ready_i);
  assign read_head = full_q[head_q] && (!out_valid_q || out_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      head_q <= '0;
      used_q <= '0;
      full_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (read_head) begin
        head_q <= head_q + 1'b1;
      end
      if (alloc && !read_head) begin
        used_q <= used_q + 1'b1;
      end else if (read_head && !alloc) begin
        used_q <= used_q - 1'b1;
      end
      for (int unsigned s = 0; s < WRITE_ROWS; s++) begin
        if (chunk_last && chunk_slot_i == ROW_SLOT_W'(s)) begin
          full_q[s] <= 1'b1;
        end else if (read_head && head_q == ROW_SLOT_W'(s)) begin
          full_q[s] <= 1'b0;
        end
      end
      if (read_head) begin
        out_valid_q <= 1'b1;
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      dest_q[alloc_ptr_q] <= alloc_dest_i;
    end
    if (read_head) begin
      out_dest_q <= dest_q[head_q];
    end
  end

  // Row data, one RAM per chunk position
  agt_bconv_coefs_t [CHUNKS-1:0] row_rd;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_rows
    agt_ram_1r1w #(
        .WIDTH($bits(agt_bconv_coefs_t)),
        .DEPTH(WRITE_ROWS)
    ) u_row (
        .clk_i    (clk_i),
        .rd_en_i  (read_head),
        .rd_addr_i(head_q),
        .rd_data_o(row_rd[c]),
        .wr_en_i  (chunk_valid_i && chunk_idx_i == CHUNK_W'(c)),
        .wr_addr_i(chunk_slot_i),
        .wr_data_i(chunk_i)
    );
  end

  // Write request, held back while its completion has no room. Rows of a
  // faulted group are dropped here and only their completions go out.
  assign out_go = out_valid_q && (!out_dest_q.done || done_room);
  assign wr_req_valid_o = out_go && !out_dest_q.factor_high;

  always_comb begin
    wr_req_o.job  = out_dest_q.job;
    wr_req_o.addr = {BANKS{out_dest_q.row}};
    wr_req_o.rot  = out_dest_q.rot;
    wr_req_o.data = row_rd;
  end

  // Completions
  done_t done_in;
  logic [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;

  always_comb begin
    done_in = '0;
    done_in.job = out_dest_q.job;
    done_in.tag = out_dest_q.tag;
    if (out_dest_q.factor_high) begin
      done_in.err   = 1'b1;
      done_in.cause = 8'(CAUSE_FIELD);
    end
  end

  agt_fifo #(
      .T    (done_t),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_take && out_dest_q.done),
      .in_ready_o (done_room),
      .in_i       (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_o      (done_o),
      .count_o    (unused_done_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o)
  else $error("agt_bconv_wbuf slot reserved without credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_last |-> !full_q[chunk_slot_i])
  else $error("agt_bconv_wbuf row landed in a full slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= COUNT_W'(WRITE_ROWS))
  else $error("agt_bconv_wbuf slot count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("agt_bconv_wbuf write changed while stalled");
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  out_take && out_dest_q.factor_high && out_dest_q.done);
`endif

endmodule
