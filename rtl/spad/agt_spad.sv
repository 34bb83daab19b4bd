// Banked scratchpad with SECDED, vector ports and partition bounds check
//
// Every access is one word in each of the BANKS banks, each bank with its own
// address, and data lane j belongs to bank (j + rot) mod BANKS. One read and
// one write vector are granted per cycle by round-robin arbiters. A write is
// rotated into bank order in its handshake cycle and written in the next, and a
// read reaches the banks in the cycle after its handshake, so a read and a
// write granted in the same cycle see the old word. Reads are decoded, rotated
// into lane order and returned exactly SPAD_RD_LATENCY cycles after their
// handshake. An access outside its job's partition is dropped and faulted.
module agt_spad
  import agt_pkg::*;
#(
    parameter int unsigned RD_CLIENTS = 2,
    parameter int unsigned WR_CLIENTS = 2,
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t,
    localparam int unsigned RD_IDX_W = (RD_CLIENTS > 1) ? $clog2(RD_CLIENTS) : 1,
    localparam int unsigned WR_IDX_W = (WR_CLIENTS > 1) ? $clog2(WR_CLIENTS) : 1,
    localparam int unsigned ECC_COUNT_W = $clog2(BANKS + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic            [       RD_CLIENTS-1:0] rd_req_valid_i,
    output logic            [       RD_CLIENTS-1:0] rd_req_ready_o,
    input  rd_req_t         [       RD_CLIENTS-1:0] rd_req_i,
    output logic            [       RD_CLIENTS-1:0] rd_rsp_valid_o,
    output rd_rsp_t                                 rd_rsp_o,
    input  logic            [       WR_CLIENTS-1:0] wr_req_valid_i,
    output logic            [       WR_CLIENTS-1:0] wr_req_ready_o,
    input  wr_req_t         [       WR_CLIENTS-1:0] wr_req_i,
    input  agt_part_t       [AGT_CFG.job_slots-1:0] part_i,
    output logic                                    fault_valid_o,
    output agt_spad_fault_t                         fault_o,
    output logic            [AGT_CFG.job_slots-1:0] busy_o,
    output logic            [      ECC_COUNT_W-1:0] ecc_corrected_o,
    output logic            [      ECC_COUNT_W-1:0] ecc_uncorrected_o
);

  localparam int unsigned JOBS = AGT_CFG.job_slots;
  localparam int unsigned JOB_SPAN = 1 << JOB_W;
  localparam int unsigned DEPTH = AGT_CFG.bank_depth;
  localparam int unsigned FAULT_IDX_W = JOB_W + 1;
  localparam int unsigned FAULT_SOURCES = 1 << FAULT_IDX_W;

  // Pending faults are indexed by {job, source}
  typedef enum logic {
    SOURCE_BOUNDS = 1'b0,
    SOURCE_ECC    = 1'b1
  } fault_source_e;

  // Ports accept nothing until the cycle after reset
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  // Partitions for every job index
  agt_part_t [JOB_SPAN-1:0] part;

  for (genvar j = 0; j < JOB_SPAN; j++) begin : g_part
    if (j < JOBS) begin : g_slot
      assign part[j] = part_i[j];
    end else begin : g_empty
      assign part[j] = '0;
    end
  end

  // Read handshake, bounds check

  logic      [RD_CLIENTS-1:0] rd_gnt;
  logic      [  RD_IDX_W-1:0] rd_gnt_idx;
  logic      [RD_CLIENTS-1:0] rd_sel_gnt;
  (* keep *)
  logic      [  RD_IDX_W-1:0] rd_sel_idx;
  logic                       unused_rd_sel_take;
  logic                       rd_take;
  rd_req_t                    rd_req;
  agt_part_t                  rd_part;
  logic      [     BANKS-1:0] rd_bank_ok;

  agt_rr_arb #(
      .N(RD_CLIENTS)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req_valid_i & {RD_CLIENTS{accept_q}}),
      .advance_i(1'b1),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_gnt_idx),
      .valid_o  (rd_take)
  );

  // The request select takes its index from a copy of the arbiter with its own
  // pointer register, so the ready outputs are not driven from the index net
  // that carries the multiplexer's buffer tree. Synthesis cannot merge the
  // copies back, because each pointer's next state depends on itself. The keep
  // leaves each select index as a named net, where the split can be checked.
  agt_rr_arb #(
      .N(RD_CLIENTS)
  ) u_rd_sel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req_valid_i & {RD_CLIENTS{accept_q}}),
      .advance_i(1'b1),
      .gnt_o    (rd_sel_gnt),
      .gnt_idx_o(rd_sel_idx),
      .valid_o  (unused_rd_sel_take)
  );

  assign rd_req_ready_o = rd_gnt;

  // Requests and words are indexed from unpacked copies, which keeps the
  // simulation model small. The hardware is the same multiplexer either way.
  rd_req_t rd_reqs[RD_CLIENTS];

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_reqs
    assign rd_reqs[c] = rd_req_i[c];
  end

  assign rd_req  = rd_reqs[rd_sel_idx];
  assign rd_part = part[rd_req.job];

  // The depth check keeps a bad limit from addressing past the RAM
  for (genvar b = 0; b < BANKS; b++) begin : g_rd_bounds
    assign rd_bank_ok[b] = (rd_req.addr[b] >= rd_part.base) && (rd_req.addr[b] < rd_part.limit)
        && (32'(rd_req.addr[b]) < DEPTH);
  end

  // Read pipeline: banks, decode, rotate

  logic           [RD_CLIENTS-1:0] rd1_client_q;
  logic           [RD_CLIENTS-1:0] rd2_client_q;
  logic           [RD_CLIENTS-1:0] rd3_client_q;
  logic                            rd2_live;
  agt_job_t                        rd1_job_q;
  agt_job_t                        rd2_job_q;
  agt_job_t                        rd3_job_q;
  agt_bank_addr_t                  rd1_addr_q;
  agt_rot_t                        rd1_rot_q;
  agt_rot_t                        rd2_rot_q;
  agt_rot_t                        rd3_rot_q;
  logic           [     BANKS-1:0] rd1_bank_ok_q;
  logic                            rd1_ok;
  logic                            rd2_ok_q;
  logic                            rd3_ok_q;
  logic                            rd1_live;
  logic                            rd3_live;
  logic                            rd_bank_en;
  agt_vec_t                        rd_bank_data;
  logic           [     BANKS-1:0] rd_bank_corrected;
  logic           [     BANKS-1:0] rd_bank_uncorrected;
  logic           [     BANKS-1:0] rd3_corrected;
  logic           [     BANKS-1:0] rd3_uncorrected;
  agt_vec_t                        rd_rotated;
  agt_vec_t                        rd_lanes;
  rd_rsp_t                         rd_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_client_q <= '0;
      rd2_client_q <= '0;
      rd3_client_q <= '0;
    end else begin
      rd1_client_q <= rd_gnt;
      rd2_client_q <= rd1_client_q;
      rd3_client_q <= rd2_client_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd1_job_q     <= rd_req.job;
    rd1_addr_q    <= rd_req.addr;
    rd1_rot_q     <= rd_req.rot;
    rd1_bank_ok_q <= rd_bank_ok;
    rd2_job_q     <= rd1_job_q;
    rd2_rot_q     <= rd1_rot_q;
    rd2_ok_q      <= rd1_ok;
    rd3_job_q     <= rd2_job_q;
    rd3_rot_q     <= rd2_rot_q;
    rd3_ok_q      <= rd2_ok_q;
  end

  assign rd1_live   = |rd1_client_q;
  assign rd2_live   = |rd2_client_q;
  assign rd3_live   = |rd3_client_q;
  // The bank results are registered apart and combined here, which keeps the
  // 64-input AND out of the request cycle
  assign rd1_ok     = &rd1_bank_ok_q;
  assign rd_bank_en = rd1_live && rd1_ok;

  // Lane j takes bank j + rot, wrapping at BANKS. Out-of-bounds reads return zero.
  agt_spad_rotate #(
      .WORDS  (BANKS),
      .WIDTH  (WORD_W),
      .REVERSE(1'b0)
  ) u_rd_rotate (
      .data_i  (rd_bank_data),
      .amount_i(rd3_rot_q),
      .data_o  (rd_rotated)
  );

  assign rd_lanes = rd3_ok_q ? rd_rotated : agt_vec_t'(0);

  assign rd3_corrected = (rd3_live && rd3_ok_q) ? rd_bank_corrected : '0;
  assign rd3_uncorrected = (rd3_live && rd3_ok_q) ? rd_bank_uncorrected : '0;

  always_comb begin
    rd_rsp.data = rd_lanes;
    rd_rsp.err  = !rd3_ok_q || (|rd_bank_uncorrected);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_valid_o <= '0;
    end else begin
      rd_rsp_valid_o <= rd3_client_q;
    end
  end

  // Word counts of a read vector's ECC events, in groups of eight banks and
  // then summed a cycle later, so the counts trail the response by one cycle
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (BANKS + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);

  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] corrected_groups_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] uncorrected_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_groups_q   <= '0;
      uncorrected_groups_q <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        logic [GROUP_COUNT_W-1:0] corrected;
        logic [GROUP_COUNT_W-1:0] uncorrected;
        corrected   = '0;
        uncorrected = '0;
        for (int unsigned b = g * GROUP; b < (g + 1) * GROUP && b < BANKS; b++) begin
          corrected   = corrected + GROUP_COUNT_W'(rd3_corrected[b]);
          uncorrected = uncorrected + GROUP_COUNT_W'(rd3_uncorrected[b]);
        end
        corrected_groups_q[g]   <= corrected;
        uncorrected_groups_q[g] <= uncorrected;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o   <= '0;
      ecc_uncorrected_o <= '0;
    end else begin
      logic [ECC_COUNT_W-1:0] corrected;
      logic [ECC_COUNT_W-1:0] uncorrected;
      corrected   = '0;
      uncorrected = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        corrected   = corrected + ECC_COUNT_W'(corrected_groups_q[g]);
        uncorrected = uncorrected + ECC_COUNT_W'(uncorrected_groups_q[g]);
      end
      ecc_corrected_o   <= corrected;
      ecc_uncorrected_o <= uncorrected;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_rsp_o <= rd_rsp;
  end

  // Write handshake, bounds check, rotation into bank order

  logic      [WR_CLIENTS-1:0] wr_gnt;
  logic      [  WR_IDX_W-1:0] wr_gnt_idx;
  logic      [WR_CLIENTS-1:0] wr_sel_gnt;
  (* keep *)
  logic      [  WR_IDX_W-1:0] wr_sel_idx;
  logic                       unused_wr_sel_take;
  logic                       wr_take;
  wr_req_t                    wr_req;
  agt_part_t                  wr_part;
  logic      [     BANKS-1:0] wr_bank_ok;
  agt_vec_t                   wr_bank_data;

  agt_rr_arb #(
      .N(WR_CLIENTS)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req_valid_i & {WR_CLIENTS{accept_q}}),
      .advance_i(1'b1),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_gnt_idx),
      .valid_o  (wr_take)
  );

  // Select copy, as on the read side
  agt_rr_arb #(
      .N(WR_CLIENTS)
  ) u_wr_sel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req_valid_i & {WR_CLIENTS{accept_q}}),
      .advance_i(1'b1),
      .gnt_o    (wr_sel_gnt),
      .gnt_idx_o(wr_sel_idx),
      .valid_o  (unused_wr_sel_take)
  );

  assign wr_req_ready_o = wr_gnt;

  wr_req_t wr_reqs[WR_CLIENTS];

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_reqs
    assign wr_reqs[c] = wr_req_i[c];
  end

  assign wr_req  = wr_reqs[wr_sel_idx];
  assign wr_part = part[wr_req.job];

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_bounds
    assign wr_bank_ok[b] = (wr_req.addr[b] >= wr_part.base) && (wr_req.addr[b] < wr_part.limit)
        && (32'(wr_req.addr[b]) < DEPTH);
  end

  // Bank b takes lane b - rot, wrapping at BANKS
  agt_spad_rotate #(
      .WORDS  (BANKS),
      .WIDTH  (WORD_W),
      .REVERSE(1'b1)
  ) u_wr_rotate (
      .data_i  (wr_req.data),
      .amount_i(wr_req.rot),
      .data_o  (wr_bank_data)
  );

  logic                       wr1_valid_q;
  agt_job_t                   wr1_job_q;
  agt_bank_addr_t             wr1_addr_q;
  agt_vec_t                   wr1_data_q;
  logic           [BANKS-1:0] wr1_bank_ok_q;
  logic                       wr1_ok;
  logic                       wr_bank_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_valid_q <= 1'b0;
    end else begin
      wr1_valid_q <= wr_take;
    end
  end

  always_ff @(posedge clk_i) begin
    wr1_job_q     <= wr_req.job;
    wr1_addr_q    <= wr_req.addr;
    wr1_data_q    <= wr_bank_data;
    wr1_bank_ok_q <= wr_bank_ok;
  end

  assign wr1_ok     = &wr1_bank_ok_q;
  assign wr_bank_en = wr1_valid_q && wr1_ok;

  // Banks

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    agt_spad_bank #(
        .DEPTH(DEPTH)
    ) u_bank (
        .clk_i           (clk_i),
        .rd_en_i         (rd_bank_en),
        .rd_addr_i       (rd1_addr_q[b]),
        .rd_data_o       (rd_bank_data[b]),
        .rd_corrected_o  (rd_bank_corrected[b]),
        .rd_uncorrected_o(rd_bank_uncorrected[b]),
        .wr_en_i         (wr_bank_en),
        .wr_addr_i       (wr1_addr_q[b]),
        .wr_data_i       (wr1_data_q[b])
    );
  end

  // Faults

  // Each {job, source} pair is held until reported, so faults that arrive
  // together are reported one per cycle and repeats of a pending one merge.
  logic            [FAULT_SOURCES-1:0] fault_pending_q;
  logic            [FAULT_SOURCES-1:0] fault_set;
  logic            [FAULT_SOURCES-1:0] fault_gnt;
  logic            [  FAULT_IDX_W-1:0] fault_idx;
  logic                                fault_any;
  agt_spad_fault_t                     fault;

  always_comb begin
    fault_set = '0;
    if (rd1_live && !rd1_ok) begin
      fault_set[{rd1_job_q, SOURCE_BOUNDS}] = 1'b1;
    end
    if (wr1_valid_q && !wr1_ok) begin
      fault_set[{wr1_job_q, SOURCE_BOUNDS}] = 1'b1;
    end
    if (|rd3_uncorrected) begin
      fault_set[{rd3_job_q, SOURCE_ECC}] = 1'b1;
    end
  end

  agt_rr_arb #(
      .N(FAULT_SOURCES)
  ) u_fault_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fault_pending_q),
      .advance_i(1'b1),
      .gnt_o    (fault_gnt),
      .gnt_idx_o(fault_idx),
      .valid_o  (fault_any)
  );

  always_comb begin
    fault.job   = fault_idx[FAULT_IDX_W-1:1];
    fault.cause = (fault_source_e'(fault_idx[0]) == SOURCE_ECC) ? 8'(CAUSE_ECC) : 8'(CAUSE_BOUNDS);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pending_q <= '0;
      fault_valid_o   <= 1'b0;
      fault_o         <= '0;
    end else begin
      fault_pending_q <= (fault_pending_q & ~fault_gnt) | fault_set;
      fault_valid_o   <= fault_any;
      if (fault_any) begin
        fault_o <= fault;
      end
    end
  end

  // Accesses of a job that can still fault it
  //
  // A job slot is busy from the cycle after an access is granted until its fault,
  // if any, has been reported. The sequencer ends its job only when the slot is
  // not busy, so a double-bit error on the job's last read still faults the job.
  for (genvar j = 0; j < JOBS; j++) begin : g_busy
    logic in_pipe;
    logic in_fault;

    assign in_pipe = (rd1_live && (rd1_job_q == agt_job_t'(j))) ||
        (rd2_live && (rd2_job_q == agt_job_t'(j))) || (rd3_live && (rd3_job_q == agt_job_t'(j))) ||
        (wr1_valid_q && (wr1_job_q == agt_job_t'(j)));
    assign in_fault = (|fault_pending_q[{agt_job_t'(j), 1'b0}+:2]) ||
        (fault_valid_o && (fault_o.job == agt_job_t'(j)));
    assign busy_o[j] = in_pipe || in_fault;
  end

`ifndef SYNTHESIS
  logic [RD_CLIENTS-1:0] rd_handshake;
  logic [WR_CLIENTS-1:0] wr_handshake;

  assign rd_handshake = rd_req_valid_i & rd_req_ready_o;
  assign wr_handshake = wr_req_valid_i & wr_req_ready_o;

  // Grants
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_handshake))
  else $error("agt_spad more than one read grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_handshake))
  else $error("agt_spad more than one write grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_rsp_valid_o))
  else $error("agt_spad read response to more than one client");

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_handshake[c] |-> ##SPAD_RD_LATENCY rd_rsp_valid_o[c])
    else $error("agt_spad read response missing");
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_o[c] |-> $past(
        rd_handshake[c], SPAD_RD_LATENCY
    ))
    else $error("agt_spad read response without request");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_req_valid_i[c] && !rd_req_ready_o[c]
                     |=> rd_req_valid_i[c] && $stable(
        rd_req_i[c]
    ))
    else $error("agt_spad read request changed while stalled");
  end

  // The select copies follow their arbiters
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_sel_gnt == rd_gnt) && (rd_sel_idx == rd_gnt_idx))
  else $error("agt_spad read select copy differs from the grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_sel_gnt == wr_gnt) && (wr_sel_idx == wr_gnt_idx))
  else $error("agt_spad write select copy differs from the grant");

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_req_valid_i[c] && !wr_req_ready_o[c]
                     |=> wr_req_valid_i[c] && $stable(
        wr_req_i[c]
    ))
    else $error("agt_spad write request changed while stalled");
  end

  // Live partitions never overlap
  for (genvar i = 0; i < JOBS; i++) begin : g_part_check
    for (genvar j = i + 1; j < JOBS; j++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (part_i[i].base < part_i[i].limit) && (part_i[j].base < part_i[j].limit)
                       |-> (part_i[i].limit <= part_i[j].base)
                           || (part_i[j].limit <= part_i[i].base))
      else $error("agt_spad partitions %0d and %0d overlap", i, j);
    end
  end

  // Nothing is accepted before the first cycle after reset
  assert property (@(posedge clk_i) !accept_q |-> (rd_req_ready_o == '0) && (wr_req_ready_o == '0))
  else $error("agt_spad request accepted in reset");

  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_take && wr_take);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ecc_corrected_o != '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ecc_uncorrected_o != '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ecc_corrected_o > 1);
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(fault_pending_q) > 1);
`endif

endmodule
