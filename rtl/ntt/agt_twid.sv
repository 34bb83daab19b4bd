// Twiddle sets for the butterfly ring
//
// Lap k of a block with high index x uses the factor f(k) = a_k^(2x+1), a_k a
// power of the task's root, times the lane table T[m] = Psi^brv(m) for the low
// index m below 2^k, Psi being the root of order W. Per limb we derive the
// squares of the root and the lane table (scaled by 1/2 for the inverse) into
// one of two table slots, then every block gets a set of its 2^P - 1 products
// f(k) * T[m] from the product lanes, a chunk per cycle. A seed lane keeps the
// factors of four consecutive x ahead and steps each by a_k^8.
module agt_twid
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  twid_job_t job_i,
    output logic      set_valid_o,
    input  logic      set_ready_i,
    output set_t      set_o
);

  localparam int unsigned LANES = AGT_CFG.twid_lanes;
  localparam int unsigned L = LAPS_MAX;
  localparam int unsigned PRODUCT_LANES = (SET_COEFS + L - 1) / L;
  localparam int unsigned CHUNKS = (SET_COEFS + PRODUCT_LANES - 1) / PRODUCT_LANES;
  localparam int unsigned SEED_LANE = PRODUCT_LANES;
  localparam bit PRE_OWN_LANE = (LANES > PRODUCT_LANES + 1);
  localparam int unsigned PRE_LANE = PRE_OWN_LANE ? LANES - 1 : PRODUCT_LANES - 1;
  localparam int unsigned ROOTS = AGT_CFG.log_n_max + 1;
  localparam int unsigned TABLE = ROW_COEFS / 2;
  localparam int unsigned SET_DEPTH = (BANKS > 16) ? 4 : 12;
  localparam int unsigned MUL_LATENCY = 8;
  localparam int unsigned PARITIES = 4;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS + 1);

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_SET   = 2'd1,
    OP_SEED  = 2'd2,
    OP_TABLE = 2'd3
  } op_e;

  typedef struct packed {
    op_e op;
    logic [7:0] index;
  } side_t;

  // Lap and table index of every set entry
  function automatic int unsigned entry_lap(input int unsigned entry);
    int unsigned lap;
    lap = 0;
    for (int unsigned k = 0; k < L; k++) begin
      if (entry + 1 >= (1 << k)) begin
        lap = k;
      end
    end
    return lap;
  endfunction

  function automatic int unsigned entry_table(input int unsigned entry);
    int unsigned lap;
    int unsigned low;
    int unsigned reversed;
    lap = entry_lap(entry);
    low = entry + 1 - (1 << lap);
    reversed = 0;
    for (int unsigned i = 0; i + 1 < L; i++) begin
      reversed |= ((low >> i) & 1) << (L - 2 - i);
    end
    return reversed;
  endfunction

  typedef logic [SET_COEFS-1:0][2:0] entry_laps_t;
  typedef logic [SET_COEFS-1:0][6:0] entry_tables_t;

  function automatic entry_laps_t entry_laps();
    entry_laps_t laps;
    for (int unsigned i = 0; i < SET_COEFS; i++) begin
      laps[i] = 3'(entry_lap(i));
    end
    return laps;
  endfunction

  function automatic entry_tables_t entry_tables();
    entry_tables_t tables;
    for (int unsigned i = 0; i < SET_COEFS; i++) begin
      tables[i] = 7'(entry_table(i));
    end
    return tables;
  endfunction

  localparam entry_laps_t ENTRY_LAP = entry_laps();
  localparam entry_tables_t ENTRY_TABLE = entry_tables();

  // ---------------------------------------------------------------------------
  // Limb table slots

  typedef struct packed {
    logic inverse;
    agt_logn_t log_n;
    agt_coef_t q;
    agt_mu_t mu;
    logic [QBITS_W-1:0] qbits;
  } limb_t;

  limb_t [1:0] limb_q;
  agt_coef_t [1:0][ROOTS-1:0] root_q;
  agt_coef_t [1:0][SET_COEFS-1:0] lane_table_q;
  logic [1:0] job_pending_q;
  logic [1:0] table_ready_q;
  logic [1:0] slot_busy_q;
  logic job_take;

  assign job_ready_o = !slot_busy_q[job_i.ctx];
  assign job_take = job_valid_i && job_ready_o;

  // ---------------------------------------------------------------------------
  // Lane pool

  logic [LANES-1:0] lane_valid;
  side_t [LANES-1:0] lane_side;
  logic [LANES-1:0] lane_slot;
  agt_coef_t [LANES-1:0] lane_a;
  agt_coef_t [LANES-1:0] lane_b;
  logic [LANES-1:0] lane_out_valid;
  side_t [LANES-1:0] lane_out_side;
  agt_coef_t [LANES-1:0] lane_out;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    agt_mulred #(
        .LANES (1),
        .side_t(side_t)
    ) u_mulred (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid[l]),
        .side_i (lane_side[l]),
        .q_i    (limb_q[lane_slot[l]].q),
        .mu_i   (limb_q[lane_slot[l]].mu),
        .qbits_i(limb_q[lane_slot[l]].qbits),
        .a_i    (lane_a[l]),
        .b_i    (lane_b[l]),
        .valid_o(lane_out_valid[l]),
        .side_o (lane_out_side[l]),
        .r_o    (lane_out[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Per-limb derivation: squares of the root, then the lane table by doubling

  typedef enum logic [1:0] {
    PRE_IDLE  = 2'd0,
    PRE_ROOTS = 2'd1,
    PRE_TABLE = 2'd2
  } pre_state_e;

  pre_state_e pre_state_q;
  logic pre_slot_q;
  logic [4:0] pre_step_q;
  logic [2:0] pre_round_q;
  logic [6:0] pre_entry_q;
  logic [7:0] pre_outstanding_q;
  logic pre_lane_free;
  logic pre_issue;
  logic pre_round_done;
  logic [6:0] pre_round_size;
  agt_coef_t pre_a;
  agt_coef_t pre_b;
  side_t pre_side;
  agt_coef_t table_init;

  assign pre_round_size = 7'd1 << pre_round_q;

  always_comb begin
    pre_issue = 1'b0;
    pre_a = root_q[pre_slot_q][pre_step_q-1'b1];
    pre_b = root_q[pre_slot_q][pre_step_q-1'b1];
    pre_side = '{op: OP_TABLE, index: '0};
    case (pre_state_q)
      PRE_ROOTS: begin
        pre_issue = pre_lane_free && (pre_outstanding_q == '0);
        pre_side.index = 8'(pre_step_q);
        pre_side.op = OP_TABLE;
      end
      PRE_TABLE: begin
        pre_issue = pre_lane_free && (pre_entry_q < pre_round_size);
        pre_a = lane_table_q[pre_slot_q][TABLE-1+32'(bit_reverse(8'(pre_entry_q), 5'(L-1)))];
        pre_b = root_q[pre_slot_q][limb_q[pre_slot_q].log_n+5'd1-5'(L)+5'(pre_round_q)];
        pre_side.index = 8'(pre_entry_q + pre_round_size) | 8'h80;
      end
      default: ;
    endcase
  end

  assign pre_round_done = (pre_state_q == PRE_TABLE) && (pre_entry_q == pre_round_size)
      && (pre_outstanding_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_state_q <= PRE_IDLE;
      pre_slot_q <= 1'b0;
      pre_step_q <= '0;
      pre_round_q <= '0;
      pre_entry_q <= '0;
      pre_outstanding_q <= '0;
      table_ready_q <= '0;
      job_pending_q <= '0;
    end else begin
      if (job_take) begin
        job_pending_q[job_i.ctx] <= 1'b1;
        table_ready_q[job_i.ctx] <= 1'b0;
      end
      pre_outstanding_q <= pre_outstanding_q + 8'(pre_issue)
          - 8'(lane_out_valid[PRE_LANE] && lane_out_side[PRE_LANE].op == OP_TABLE);
      case (pre_state_q)
        PRE_IDLE: begin
          if (job_pending_q[pre_slot_q]) begin
            job_pending_q[pre_slot_q] <= 1'b0;
            pre_state_q <= PRE_ROOTS;
            pre_step_q <= 5'd1;
          end
        end
        PRE_ROOTS: begin
          if (lane_out_valid[PRE_LANE] && lane_out_side[PRE_LANE].op == OP_TABLE) begin
            if (pre_step_q == limb_q[pre_slot_q].log_n) begin
              pre_state_q <= PRE_TABLE;
              pre_round_q <= '0;
              pre_entry_q <= '0;
            end else begin
              pre_step_q <= pre_step_q + 1'b1;
            end
          end
        end
        PRE_TABLE: begin
          if (pre_issue) begin
            pre_entry_q <= pre_entry_q + 1'b1;
          end
          if (pre_round_done) begin
            pre_entry_q <= '0;
            if (pre_round_q == 3'(L - 2)) begin
              pre_state_q <= PRE_IDLE;
              table_ready_q[pre_slot_q] <= 1'b1;
              pre_slot_q <= !pre_slot_q;
            end else begin
              pre_round_q <= pre_round_q + 1'b1;
            end
          end
        end
        default: pre_state_q <= PRE_IDLE;
      endcase
    end
  end

  // Root squares and lane table entries
  assign table_init = job_i.inverse ? (job_i.q >> 1) + 1'b1 : agt_coef_t'(1);

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      limb_q[job_i.ctx].inverse <= job_i.inverse;
      limb_q[job_i.ctx].log_n <= job_i.log_n;
      limb_q[job_i.ctx].q <= job_i.q;
      limb_q[job_i.ctx].mu <= job_i.mu;
      limb_q[job_i.ctx].qbits <= job_i.qbits;
      root_q[job_i.ctx][0] <= job_i.root;
    end
    if (pre_state_q == PRE_ROOTS && lane_out_valid[PRE_LANE]
        && lane_out_side[PRE_LANE].op == OP_TABLE) begin
      root_q[pre_slot_q][pre_step_q] <= lane_out[PRE_LANE];
    end
  end

  // Lane table entries, written per slot. Writing them from one process with a
  // variable slot index made elaboration tools crawl over the whole table.
  logic table_result;

  assign table_result = (pre_state_q == PRE_TABLE) && lane_out_valid[PRE_LANE]
      && (lane_out_side[PRE_LANE].op == OP_TABLE);

  for (genvar s = 0; s < 2; s++) begin : g_table_slot
    logic init_here;
    logic result_here;

    assign init_here   = job_take && (job_i.ctx == 1'(s));
    assign result_here = table_result && (pre_slot_q == 1'(s));

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < SET_COEFS; i++) begin
        if (init_here && (ENTRY_TABLE[i] == '0)) begin
          lane_table_q[s][i] <= table_init;
        end
        if (result_here && (lane_out_side[PRE_LANE].index == {1'b1, ENTRY_TABLE[i]})) begin
          lane_table_q[s][i] <= lane_out[PRE_LANE];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Set generator

  typedef enum logic [1:0] {
    GEN_IDLE  = 2'd0,
    GEN_START = 2'd1,
    GEN_RUN   = 2'd2
  } gen_state_e;

  gen_state_e gen_state_q;
  logic gen_slot_q;
  logic [PASS_IDX_W-1:0] gen_pass_q;
  logic [7:0] gen_x_q;
  logic [7:0] gen_block_q;
  logic [CHUNK_W-1:0] gen_chunk_q;
  pass_t gen_info;
  logic [LAP_W-1:0] gen_laps;
  logic [4:0] gen_high_bits;
  logic [7:0] gen_x_last;
  logic [7:0] gen_block_last;
  logic [CHUNK_W-1:0] gen_chunk_last;
  logic [8:0] gen_entries;
  logic gen_issue;
  logic gen_block_end;
  logic gen_x_end;
  logic gen_pass_end;
  logic [$clog2(SET_DEPTH+1)-1:0] set_count;
  logic [$clog2(SET_DEPTH+1)-1:0] sets_in_flight_q;
  logic set_push;
  logic set_in_ready;
  logic seed_idle;
  logic [PARITIES-1:0] seed_ready;
  logic seed_start;
  logic [1:0] gen_parity;

  assign gen_info = pass_info(limb_q[gen_slot_q].log_n, limb_q[gen_slot_q].inverse, gen_pass_q);
  assign gen_laps = gen_info.laps;
  assign gen_high_bits = gen_info.high_bits;
  assign gen_x_last = 8'((9'd1 << gen_high_bits) - 9'd1);
  assign gen_block_last = 8'((9'd1 << (limb_q[gen_slot_q].log_n - 5'(LOG_ROW_COEFS) - gen_high_bits)) - 9'd1);
  assign gen_entries = 9'((10'd1 << gen_laps) - 10'd1);
  assign gen_chunk_last = CHUNK_W'((32'(gen_entries) + PRODUCT_LANES - 1) / PRODUCT_LANES - 1);
  assign gen_parity = gen_x_q[1:0];

  // A block starts only with its factors ready and room for its set
  assign gen_issue = (gen_state_q == GEN_RUN) && ((gen_chunk_q != '0)
      || (seed_ready[gen_parity] && (32'(set_count) + 32'(sets_in_flight_q) < SET_DEPTH)));
  assign gen_block_end = gen_issue && (gen_chunk_q == gen_chunk_last);
  assign gen_x_end = gen_block_end && (gen_block_q == gen_block_last);
  assign gen_pass_end = gen_x_end && (gen_x_q == gen_x_last);
  assign seed_start = (gen_state_q == GEN_START) && seed_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q <= GEN_IDLE;
      gen_slot_q <= 1'b0;
      gen_pass_q <= '0;
      gen_x_q <= '0;
      gen_block_q <= '0;
      gen_chunk_q <= '0;
      slot_busy_q <= '0;
    end else begin
      if (job_take) begin
        slot_busy_q[job_i.ctx] <= 1'b1;
      end
      case (gen_state_q)
        GEN_IDLE: begin
          if (table_ready_q[gen_slot_q] && slot_busy_q[gen_slot_q]) begin
            gen_state_q <= GEN_START;
            gen_pass_q  <= '0;
          end
        end
        GEN_START: begin
          if (seed_start) begin
            gen_state_q <= GEN_RUN;
            gen_x_q <= '0;
            gen_block_q <= '0;
            gen_chunk_q <= '0;
          end
        end
        GEN_RUN: begin
          if (gen_issue) begin
            gen_chunk_q <= gen_block_end ? '0 : gen_chunk_q + 1'b1;
          end
          if (gen_block_end) begin
            gen_block_q <= (gen_block_q == gen_block_last) ? 8'd0 : gen_block_q + 1'b1;
          end
          if (gen_x_end) begin
            gen_x_q <= gen_x_q + 1'b1;
          end
          if (gen_pass_end) begin
            if (gen_pass_q == pass_count(limb_q[gen_slot_q].log_n) - 1'b1) begin
              gen_state_q <= GEN_IDLE;
              slot_busy_q[gen_slot_q] <= 1'b0;
              gen_slot_q <= !gen_slot_q;
            end else begin
              gen_state_q <= GEN_START;
              gen_pass_q  <= gen_pass_q + 1'b1;
            end
          end
        end
        default: gen_state_q <= GEN_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Seed lane: per-block factors of four consecutive x

  typedef enum logic [1:0] {
    SEED_IDLE = 2'd0,
    SEED_LOAD = 2'd1,
    SEED_INIT = 2'd2,
    SEED_STEP = 2'd3
  } seed_state_e;

  seed_state_e seed_state_q;
  logic [1:0] seed_phase_q;
  logic [2:0] seed_k_q;
  logic [1:0] seed_parity_q;
  logic [PARITIES-1:0] seed_step_pending_q;
  logic [PARITIES-1:0][3:0] seed_outstanding_q;
  logic [PARITIES-1:0] seed_busy;
  agt_coef_t [PARITIES-1:0][L-1:0] factor_q;
  agt_coef_t [L-1:0] step_q;
  agt_coef_t [L-1:0] base_q;
  logic seed_issue;
  logic seed_last_k;
  logic seed_multi;
  logic [5:0] seed_n_minus_h;
  agt_coef_t seed_a;
  agt_coef_t seed_b;
  logic [1:0] seed_target;

  function automatic agt_coef_t root_power(input logic slot, input logic [5:0] index,
                                           input agt_logn_t log_n);
    if (index > 6'(log_n)) begin
      return agt_coef_t'(1);
    end
    return root_q[slot][index[4:0]];
  endfunction

  assign seed_multi = (gen_high_bits != '0);
  assign seed_n_minus_h = 6'(limb_q[gen_slot_q].log_n) - 6'(gen_high_bits);
  assign seed_last_k = (seed_k_q == 3'(gen_laps - 1'b1));
  assign seed_idle = (seed_state_q == SEED_IDLE) && (seed_step_pending_q == '0);

  // Steps are served in x order, which is cyclic over the parities
  logic [1:0] seed_next;
  logic seed_others_pending;

  always_comb begin
    seed_next = seed_parity_q;
    seed_others_pending = 1'b0;
    for (int unsigned i = PARITIES; i >= 1; i--) begin
      if (seed_step_pending_q[2'(seed_parity_q+2'(i))] && 2'(i) != 2'd0) begin
        seed_next = 2'(seed_parity_q + 2'(i));
        seed_others_pending = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < PARITIES; s++) begin
      seed_busy[s] = (seed_outstanding_q[s] != '0) || seed_step_pending_q[s]
          || (seed_state_q == SEED_STEP && seed_parity_q == 2'(s))
          || (seed_state_q != SEED_IDLE && seed_state_q != SEED_STEP && s != 0)
          || (seed_state_q == SEED_LOAD);
      seed_ready[s] = !seed_busy[s] && (gen_state_q == GEN_RUN);
    end
  end

  // Operands: a^3 = a * a^2, a^5 = a * a^4, a^7 = a^3 * a^4, next = f * a^8
  always_comb begin
    seed_issue = 1'b0;
    seed_a = base_q[seed_k_q];
    seed_b = root_power(gen_slot_q, seed_n_minus_h - 6'(seed_k_q), limb_q[gen_slot_q].log_n);
    seed_target = 2'd1;
    case (seed_state_q)
      SEED_INIT: begin
        seed_issue  = 1'b1;
        seed_target = seed_phase_q;
        if (seed_phase_q != 2'd1) begin
          seed_b = root_power(gen_slot_q, seed_n_minus_h + 6'd1 - 6'(seed_k_q),
                              limb_q[gen_slot_q].log_n);
        end
        if (seed_phase_q == 2'd3) begin
          seed_a = factor_q[1][seed_k_q];
        end
      end
      SEED_STEP: begin
        seed_issue = 1'b1;
        seed_target = seed_parity_q;
        seed_a = factor_q[seed_parity_q][seed_k_q];
        seed_b = step_q[seed_k_q];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_state_q <= SEED_IDLE;
      seed_phase_q <= '0;
      seed_k_q <= '0;
      seed_parity_q <= '0;
      seed_step_pending_q <= '0;
      seed_outstanding_q <= '0;
    end else begin
      for (int unsigned s = 0; s < PARITIES; s++) begin
        seed_outstanding_q[s] <= seed_outstanding_q[s]
            + 4'(seed_issue && seed_target == 2'(s))
            - 4'(lane_out_valid[SEED_LANE] && lane_out_side[SEED_LANE].index[1:0] == 2'(s));
      end
      // A finished x steps its parity when x + 4 is still in the pass
      if (gen_x_end && (9'(gen_x_q) + 9'd4 <= 9'(gen_x_last))) begin
        seed_step_pending_q[gen_parity] <= 1'b1;
      end
      case (seed_state_q)
        SEED_IDLE: begin
          if (seed_start) begin
            seed_state_q <= SEED_LOAD;
            seed_k_q <= '0;
          end else if (seed_step_pending_q != '0) begin
            seed_state_q  <= SEED_STEP;
            seed_k_q      <= '0;
            seed_parity_q <= seed_next;
          end
        end
        SEED_LOAD: begin
          seed_k_q <= seed_last_k ? '0 : seed_k_q + 1'b1;
          if (seed_last_k) begin
            seed_state_q <= seed_multi ? SEED_INIT : SEED_IDLE;
            seed_phase_q <= 2'd1;
          end
        end
        SEED_INIT: begin
          seed_k_q <= seed_last_k ? '0 : seed_k_q + 1'b1;
          if (seed_last_k) begin
            seed_phase_q <= seed_phase_q + 1'b1;
            if (seed_phase_q == 2'd3) begin
              seed_state_q <= SEED_IDLE;
            end
          end
        end
        SEED_STEP: begin
          seed_k_q <= seed_last_k ? '0 : seed_k_q + 1'b1;
          if (seed_last_k) begin
            seed_step_pending_q[seed_parity_q] <= 1'b0;
            if (seed_others_pending) begin
              seed_parity_q <= seed_next;
            end else begin
              seed_state_q <= SEED_IDLE;
            end
          end
        end
        default: seed_state_q <= SEED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_state_q == SEED_LOAD) begin
      base_q[seed_k_q] <= root_power(
          gen_slot_q, seed_n_minus_h - 6'd1 - 6'(seed_k_q), limb_q[gen_slot_q].log_n
      );
      factor_q[0][seed_k_q] <= root_power(
          gen_slot_q, seed_n_minus_h - 6'd1 - 6'(seed_k_q), limb_q[gen_slot_q].log_n
      );
      step_q[seed_k_q] <= root_power(
          gen_slot_q, seed_n_minus_h + 6'd2 - 6'(seed_k_q), limb_q[gen_slot_q].log_n
      );
    end
    if (lane_out_valid[SEED_LANE]) begin
      factor_q[lane_out_side[SEED_LANE].index[1:0]][lane_out_side[SEED_LANE].index[4:2]] <=
          lane_out[SEED_LANE];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane operands

  always_comb begin
    lane_valid = '0;
    lane_side = '0;
    lane_slot = {LANES{gen_slot_q}};
    lane_a = '0;
    lane_b = '0;

    for (int unsigned l = 0; l < PRODUCT_LANES; l++) begin
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        if (gen_chunk_q == CHUNK_W'(c) && c * PRODUCT_LANES + l < SET_COEFS) begin
          lane_a[l] = factor_q[gen_parity][ENTRY_LAP[c*PRODUCT_LANES+l]];
          lane_b[l] = lane_table_q[gen_slot_q][c*PRODUCT_LANES+l];
          lane_valid[l] = gen_issue && (9'(c * PRODUCT_LANES + l) < gen_entries);
        end
      end
      lane_side[l] = '{op: OP_SET, index: '0};
    end

    lane_valid[SEED_LANE] = seed_issue;
    lane_side[SEED_LANE] = '{op: OP_SEED, index: {3'd0, seed_k_q, seed_target}};
    lane_a[SEED_LANE] = seed_a;
    lane_b[SEED_LANE] = seed_b;

    // The derivation borrows the top product lane when the set leaves it idle
    if (pre_state_q != PRE_IDLE && !lane_valid[PRE_LANE]) begin
      lane_valid[PRE_LANE] = pre_issue;
      lane_side[PRE_LANE] = pre_side;
      lane_slot[PRE_LANE] = pre_slot_q;
      lane_a[PRE_LANE] = pre_a;
      lane_b[PRE_LANE] = pre_b;
    end
  end

  assign pre_lane_free = PRE_OWN_LANE || !(gen_issue
      && (9'((32'(gen_chunk_q) * PRODUCT_LANES) + PRODUCT_LANES - 1) < gen_entries));

  // ---------------------------------------------------------------------------
  // Set assembly and queue

  logic [MUL_LATENCY-1:0] chunk_valid_q;
  logic [MUL_LATENCY-1:0][CHUNK_W-1:0] chunk_index_q;
  logic [MUL_LATENCY-1:0] chunk_last_q;
  set_t set_stage_q;
  logic set_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= '0;
      chunk_last_q <= '0;
      set_complete_q <= 1'b0;
      sets_in_flight_q <= '0;
    end else begin
      chunk_valid_q <= {chunk_valid_q[MUL_LATENCY-2:0], gen_issue};
      chunk_last_q <= {chunk_last_q[MUL_LATENCY-2:0], gen_block_end};
      set_complete_q <= chunk_valid_q[MUL_LATENCY-1] && chunk_last_q[MUL_LATENCY-1];
      sets_in_flight_q <= sets_in_flight_q + $bits(
          sets_in_flight_q
      )'(gen_block_end) - $bits(
          sets_in_flight_q
      )'(set_push);
    end
  end

  always_ff @(posedge clk_i) begin
    chunk_index_q <= {chunk_index_q[MUL_LATENCY-2:0], gen_chunk_q};
    if (chunk_valid_q[MUL_LATENCY-1]) begin
      for (int unsigned l = 0; l < PRODUCT_LANES; l++) begin
        for (int unsigned c = 0; c < CHUNKS; c++) begin
          if (chunk_index_q[MUL_LATENCY-1] == CHUNK_W'(c) && c * PRODUCT_LANES + l < SET_COEFS
              && lane_out_side[l].op == OP_SET) begin
            set_stage_q[c*PRODUCT_LANES+l] <= lane_out[l];
          end
        end
      end
    end
  end

  assign set_push = set_complete_q;

  agt_fifo #(
      .T    (set_t),
      .DEPTH(SET_DEPTH)
  ) u_sets (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (set_push),
      .in_ready_o (set_in_ready),
      .in_i       (set_stage_q),
      .out_valid_o(set_valid_o),
      .out_ready_i(set_ready_i),
      .out_o      (set_o),
      .count_o    (set_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gen_state_q == GEN_RUN && gen_info.kind == PASS_ROW |-> gen_laps == LAP_W'(L))
  else $error("agt_twid row pass shorter than a row");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_push |-> set_in_ready)
  else $error("agt_twid set queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   set_valid_o && !set_ready_i |=> set_valid_o && $stable(
      set_o
  ))
  else $error("agt_twid set changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ))
  else $error("agt_twid job changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lane_out_valid[SEED_LANE] |-> lane_out_side[SEED_LANE].op == OP_SEED)
  else $error("agt_twid seed lane result of another kind");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !job_pending_q[job_i.ctx])
  else $error("agt_twid job for a slot still pending");
`endif

endmodule
