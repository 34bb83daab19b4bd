// Per-limb twiddle tables
//
// For each limb job we square the root up to psi^(2^n) on the first lane and
// build the powers P[j] = Psi^j behind the lane table T[m] = P[brv(m)] on
// every lane we have. The squares of every limb taken run side by side. The
// powers are made in index order as P[2^r + e] = P[e] * root(r), so an entry
// can issue as soon as its operand is back and its root has been squared.
// While the set generator is idle, the last two rounds borrow its product
// lanes. When they are done we copy them into the limb's slot of the table
// RAM, one chunk of set entries per row, so the product lanes read a row and
// need no select. One slot per limb context lets the tables of the next
// limbs build behind the limbs in the ring.
module agt_twid_derive
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned ROW_LANES = 1,
    parameter int unsigned CHUNKS = 1,
    parameter int unsigned BULK_LANES = 1,
    localparam int unsigned CHUNK_ROW_W = $clog2(CHUNKS)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           job_take_i,
    input  limb_ctx_t                                      job_ctx_i,
    input  logic                                           job_inverse_i,
    input  agt_logn_t                                      job_log_n_i,
    input  agt_coef_t                                      job_q_i,
    input  agt_coef_t                                      job_root_i,
    input  logic       [        LANES-1:0]                 lane_free_i,
    output logic                                           active_o,
    output logic       [        LANES-1:0]                 issue_o,
    output limb_ctx_t  [        LANES-1:0]                 slot_o,
    output twid_side_t [        LANES-1:0]                 side_o,
    output agt_coef_t  [        LANES-1:0]                 a_o,
    output agt_coef_t  [        LANES-1:0]                 b_o,
    input  logic       [        LANES-1:0]                 result_valid_i,
    input  logic       [        LANES-1:0][           7:0] result_index_i,
    input  agt_coef_t  [        LANES-1:0]                 result_i,
    input  logic                                           bulk_free_i,
    output logic                                           bulk_issue_o,
    output logic       [   BULK_LANES-1:0]                 bulk_valid_o,
    output limb_ctx_t                                      bulk_slot_o,
    output twid_side_t [   BULK_LANES-1:0]                 bulk_side_o,
    output agt_coef_t  [   BULK_LANES-1:0]                 bulk_a_o,
    output agt_coef_t                                      bulk_b_o,
    input  logic       [   BULK_LANES-1:0]                 bulk_result_valid_i,
    input  logic       [   BULK_LANES-1:0][           7:0] bulk_result_index_i,
    input  agt_coef_t  [   BULK_LANES-1:0]                 bulk_result_i,
    output logic       [LIMB_CONTEXTS-1:0]                 table_ready_o,
    output logic       [LIMB_CONTEXTS-1:0]                 roots_ready_o,
    output agt_coef_t  [LIMB_CONTEXTS-1:0][TWID_ROOTS-1:0] roots_o,
    input  limb_ctx_t                                      row_slot_i,
    input  logic       [  CHUNK_ROW_W-1:0]                 row_chunk_i,
    output agt_coef_t  [    ROW_LANES-1:0]                 row_o
);

  localparam int unsigned L = LAPS_MAX;
  localparam int unsigned TABLE = ROW_COEFS / 2;
  localparam int unsigned COUNT_W = $clog2(TABLE + LANES + 1);
  localparam int unsigned INDEX_W = $clog2(TABLE);
  localparam int unsigned HALF = TABLE / 2;
  localparam int unsigned QUARTER = TABLE / 4;
  localparam int unsigned BULK_STEPS = (HALF + BULK_LANES - 1) / BULK_LANES;

  typedef logic [COUNT_W-1:0] count_t;

  agt_logn_t [LIMB_CONTEXTS-1:0] log_n_q;
  agt_coef_t [LIMB_CONTEXTS-1:0][TWID_ROOTS-1:0] root_q;
  agt_coef_t [LIMB_CONTEXTS-1:0] init_q;
  agt_coef_t [TABLE-1:0] power_q;
  logic [LIMB_CONTEXTS-1:0] job_pending_q;
  logic [LIMB_CONTEXTS-1:0] table_ready_q;
  logic pre_active_q;
  limb_ctx_t pre_slot_q;
  logic copy_active_q;
  logic [CHUNK_ROW_W-1:0] copy_row_q;
  logic copy_last;
  logic [LIMB_CONTEXTS-1:0][4:0] square_step_q;
  logic [LIMB_CONTEXTS-1:0] square_active_q;
  logic [LIMB_CONTEXTS-1:0] square_pending_q;
  logic square_issue;
  limb_ctx_t square_slot;
  logic square_back;
  limb_ctx_t square_back_slot;
  logic [4:0] square_back_step;
  logic square_chain;
  logic square_forward;
  count_t pre_next_q;
  count_t pre_written_q;
  logic pre_done;
  logic [LANES-1:0] pre_issue;
  logic [LANES-1:0][2:0] pre_round;
  agt_coef_t [LANES-1:0] pre_a;
  agt_coef_t [LANES-1:0] pre_b;
  twid_side_t [LANES-1:0] pre_side;
  logic [LANES-1:0] table_result;
  logic [BULK_LANES-1:0] bulk_result;
  count_t table_results;
  logic bulk_issue;
  logic bulk_ready;
  count_t bulk_count;
  agt_coef_t table_init;

  // Round of a table index: the position of its top bit
  function automatic logic [2:0] round_of(input count_t index);
    logic [2:0] round;
    round = '0;
    for (int unsigned b = 1; b < L - 1; b++) begin
      if (index[b]) begin
        round = 3'(b);
      end
    end
    return round;
  endfunction

  // Squares go first on lane 0, one per limb at a time because each needs the
  // last, the limb of the table being built first. A square coming back
  // issues the next one of its limb in the same cycle, so the chain of the
  // first limb, which nothing else hides, takes a lane's nine cycles a step.
  always_comb begin
    square_issue = 1'b0;
    square_slot  = pre_slot_q;
    for (int unsigned i = 0; i < LIMB_CONTEXTS; i++) begin
      limb_ctx_t c;
      c = limb_ctx_t'(32'(pre_slot_q) + i);
      if (!square_issue && square_active_q[c] && !square_pending_q[c]) begin
        square_issue = lane_free_i[0];
        square_slot  = c;
      end
    end
    if (square_forward) begin
      square_issue = 1'b1;
      square_slot  = square_back_slot;
    end
  end

  assign square_back = result_valid_i[0] && !result_index_i[0][7];
  assign square_back_slot = limb_ctx_t'(result_index_i[0][6:5]);
  assign square_back_step = result_index_i[0][4:0];
  assign square_chain = square_back && (square_back_step != log_n_q[square_back_slot]);
  assign square_forward = square_chain && lane_free_i[0];

  // Table entries take the lanes from the top, in index order. The last two
  // rounds are left to the wide steps when the borrowed lanes are free as
  // they begin. Once past their start we carry on here, because a wide step
  // only starts at its own index.
  always_comb begin
    logic chain;
    count_t index_limit;
    count_t index;
    count_t operand;
    logic [4:0] root_index;
    chain = pre_active_q && !bulk_issue;
    index_limit = (bulk_free_i && pre_next_q <= count_t'(QUARTER)) ? count_t'(QUARTER)
        : count_t'(TABLE);
    for (int unsigned t = 0; t < LANES; t++) begin
      int unsigned lane;
      lane = LANES - 1 - t;
      index = pre_next_q + count_t'(t);
      pre_round[lane] = round_of(index);
      operand = index - (count_t'(1) << pre_round[lane]);
      root_index = log_n_q[pre_slot_q] + 5'd1 - 5'(L) + 5'(pre_round[lane]);
      chain = chain && lane_free_i[lane] && !(lane == 0 && square_issue)
          && (index < index_limit) && (operand < pre_written_q)
          && (root_index < square_step_q[pre_slot_q]);
      pre_issue[lane] = chain;
      pre_a[lane] = power_q[INDEX_W'(operand)];
      pre_b[lane] = root_q[pre_slot_q][log_n_q[pre_slot_q]+5'd1-5'(L)+5'(pre_round[lane])];
      pre_side[lane] = '{op: TWID_TABLE, index: 8'(index) | 8'h80};
    end
    if (square_issue) begin
      pre_issue[0] = 1'b1;
      pre_side[0]  = '{op: TWID_TABLE, index: {1'b0, 2'(square_slot), square_step_q[square_slot]}};
      // The operand select leaves out the lane's state, which is late in the
      // small build, where lane 0 is borrowed
      if (square_chain) begin
        pre_a[0] = result_i[0];
        pre_b[0] = result_i[0];
        pre_side[0].index[4:0] = square_back_step + 1'b1;
      end else begin
        pre_a[0] = root_q[square_slot][square_step_q[square_slot]-1'b1];
        pre_b[0] = root_q[square_slot][square_step_q[square_slot]-1'b1];
      end
    end
  end

  // The last two rounds take the borrowed lanes in a few wide steps whenever
  // the set generator leaves them idle, which it does while the first limb's
  // table is built. Each step starts at a fixed index, so a lane's operand is
  // one of a few entries.
  assign bulk_ready = bulk_free_i && pre_active_q;

  always_comb begin
    bulk_issue   = 1'b0;
    bulk_count   = '0;
    bulk_valid_o = '0;
    bulk_side_o  = '0;
    bulk_a_o     = '0;
    bulk_b_o     = '0;
    for (int unsigned r = L - 3; r < L - 1; r++) begin
      logic [4:0] root_index;
      root_index = log_n_q[pre_slot_q] + 5'd1 - 5'(L) + 5'(r);
      for (int unsigned c = 0; c < BULK_STEPS; c++) begin
        int unsigned first;
        int unsigned last;
        first = (1 << r) + c * BULK_LANES;
        last  = (first + BULK_LANES < (2 << r)) ? first + BULK_LANES : (2 << r);
        if (first < (2 << r) && pre_next_q == count_t'(first)
            && pre_written_q >= count_t'(last - (1 << r))
            && root_index < square_step_q[pre_slot_q]) begin
          bulk_issue = bulk_ready;
          bulk_count = count_t'(last - first);
          bulk_b_o   = root_q[pre_slot_q][root_index];
          for (int unsigned l = 0; l < BULK_LANES; l++) begin
            if (first + l < last) begin
              bulk_valid_o[l] = bulk_ready;
              bulk_side_o[l]  = '{op: TWID_TABLE, index: 8'(first + l) | 8'h80};
              bulk_a_o[l]     = power_q[c*BULK_LANES+l];
            end
          end
        end
      end
    end
  end

  assign bulk_issue_o = bulk_issue;
  assign bulk_slot_o  = pre_slot_q;

  always_comb begin
    table_results = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      table_result[l] = result_valid_i[l] && result_index_i[l][7];
      table_results   = table_results + count_t'(table_result[l]);
    end
    for (int unsigned l = 0; l < BULK_LANES; l++) begin
      bulk_result[l] = bulk_result_valid_i[l] && bulk_result_index_i[l][7];
      table_results  = table_results + count_t'(bulk_result[l]);
    end
  end

  assign pre_done = pre_active_q && !square_active_q[pre_slot_q]
      && (pre_written_q == count_t'(TABLE));

  assign copy_last = (copy_row_q == CHUNK_ROW_W'(CHUNKS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_active_q <= 1'b0;
      pre_slot_q <= '0;
      copy_active_q <= 1'b0;
      copy_row_q <= '0;
      square_step_q <= '0;
      square_active_q <= '0;
      square_pending_q <= '0;
      pre_next_q <= '0;
      pre_written_q <= '0;
      table_ready_q <= '0;
      job_pending_q <= '0;
    end else begin
      if (job_take_i) begin
        job_pending_q[job_ctx_i]   <= 1'b1;
        table_ready_q[job_ctx_i]   <= 1'b0;
        square_active_q[job_ctx_i] <= 1'b1;
        square_step_q[job_ctx_i]   <= 5'd1;
      end
      if (square_back) begin
        square_pending_q[square_back_slot] <= 1'b0;
        square_step_q[square_back_slot] <= square_back_step + 1'b1;
        if (square_back_step == log_n_q[square_back_slot]) begin
          square_active_q[square_back_slot] <= 1'b0;
        end
      end
      // A forwarded square keeps its limb pending
      if (square_issue) begin
        square_pending_q[square_slot] <= 1'b1;
      end
      if (copy_active_q) begin
        copy_row_q <= copy_last ? '0 : copy_row_q + 1'b1;
        if (copy_last) begin
          copy_active_q <= 1'b0;
          table_ready_q[pre_slot_q] <= 1'b1;
          pre_slot_q <= ctx_next(pre_slot_q);
        end
      end else if (!pre_active_q) begin
        if (job_pending_q[pre_slot_q]) begin
          job_pending_q[pre_slot_q] <= 1'b0;
          pre_active_q <= 1'b1;
          pre_next_q <= count_t'(1);
          pre_written_q <= count_t'(1);
        end
      end else begin
        pre_next_q <= pre_next_q + count_t'($countones(
            pre_issue
        )) - count_t'(square_issue) + (bulk_issue ? bulk_count : '0);
        pre_written_q <= pre_written_q + table_results;
        if (pre_done) begin
          pre_active_q  <= 1'b0;
          copy_active_q <= 1'b1;
        end
      end
    end
  end

  // Root squares
  always_ff @(posedge clk_i) begin
    if (job_take_i) begin
      log_n_q[job_ctx_i]   <= job_log_n_i;
      root_q[job_ctx_i][0] <= job_root_i;
    end
    if (square_back) begin
      root_q[square_back_slot][square_back_step] <= result_i[0];
    end
  end

  // Powers of the limb being derived
  assign table_init = job_inverse_i ? (job_q_i >> 1) + 1'b1 : agt_coef_t'(1);

  always_ff @(posedge clk_i) begin
    if (job_take_i) begin
      init_q[job_ctx_i] <= table_init;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!pre_active_q && !copy_active_q && job_pending_q[pre_slot_q]) begin
      power_q[0] <= init_q[pre_slot_q];
    end
    for (int unsigned i = 1; i < TABLE; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (table_result[l] && (result_index_i[l][INDEX_W-1:0] == INDEX_W'(i))) begin
          power_q[i] <= result_i[l];
        end
      end
    end
    for (int unsigned r = L - 3; r < L - 1; r++) begin
      for (int unsigned c = 0; c < BULK_STEPS; c++) begin
        for (int unsigned l = 0; l < BULK_LANES; l++) begin
          if (c * BULK_LANES + l < (1 << r) && bulk_result[l]
              && (bulk_result_index_i[l][INDEX_W-1:0] == INDEX_W'((1 << r) + c * BULK_LANES + l)))
          begin
            power_q[(1<<r)+c*BULK_LANES+l] <= bulk_result_i[l];
          end
        end
      end
    end
  end

  // Table RAM, one row per chunk of set entries
  agt_coef_t [ROW_LANES-1:0] copy_data;

  always_comb begin
    copy_data = '0;
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      if (copy_row_q == CHUNK_ROW_W'(c)) begin
        for (int unsigned l = 0; l < ROW_LANES; l++) begin
          if (c * ROW_LANES + l < SET_COEFS) begin
            copy_data[l] = power_q[TWID_ENTRY_TABLE[c*ROW_LANES+l]];
          end
        end
      end
    end
  end

  agt_ram_1r1w #(
      .WIDTH(ROW_LANES * COEF_W),
      .DEPTH(LIMB_CONTEXTS << CHUNK_ROW_W)
  ) u_table (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i({row_slot_i, row_chunk_i}),
      .rd_data_o(row_o),
      .wr_en_i  (copy_active_q),
      .wr_addr_i({pre_slot_q, copy_row_q}),
      .wr_data_i(copy_data)
  );

  assign active_o = pre_active_q || (square_active_q != '0);
  assign issue_o  = pre_issue;
  // A square can be of another limb than the table, and takes its modulus
  always_comb begin
    slot_o = {LANES{pre_slot_q}};
    if (square_issue) begin
      slot_o[0] = square_slot;
    end
  end
  assign side_o = pre_side;
  assign a_o = pre_a;
  assign b_o = pre_b;
  // A slot's table is ready once the copy has written its first row. The set
  // generator reads at most one row a cycle from row 0 up, a cycle after the
  // address, so it stays behind the copy.
  always_comb begin
    table_ready_o = table_ready_q;
    if (copy_active_q && (copy_row_q != '0)) begin
      table_ready_o[pre_slot_q] = 1'b1;
    end
  end
  assign roots_ready_o = ~square_active_q;
  assign roots_o = root_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take_i |-> !job_pending_q[job_ctx_i])
  else $error("agt_twid_derive job for a slot still pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   square_back |-> square_pending_q[square_back_slot]
                                   && square_back_step == square_step_q[square_back_slot])
  else $error("agt_twid_derive square with none outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_done |-> !square_pending_q[pre_slot_q])
  else $error("agt_twid_derive table done with a square outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_active_q |-> pre_written_q <= pre_next_q)
  else $error("agt_twid_derive table entry back before it issued");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pre_active_q |-> table_result == '0 && bulk_result == '0)
  else $error("agt_twid_derive table entry while idle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_active_q |-> pre_next_q <= count_t'(TABLE))
  else $error("agt_twid_derive table index past the table");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bulk_issue |-> $countones(
      pre_issue
  ) == 32'(square_issue))
  else $error("agt_twid_derive table lanes issue beside a wide step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pre_active_q && copy_active_q))
  else $error("agt_twid_derive copy during a derivation");
`endif

endmodule
