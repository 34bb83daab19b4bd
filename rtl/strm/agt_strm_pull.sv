// Pull port towards agt_alu
//
// A pull for a stream that no port serves binds the port to that stream's
// engine. We then read the engine's landed blocks a chunk per cycle from the
// landing RAMs, cut the chunks into vectors and keep the next vector in a head
// register, which answers the pull. Once the engine is closed the port drops
// what it buffered and answers with error vectors until the stream's count is
// used up.
module agt_strm_pull
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type pull_t = agt_stream_pull_t,
    parameter type vec_t  = agt_stream_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // agt_alu
    input  logic                    pull_valid_i,
    input  pull_t                   pull_i,
    output logic                    vector_valid_o,
    output vec_t                    vector_o,
    // Engines that a pull can attach to
    input  logic     [RSTREAMS-1:0] free_i,
    input  agt_sid_t [RSTREAMS-1:0] sid_i,
    output logic                    bound_o,
    output rstream_t                bind_o,
    // Bound engine
    input  logic                    live_i,
    input  logic                    head_valid_i,
    input  port_t                   head_port_i,
    input  rslot_t                  head_slot_i,
    input  logic     [   CIB_W-1:0] head_cib_i,
    input  logic                    err_fill_i,
    input  logic                    fill_more_i,
    input  logic                    fill_last_i,
    input  logic                    pulled_i,
    output logic                    chunk_read_o,
    output logic                    fill_o,
    output logic                    pull_o,
    // Landing RAM reads
    output logic                    rd_valid_o,
    output port_t                   rd_port_o,
    output rslot_t                  rd_slot_o,
    output logic     [   CIB_W-1:0] rd_cib_o,
    output logic                    rd_free_o,
    input  logic                    rd_grant_i,
    input  chunk_t   [   PORTS-1:0] ur_data_i
);

  localparam int unsigned CHUNK_FIFO = 3;
  localparam int unsigned COUNT_W = $clog2(CHUNK_FIFO + 1);

  // Binding
  logic bound_q;
  rstream_t bind_q;
  agt_job_t job_q;
  agt_sid_t sid_q;
  logic [RSTREAMS-1:0] match;
  logic match_any;
  rstream_t match_idx;
  logic attach;
  logic detach;

  always_comb begin
    match_any = 1'b0;
    match_idx = '0;
    for (int e = RSTREAMS - 1; e >= 0; e--) begin
      match[e] = free_i[e] && (agt_job_t'(e / READS_PER_JOB) == pull_i.job) &&
          (sid_i[e] == pull_i.sid);
      if (match[e]) begin
        match_any = 1'b1;
        match_idx = rstream_t'(e);
      end
    end
  end

  assign attach  = !bound_q && pull_valid_i && match_any;
  assign detach  = bound_q && (!live_i || pulled_i);
  assign bound_o = bound_q;
  assign bind_o  = bind_q;

  // Chunk reads
  logic inflight_q;
  port_t inflight_port_q;
  logic [COUNT_W-1:0] fifo_count;
  logic flush;

  assign flush = detach || (bound_q && err_fill_i);
  assign rd_valid_o = bound_q && live_i && !err_fill_i && head_valid_i &&
      (32'(fifo_count) + 32'(inflight_q) < CHUNK_FIFO);
  assign rd_port_o = head_port_i;
  assign rd_slot_o = head_slot_i;
  assign rd_cib_o = head_cib_i;
  assign rd_free_o = (head_cib_i == CIB_W'(CHUNKS_PER_BLOCK - 1));
  assign chunk_read_o = rd_valid_o && rd_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
      inflight_port_q <= '0;
    end else begin
      inflight_q <= chunk_read_o;
      inflight_port_q <= head_port_i;
    end
  end

  // Chunks to vectors
  logic fifo_valid;
  logic fifo_ready;
  chunk_t fifo_chunk;
  logic gb_valid;
  logic gb_ready;
  logic [VEC_BITS-1:0] gb_vec;
  logic unused_fifo_ready;
  logic unused_gb_empty;

  agt_fifo #(
      .T    (chunk_t),
      .DEPTH(CHUNK_FIFO)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (inflight_q && !flush),
      .in_ready_o (unused_fifo_ready),
      .in_i       (ur_data_i[inflight_port_q]),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_ready),
      .out_o      (fifo_chunk),
      .count_o    (fifo_count)
  );

  agt_strm_gearbox #(
      .UNIT_W     (VEC_UNIT),
      .IN_UNITS   (CHUNK_BITS / VEC_UNIT),
      .OUT_UNITS  (VEC_BITS / VEC_UNIT),
      .SPARE_UNITS(VEC_BITS / VEC_UNIT)
  ) u_gearbox (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (fifo_valid && !flush),
      .in_ready_o (fifo_ready),
      .in_i       (fifo_chunk),
      .out_valid_o(gb_valid),
      .out_ready_i(gb_ready),
      .out_o      (gb_vec),
      .empty_o    (unused_gb_empty)
  );

  // Head register
  logic head_valid_q;
  logic [VEC_BITS-1:0] head_data_q;
  logic head_err_q;
  logic head_last_q;
  logic xfer;
  logic head_load;

  assign vector_valid_o = head_valid_q && pull_valid_i && pull_i.job == job_q &&
      pull_i.sid == sid_q;
  assign xfer = vector_valid_o;
  assign head_load = bound_q && live_i && (!head_valid_q || xfer) &&
      (err_fill_i ? fill_more_i : gb_valid);
  assign gb_ready = head_load && !err_fill_i;
  assign fill_o = head_load;
  assign pull_o = xfer;

  always_comb begin
    vector_o = '0;
    vector_o.job = job_q;
    vector_o.sid = sid_q;
    vector_o.data = head_data_q;
    vector_o.last = head_last_q;
    vector_o.err = head_err_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= 1'b0;
      bind_q <= '0;
      job_q <= '0;
      sid_q <= '0;
      head_valid_q <= 1'b0;
      head_err_q <= 1'b0;
      head_last_q <= 1'b0;
    end else begin
      if (attach) begin
        bound_q <= 1'b1;
        bind_q  <= match_idx;
        job_q   <= pull_i.job;
        sid_q   <= pull_i.sid;
      end else if (detach) begin
        bound_q <= 1'b0;
      end
      if (detach) begin
        head_valid_q <= 1'b0;
      end else if (head_load) begin
        head_valid_q <= 1'b1;
        head_err_q   <= err_fill_i;
        head_last_q  <= fill_last_i;
      end else if (xfer) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_data_q <= err_fill_i ? '0 : gb_vec;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) vector_valid_o |-> pull_valid_i)
  else $error("agt_strm_pull vector without a pull");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q && pull_valid_i |-> pull_i.job == job_q && pull_i.sid == sid_q)
  else $error("agt_strm_pull pull of another stream while a vector waits");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pull_valid_i && !vector_valid_o |=> !pull_valid_i || $stable(
      pull_i
  ))
  else $error("agt_strm_pull pull request changed before its vector");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gb_valid && bound_q && !err_fill_i |-> fill_more_i)
  else $error("agt_strm_pull more data than the stream's vectors");
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> fifo_count < COUNT_W'(3))
  else $error("agt_strm_pull chunk landed on a full buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detach && pulled_i |-> !head_valid_q && !gb_valid && !fifo_valid)
  else $error("agt_strm_pull data left after the last vector");
`endif

endmodule
