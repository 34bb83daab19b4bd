// Unpacker for load streams
//
// Work is handed out a row pair at a time: nine chunks that fill two rows
// exactly, so the gearbox is empty between pairs and pairs of different
// streams can follow each other. A stream offers a pair once every block of it
// has landed, and the unpacker then reads one chunk per cycle from the port
// RAMs, frees each block after its last chunk and writes the rows to the
// scratchpad.
module agt_strm_unpack
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Load streams
    input  logic         [STREAMS-1:0] win_valid_i,
    input  win_t         [STREAMS-1:0] win_i,
    output logic         [STREAMS-1:0] accept_o,
    output logic         [STREAMS-1:0] consumed_o,
    output logic         [STREAMS-1:0] written_o,
    // Landing RAM reads and frees
    output logic         [  PORTS-1:0] ur_en_o,
    output rslot_t                     ur_slot_o,
    output logic         [  CIB_W-1:0] ur_cib_o,
    input  chunk_t       [  PORTS-1:0] ur_data_i,
    output logic         [  PORTS-1:0] free_valid_o,
    output rslot_t                     free_slot_o,
    // Landing RAMs taken by the pull ports, and the one whose output we hold
    input  logic         [  PORTS-1:0] block_i,
    output logic         [  PORTS-1:0] hold_o,
    // Scratchpad writes
    output logic                       wr_req_valid_o,
    input  logic                       wr_req_ready_i,
    output agt_vwr_req_t               wr_req_o
);

  localparam int unsigned POS_W = CIB_W + 2;
  localparam int unsigned IDX_W = $clog2(PAIR_CHUNKS);
  localparam int unsigned WIN_W = (WIN_BLOCKS > 1) ? $clog2(WIN_BLOCKS) : 1;

  typedef struct packed {
    stream_t           stream;
    agt_job_t          job;
    agt_row_t          dst_row;
    logic [PAIR_W-1:0] pair;
  } meta_t;

  // Current pair
  logic active_q;
  port_t [WIN_BLOCKS-1:0] cur_port_q;
  rslot_t [WIN_BLOCKS-1:0] cur_slot_q;
  stream_t cur_stream_q;
  logic [POS_W-1:0] pos_q;
  logic [IDX_W-1:0] idx_q;

  // Chunk read
  logic rdv_q;
  port_t rd_port_q;
  logic gb_in_ready;
  logic read_go;
  logic last_chunk;
  logic [WIN_W-1:0] win_idx;
  port_t rd_port;
  rslot_t rd_slot;
  logic [CIB_W-1:0] rd_cib;

  assign read_go = active_q && (!rdv_q || gb_in_ready) && !block_i[rd_port];
  assign last_chunk = (idx_q == IDX_W'(PAIR_CHUNKS - 1));
  assign win_idx = WIN_W'(pos_q >> CIB_W);
  assign rd_port = cur_port_q[win_idx];
  assign rd_slot = cur_slot_q[win_idx];
  assign rd_cib = pos_q[CIB_W-1:0];

  assign ur_slot_o = rd_slot;
  assign ur_cib_o = rd_cib;
  assign free_slot_o = rd_slot;

  always_comb begin
    ur_en_o = '0;
    free_valid_o = '0;
    consumed_o = '0;
    if (read_go) begin
      ur_en_o[rd_port] = 1'b1;
      if (rd_cib == CIB_W'(CHUNKS_PER_BLOCK - 1)) begin
        free_valid_o[rd_port] = 1'b1;
        consumed_o[cur_stream_q] = 1'b1;
      end
    end
  end

  // A chunk read last cycle that the gearbox has not taken stays on its RAM's
  // output, so no other reader may use that RAM meanwhile
  always_comb begin
    hold_o = '0;
    if (rdv_q && !gb_in_ready) begin
      hold_o[rd_port_q] = 1'b1;
    end
  end

  // Pair selection
  logic meta_ready;
  logic [STREAMS-1:0] sel_gnt;
  logic [STREAM_W-1:0] sel_idx;
  logic sel_valid;
  logic take;
  win_t sel_win;

  assign take = sel_valid && meta_ready && (!active_q || (read_go && last_chunk));
  assign sel_win = win_i[sel_idx];
  assign accept_o = take ? sel_gnt : '0;

  agt_rr_arb #(
      .N(STREAMS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (win_valid_i),
      .advance_i(take),
      .gnt_o    (sel_gnt),
      .gnt_idx_o(sel_idx),
      .valid_o  (sel_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cur_port_q <= '0;
      cur_slot_q <= '0;
      cur_stream_q <= '0;
      pos_q <= '0;
      idx_q <= '0;
      rdv_q <= 1'b0;
      rd_port_q <= '0;
    end else begin
      if (take) begin
        active_q <= 1'b1;
        cur_port_q <= sel_win.port;
        cur_slot_q <= sel_win.slot;
        cur_stream_q <= stream_t'(sel_idx);
        pos_q <= POS_W'(sel_win.offset);
        idx_q <= '0;
      end else if (read_go) begin
        pos_q <= pos_q + 1'b1;
        idx_q <= idx_q + 1'b1;
        if (last_chunk) begin
          active_q <= 1'b0;
        end
      end
      if (read_go) begin
        rdv_q <= 1'b1;
        rd_port_q <= rd_port;
      end else if (gb_in_ready) begin
        rdv_q <= 1'b0;
      end
    end
  end

  // Chunks to rows
  logic gb_valid;
  logic gb_ready;
  row_t gb_row;
  logic unused_gb_empty;

  agt_strm_gearbox #(
      .UNIT_W   (UNIT_BITS),
      .IN_UNITS (CHUNK_UNITS),
      .OUT_UNITS(ROW_UNITS)
  ) u_gearbox (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rdv_q),
      .in_ready_o (gb_in_ready),
      .in_i       (ur_data_i[rd_port_q]),
      .out_valid_o(gb_valid),
      .out_ready_i(gb_ready),
      .out_o      (gb_row),
      .empty_o    (unused_gb_empty)
  );

  // Row pairs waiting for their writes
  logic meta_valid;
  meta_t meta_head;
  logic meta_pop;
  meta_t meta_in;
  logic [2:0] unused_meta_count;
  logic half_q;
  agt_row_t row;

  assign meta_in = '{
          stream: stream_t'(sel_idx),
          job: sel_win.job,
          dst_row: sel_win.dst_row,
          pair: sel_win.pair
      };

  agt_fifo #(
      .T    (meta_t),
      .DEPTH(4)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take),
      .in_ready_o (meta_ready),
      .in_i       (meta_in),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_pop),
      .out_o      (meta_head),
      .count_o    (unused_meta_count)
  );

  assign row = agt_row_t'({meta_head.pair, half_q});
  assign wr_req_valid_o = gb_valid;
  assign gb_ready = wr_req_ready_i;
  assign wr_req_o.job = meta_head.job;
  assign wr_req_o.addr = {BANKS{meta_head.dst_row + row}};
  assign wr_req_o.rot = agt_row_skew(row);
  assign wr_req_o.data = gb_row;
  assign meta_pop = gb_valid && wr_req_ready_i && half_q;

  always_comb begin
    written_o = '0;
    if (meta_pop) begin
      written_o[meta_head.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (gb_valid && wr_req_ready_i) begin
      half_q <= !half_q;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("agt_strm_unpack scratchpad write changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gb_valid |-> meta_valid)
  else $error("agt_strm_unpack row without its pair record");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ur_en_o))
  else $error("agt_strm_unpack read on two ports");
`endif

endmodule
