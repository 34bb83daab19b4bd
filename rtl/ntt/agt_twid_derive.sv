// Per-limb twiddle tables
//
// For each limb job we square the root up to psi^(2^n) on the first lane and
// build the lane table T[m] = Psi^brv(m) on every lane we have. The table is
// made in index order as T[2^r + e] = T[e] * root(r), so an entry can issue as
// soon as its operand entry is back and its root has been squared, and the
// table overlaps the squares. The table is kept once per set entry that
// reads it, so the product lanes need no select. Two slots let the next
// limb's tables build behind the current limb.
module agt_twid_derive
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   job_take_i,
    input  logic                                   job_ctx_i,
    input  logic                                   job_inverse_i,
    input  agt_logn_t                              job_log_n_i,
    input  agt_coef_t                              job_q_i,
    input  agt_coef_t                              job_root_i,
    input  logic       [LANES-1:0]                 lane_free_i,
    output logic                                   active_o,
    output logic       [LANES-1:0]                 issue_o,
    output logic                                   slot_o,
    output twid_side_t [LANES-1:0]                 side_o,
    output agt_coef_t  [LANES-1:0]                 a_o,
    output agt_coef_t  [LANES-1:0]                 b_o,
    input  logic       [LANES-1:0]                 result_valid_i,
    input  logic       [LANES-1:0][           7:0] result_index_i,
    input  agt_coef_t  [LANES-1:0]                 result_i,
    output logic       [      1:0]                 table_ready_o,
    output agt_coef_t  [      1:0][TWID_ROOTS-1:0] roots_o,
    output agt_coef_t  [      1:0][ SET_COEFS-1:0] lane_table_o
);

  localparam int unsigned L = LAPS_MAX;
  localparam int unsigned TABLE = ROW_COEFS / 2;
  localparam int unsigned COUNT_W = $clog2(TABLE + LANES + 1);

  typedef logic [COUNT_W-1:0] count_t;

  agt_logn_t [1:0] log_n_q;
  agt_coef_t [1:0][TWID_ROOTS-1:0] root_q;
  agt_coef_t [1:0][SET_COEFS-1:0] lane_table_q;
  logic [1:0] job_pending_q;
  logic [1:0] table_ready_q;
  logic pre_active_q;
  logic pre_slot_q;
  logic [4:0] pre_step_q;
  logic pre_square_pending_q;
  count_t pre_next_q;
  count_t pre_written_q;
  logic pre_square;
  logic pre_squares_done;
  logic pre_done;
  logic [LANES-1:0] pre_issue;
  logic [LANES-1:0][2:0] pre_round;
  agt_coef_t [LANES-1:0] pre_a;
  agt_coef_t [LANES-1:0] pre_b;
  twid_side_t [LANES-1:0] pre_side;
  logic [LANES-1:0] table_result;
  count_t table_results;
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

  // Squares go first on lane 0, one at a time, because each needs the last
  assign pre_squares_done = (pre_step_q > log_n_q[pre_slot_q]);
  assign pre_square = pre_active_q && !pre_squares_done && !pre_square_pending_q && lane_free_i[0];

  // Table entries take the lanes from the top, in index order
  always_comb begin
    logic chain;
    count_t index;
    count_t operand;
    logic [4:0] root_index;
    chain = pre_active_q;
    for (int unsigned t = 0; t < LANES; t++) begin
      int unsigned lane;
      lane = LANES - 1 - t;
      index = pre_next_q + count_t'(t);
      pre_round[lane] = round_of(index);
      operand = index - (count_t'(1) << pre_round[lane]);
      root_index = log_n_q[pre_slot_q] + 5'd1 - 5'(L) + 5'(pre_round[lane]);
      chain = chain && lane_free_i[lane] && !(lane == 0 && pre_square)
          && (index < count_t'(TABLE)) && (operand < pre_written_q) && (root_index < pre_step_q);
      pre_issue[lane] = chain;
      pre_a[lane] = lane_table_q[pre_slot_q][TABLE-1+32'(bit_reverse(8'(operand), 5'(L-1)))];
      pre_b[lane] = root_q[pre_slot_q][log_n_q[pre_slot_q]+5'd1-5'(L)+5'(pre_round[lane])];
      pre_side[lane] = '{op: TWID_TABLE, index: 8'(index) | 8'h80};
    end
    if (pre_square) begin
      pre_issue[0] = 1'b1;
      pre_a[0] = root_q[pre_slot_q][pre_step_q-1'b1];
      pre_b[0] = root_q[pre_slot_q][pre_step_q-1'b1];
      pre_side[0] = '{op: TWID_TABLE, index: 8'(pre_step_q)};
    end
  end

  always_comb begin
    table_results = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      table_result[l] = result_valid_i[l] && result_index_i[l][7];
      table_results   = table_results + count_t'(table_result[l]);
    end
  end

  assign pre_done = pre_active_q && pre_squares_done && (pre_written_q == count_t'(TABLE))
      && !pre_square_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_active_q <= 1'b0;
      pre_slot_q <= 1'b0;
      pre_step_q <= '0;
      pre_square_pending_q <= 1'b0;
      pre_next_q <= '0;
      pre_written_q <= '0;
      table_ready_q <= '0;
      job_pending_q <= '0;
    end else begin
      if (job_take_i) begin
        job_pending_q[job_ctx_i] <= 1'b1;
        table_ready_q[job_ctx_i] <= 1'b0;
      end
      if (!pre_active_q) begin
        if (job_pending_q[pre_slot_q]) begin
          job_pending_q[pre_slot_q] <= 1'b0;
          pre_active_q <= 1'b1;
          pre_step_q <= 5'd1;
          pre_next_q <= count_t'(1);
          pre_written_q <= count_t'(1);
        end
      end else begin
        if (pre_square) begin
          pre_square_pending_q <= 1'b1;
        end
        if (result_valid_i[0] && !result_index_i[0][7]) begin
          pre_square_pending_q <= 1'b0;
          pre_step_q <= pre_step_q + 1'b1;
        end
        pre_next_q <= pre_next_q + count_t'($countones(pre_issue)) - count_t'(pre_square);
        pre_written_q <= pre_written_q + table_results;
        if (pre_done) begin
          pre_active_q <= 1'b0;
          table_ready_q[pre_slot_q] <= 1'b1;
          pre_slot_q <= !pre_slot_q;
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
    if (result_valid_i[0] && !result_index_i[0][7]) begin
      root_q[pre_slot_q][pre_step_q] <= result_i[0];
    end
  end

  // Lane table entries, written per slot. Writing them from one process with a
  // variable slot index made elaboration tools crawl over the whole table.
  assign table_init = job_inverse_i ? (job_q_i >> 1) + 1'b1 : agt_coef_t'(1);

  for (genvar s = 0; s < 2; s++) begin : g_table_slot
    logic init_here;
    logic result_here;

    assign init_here   = job_take_i && (job_ctx_i == 1'(s));
    assign result_here = pre_active_q && (pre_slot_q == 1'(s));

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < SET_COEFS; i++) begin
        if (init_here && (TWID_ENTRY_TABLE[i] == '0)) begin
          lane_table_q[s][i] <= table_init;
        end
        for (int unsigned l = 0; l < LANES; l++) begin
          if (result_here && table_result[l]
              && (result_index_i[l] == {1'b1, TWID_ENTRY_TABLE[i]})) begin
            lane_table_q[s][i] <= result_i[l];
          end
        end
      end
    end
  end

  assign active_o = pre_active_q;
  assign issue_o = pre_issue;
  assign slot_o = pre_slot_q;
  assign side_o = pre_side;
  assign a_o = pre_a;
  assign b_o = pre_b;
  assign table_ready_o = table_ready_q;
  assign roots_o = root_q;
  assign lane_table_o = lane_table_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take_i |-> !job_pending_q[job_ctx_i])
  else $error("agt_twid_derive job for a slot still pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i[0] && !result_index_i[0][7] |-> pre_square_pending_q)
  else $error("agt_twid_derive square with none outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pre_active_q |-> pre_written_q <= pre_next_q)
  else $error("agt_twid_derive table entry back before it issued");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pre_active_q |-> result_valid_i == '0)
  else $error("agt_twid_derive result while idle");
`endif

endmodule
