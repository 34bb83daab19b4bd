// Twiddle sets for the butterfly ring
//
// Lap k of a block with high index x uses the factor f(k) = a_k^(2x+1), a_k a
// power of the task's root, times the lane table T[m] = Psi^brv(m) for the low
// index m below 2^k, Psi being the root of order W. agt_twid_derive builds the
// root squares and the lane table of each limb, agt_twid_seed keeps the
// factors, and every x gets a set of its 2^P - 1 products f(k) * T[m] from the
// product lanes, a chunk per cycle, in the pass order we choose here. The
// blocks of one x share its set, so a column pass of the full build makes one.
module agt_twid
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  twid_job_t job_i,
    output logic      order_valid_o,
    input  logic      order_ready_i,
    output pass_job_t order_o,
    output logic      set_valid_o,
    input  logic      set_ready_i,
    output set_t      set_o
);

  localparam int unsigned LANES = AGT_CFG.twid_lanes;
  localparam int unsigned L = LAPS_MAX;
  localparam int unsigned PRODUCT_LANES = (SET_COEFS + L - 1) / L;
  localparam int unsigned CHUNKS = (SET_COEFS + PRODUCT_LANES - 1) / PRODUCT_LANES;
  localparam int unsigned SEED_LANE = PRODUCT_LANES;
  localparam bit DERIVE_OWN_LANES = (LANES > PRODUCT_LANES + 1);
  localparam int unsigned DERIVE_LANES = DERIVE_OWN_LANES ? LANES - PRODUCT_LANES - 1 : 1;
  localparam int unsigned BULK_LANES = DERIVE_OWN_LANES ? PRODUCT_LANES : PRODUCT_LANES - 1;
  localparam int unsigned SET_DEPTH = 12;
  localparam int unsigned LANE_LATENCY = 9;
  localparam int unsigned PARITIES = TWID_PARITIES;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS + 1);
  localparam int unsigned CHUNK_ROW_W = $clog2(CHUNKS);
  localparam int unsigned ORDER_DEPTH = 2;

  // Lane of each derivation port. Without lanes of its own the derivation
  // borrows the top product lane.
  function automatic int unsigned derive_lane(input int unsigned port);
    return DERIVE_OWN_LANES ? PRODUCT_LANES + 1 + port : PRODUCT_LANES - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Limb slots

  typedef struct packed {
    logic inverse;
    agt_logn_t log_n;
    agt_coef_t q;
    agt_mu_t mu;
    logic [QBITS_W-1:0] qbits;
  } limb_t;

  limb_t [LIMB_CONTEXTS-1:0] limb_q;
  logic [LIMB_CONTEXTS-1:0] slot_busy_q;
  logic job_take;

  assign job_ready_o = !slot_busy_q[job_i.ctx];
  assign job_take = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      limb_q[job_i.ctx].inverse <= job_i.inverse;
      limb_q[job_i.ctx].log_n <= job_i.log_n;
      limb_q[job_i.ctx].q <= job_i.q;
      limb_q[job_i.ctx].mu <= job_i.mu;
      limb_q[job_i.ctx].qbits <= job_i.qbits;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane pool

  logic [LANES-1:0] lane_valid;
  twid_side_t [LANES-1:0] lane_side;
  limb_ctx_t [LANES-1:0] lane_slot;
  agt_coef_t [LANES-1:0] lane_a;
  agt_coef_t [LANES-1:0] lane_b;
  logic [LANES-1:0] lane_valid_q;
  twid_side_t [LANES-1:0] lane_side_q;
  limb_ctx_t [LANES-1:0] lane_slot_q;
  agt_coef_t [LANES-1:0] lane_a_q;
  agt_coef_t [LANES-1:0] lane_b_q;
  logic [LANES-1:0] lane_out_valid;
  twid_side_t [LANES-1:0] lane_out_side;
  agt_coef_t [LANES-1:0] lane_out;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    agt_mulred #(
        .LANES (1),
        .side_t(twid_side_t)
    ) u_mulred (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_q[l]),
        .side_i (lane_side_q[l]),
        .q_i    (limb_q[lane_slot_q[l]].q),
        .mu_i   (limb_q[lane_slot_q[l]].mu),
        .qbits_i(limb_q[lane_slot_q[l]].qbits),
        .a_i    (lane_a_q[l]),
        .b_i    (lane_b_q[l]),
        .valid_o(lane_out_valid[l]),
        .side_o (lane_out_side[l]),
        .r_o    (lane_out[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Per-limb derivation

  logic [DERIVE_LANES-1:0] derive_free;
  logic derive_active;
  logic [DERIVE_LANES-1:0] derive_issue;
  limb_ctx_t [DERIVE_LANES-1:0] derive_slot;
  twid_side_t [DERIVE_LANES-1:0] derive_side;
  agt_coef_t [DERIVE_LANES-1:0] derive_a;
  agt_coef_t [DERIVE_LANES-1:0] derive_b;
  logic [DERIVE_LANES-1:0] derive_result_valid;
  logic [DERIVE_LANES-1:0][7:0] derive_result_index;
  agt_coef_t [DERIVE_LANES-1:0] derive_result;
  logic [LIMB_CONTEXTS-1:0] table_ready;
  logic [LIMB_CONTEXTS-1:0] roots_ready;
  agt_coef_t [LIMB_CONTEXTS-1:0][TWID_ROOTS-1:0] roots;
  limb_ctx_t table_row_slot;
  logic [CHUNK_ROW_W-1:0] table_row_chunk;
  agt_coef_t [PRODUCT_LANES-1:0] table_row;
  logic bulk_free;
  logic bulk_issue;
  logic [BULK_LANES-1:0] bulk_valid;
  limb_ctx_t bulk_slot;
  twid_side_t [BULK_LANES-1:0] bulk_side;
  agt_coef_t [BULK_LANES-1:0] bulk_a;
  agt_coef_t bulk_b;
  logic [BULK_LANES-1:0] bulk_result_valid;
  logic [BULK_LANES-1:0][7:0] bulk_result_index;
  agt_coef_t [BULK_LANES-1:0] bulk_result;

  for (genvar p = 0; p < DERIVE_LANES; p++) begin : g_derive_port
    assign derive_result_valid[p] = lane_out_valid[derive_lane(
        p
    )] && (lane_out_side[derive_lane(
        p
    )].op == TWID_TABLE);
    assign derive_result_index[p] = lane_out_side[derive_lane(p)].index;
    assign derive_result[p] = lane_out[derive_lane(p)];
  end

  for (genvar l = 0; l < BULK_LANES; l++) begin : g_bulk_port
    assign bulk_result_valid[l] = lane_out_valid[l] && (lane_out_side[l].op == TWID_TABLE);
    assign bulk_result_index[l] = lane_out_side[l].index;
    assign bulk_result[l] = lane_out[l];
  end

  agt_twid_derive #(
      .LANES     (DERIVE_LANES),
      .ROW_LANES (PRODUCT_LANES),
      .CHUNKS    (CHUNKS),
      .BULK_LANES(BULK_LANES)
  ) u_derive (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_take_i         (job_take),
      .job_ctx_i          (job_i.ctx),
      .job_inverse_i      (job_i.inverse),
      .job_log_n_i        (job_i.log_n),
      .job_q_i            (job_i.q),
      .job_root_i         (job_i.root),
      .lane_free_i        (derive_free),
      .active_o           (derive_active),
      .issue_o            (derive_issue),
      .slot_o             (derive_slot),
      .side_o             (derive_side),
      .a_o                (derive_a),
      .b_o                (derive_b),
      .result_valid_i     (derive_result_valid),
      .result_index_i     (derive_result_index),
      .result_i           (derive_result),
      .bulk_free_i        (bulk_free),
      .bulk_issue_o       (bulk_issue),
      .bulk_valid_o       (bulk_valid),
      .bulk_slot_o        (bulk_slot),
      .bulk_side_o        (bulk_side),
      .bulk_a_o           (bulk_a),
      .bulk_b_o           (bulk_b),
      .bulk_result_valid_i(bulk_result_valid),
      .bulk_result_index_i(bulk_result_index),
      .bulk_result_i      (bulk_result),
      .table_ready_o      (table_ready),
      .roots_ready_o      (roots_ready),
      .roots_o            (roots),
      .row_slot_i         (table_row_slot),
      .row_chunk_i        (table_row_chunk),
      .row_o              (table_row)
  );

  // ---------------------------------------------------------------------------
  // Set generator

  typedef enum logic [1:0] {
    GEN_IDLE  = 2'd0,
    GEN_START = 2'd1,
    GEN_RUN   = 2'd2
  } gen_state_e;

  gen_state_e gen_state_q;
  limb_ctx_t gen_slot_q;
  limb_ctx_t gen_slot_d;
  limb_ctx_t gen_head_q;
  logic [LIMB_CONTEXTS-1:0][PASS_IDX_W-1:0] gen_pass_q;
  logic [7:0] gen_x_q;
  logic [CHUNK_W-1:0] gen_chunk_q;
  logic [CHUNK_W-1:0] gen_chunk_d;
  pass_t gen_info;
  logic [LAP_W-1:0] gen_laps;
  logic [4:0] gen_high_bits;
  logic [7:0] gen_x_last;
  logic [7:0] gen_block_last;
  logic [CHUNK_W-1:0] gen_chunk_last;
  logic [8:0] gen_entries;
  logic gen_issue;
  logic gen_block_end;
  logic gen_pass_end;
  logic [LIMB_CONTEXTS-1:0] gen_last_pass;
  logic [LIMB_CONTEXTS-1:0] gen_eligible;
  limb_ctx_t gen_pick;
  logic gen_pick_valid;
  logic order_in_ready;
  pass_job_t order_in;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [$clog2(SET_DEPTH+1)-1:0] set_count;
  logic [$clog2(SET_DEPTH+1)-1:0] sets_in_flight_q;
  logic set_push;
  logic set_in_ready;
  logic seed_idle;
  logic [PARITIES-1:0] seed_ready;
  logic seed_start;
  logic seed_step;
  logic [1:0] gen_parity;

  assign gen_info = pass_info(
      limb_q[gen_slot_q].log_n, limb_q[gen_slot_q].inverse, gen_pass_q[gen_slot_q]
  );
  assign gen_laps = gen_info.laps;
  assign gen_high_bits = gen_info.high_bits;
  assign gen_x_last = 8'((9'd1 << gen_high_bits) - 9'd1);
  assign gen_block_last = 8'((9'd1 << (limb_q[gen_slot_q].log_n - 5'(LOG_ROW_COEFS) - gen_high_bits)) - 9'd1);
  assign gen_entries = 9'((10'd1 << gen_laps) - 10'd1);
  assign gen_chunk_last = CHUNK_W'((32'(gen_entries) + PRODUCT_LANES - 1) / PRODUCT_LANES - 1);
  assign gen_parity = gen_x_q[1:0];

  // Pass order. We switch limbs at every pass where another limb has one
  // ready, the oldest first, so the ring fills with one limb while another
  // drains a pass. A younger limb keeps its last pass back until the older
  // limbs have made all of their own, so limbs complete in task order.
  for (genvar c = 0; c < LIMB_CONTEXTS; c++) begin : g_eligible
    assign gen_last_pass[c] = (gen_pass_q[c] == pass_count(limb_q[c].log_n) - 1'b1);
    assign gen_eligible[c] = slot_busy_q[c]
        && ((gen_head_q == limb_ctx_t'(c)) || !gen_last_pass[c]);
  end

  // Another limb whose root squares are done is taken even before its table
  // is built, because tables are built in task order and follow within a few
  // dozen cycles, and the next pass of this limb could not start before this
  // one is written anyway. We wait for a limb with its squares still running
  // only when this one has no pass left.
  always_comb begin
    logic other_found;
    logic oldest_found;
    limb_ctx_t other;
    limb_ctx_t oldest;
    other_found = 1'b0;
    oldest_found = 1'b0;
    other = gen_slot_q;
    oldest = gen_slot_q;
    for (int unsigned i = 0; i < LIMB_CONTEXTS; i++) begin
      limb_ctx_t c;
      c = limb_ctx_t'(32'(gen_head_q) + i);
      if (gen_eligible[c] && !oldest_found) begin
        oldest = c;
        oldest_found = 1'b1;
      end
      if (gen_eligible[c] && roots_ready[c] && (c != gen_slot_q) && !other_found) begin
        other = c;
        other_found = 1'b1;
      end
    end
    if (other_found) begin
      gen_pick = other;
    end else if (gen_eligible[gen_slot_q]) begin
      gen_pick = gen_slot_q;
    end else begin
      gen_pick = oldest;
    end
  end

  assign gen_pick_valid = (gen_state_q == GEN_IDLE) && gen_eligible[gen_pick] && order_in_ready;
  assign order_in = '{ctx: gen_pick, pass: gen_pass_q[gen_pick]};

  agt_fifo #(
      .T    (pass_job_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (gen_pick_valid),
      .in_ready_o (order_in_ready),
      .in_i       (order_in),
      .out_valid_o(order_valid_o),
      .out_ready_i(order_ready_i),
      .out_o      (order_o),
      .count_o    (order_count)
  );

  // A block starts only with its factors ready and room for its set
  assign gen_issue = (gen_state_q == GEN_RUN) && ((gen_chunk_q != '0)
      || (seed_ready[gen_parity] && (32'(set_count) + 32'(sets_in_flight_q) < SET_DEPTH)));
  assign gen_block_end = gen_issue && (gen_chunk_q == gen_chunk_last);
  assign gen_pass_end = gen_block_end && (gen_x_q == gen_x_last);
  assign seed_start = (gen_state_q == GEN_START) && table_ready[gen_slot_q] && seed_idle;

  // The table RAM is read a cycle ahead, at the next slot and chunk
  assign gen_slot_d = (gen_state_q == GEN_IDLE && gen_pick_valid) ? gen_pick : gen_slot_q;

  always_comb begin
    gen_chunk_d = gen_chunk_q;
    if (gen_state_q == GEN_START && seed_start) begin
      gen_chunk_d = '0;
    end else if (gen_state_q == GEN_RUN && gen_issue) begin
      gen_chunk_d = gen_block_end ? '0 : gen_chunk_q + 1'b1;
    end
  end

  assign table_row_slot  = gen_slot_d;
  assign table_row_chunk = CHUNK_ROW_W'(gen_chunk_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q <= GEN_IDLE;
      gen_slot_q <= '0;
      gen_head_q <= '0;
      gen_pass_q <= '0;
      gen_x_q <= '0;
      gen_chunk_q <= '0;
      slot_busy_q <= '0;
    end else begin
      if (job_take) begin
        slot_busy_q[job_i.ctx] <= 1'b1;
      end
      gen_slot_q  <= gen_slot_d;
      gen_chunk_q <= gen_chunk_d;
      case (gen_state_q)
        GEN_IDLE: begin
          if (gen_pick_valid) begin
            gen_state_q <= GEN_START;
          end
        end
        GEN_START: begin
          if (seed_start) begin
            gen_state_q <= GEN_RUN;
            gen_x_q <= '0;
          end
        end
        GEN_RUN: begin
          if (gen_block_end) begin
            gen_x_q <= gen_x_q + 1'b1;
          end
          if (gen_pass_end) begin
            gen_state_q <= GEN_IDLE;
            if (gen_last_pass[gen_slot_q]) begin
              gen_pass_q[gen_slot_q] <= '0;
              slot_busy_q[gen_slot_q] <= 1'b0;
              gen_head_q <= ctx_next(gen_slot_q);
            end else begin
              gen_pass_q[gen_slot_q] <= gen_pass_q[gen_slot_q] + 1'b1;
            end
          end
        end
        default: gen_state_q <= GEN_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Seed lane

  agt_coef_t [PARITIES-1:0][L-1:0] factor;
  logic seed_issue;
  twid_side_t seed_side;
  agt_coef_t seed_a;
  agt_coef_t seed_b;

  // A finished x steps its parity when x + 4 is still in the pass
  assign seed_step = gen_block_end && (9'(gen_x_q) + 9'd4 <= 9'(gen_x_last));

  agt_twid_seed u_seed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (seed_start),
      .run_i         (gen_state_q == GEN_RUN),
      .log_n_i       (limb_q[gen_slot_q].log_n),
      .laps_i        (gen_laps),
      .high_bits_i   (gen_high_bits),
      .roots_i       (roots[gen_slot_q]),
      .step_i        (seed_step),
      .step_parity_i (gen_parity),
      .idle_o        (seed_idle),
      .ready_o       (seed_ready),
      .factors_o     (factor),
      .issue_o       (seed_issue),
      .side_o        (seed_side),
      .a_o           (seed_a),
      .b_o           (seed_b),
      .result_valid_i(lane_out_valid[SEED_LANE]),
      .result_index_i(lane_out_side[SEED_LANE].index[4:0]),
      .result_i      (lane_out[SEED_LANE])
  );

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
          lane_a[l] = factor[gen_parity][TWID_ENTRY_LAP[c*PRODUCT_LANES+l]];
          lane_b[l] = table_row[l];
          lane_valid[l] = gen_issue && (9'(c * PRODUCT_LANES + l) < gen_entries);
        end
      end
      lane_side[l] = '{op: TWID_SET, index: '0};
    end

    // The set generator is out of its run while the derivation borrows the lanes
    for (int unsigned l = 0; l < BULK_LANES; l++) begin
      if (bulk_issue) begin
        lane_valid[l] = bulk_valid[l];
        lane_side[l]  = bulk_side[l];
        lane_slot[l]  = bulk_slot;
        lane_a[l]     = bulk_a[l];
        lane_b[l]     = bulk_b;
      end
    end

    lane_valid[SEED_LANE] = seed_issue;
    lane_side[SEED_LANE] = seed_side;
    lane_a[SEED_LANE] = seed_a;
    lane_b[SEED_LANE] = seed_b;

    for (int unsigned p = 0; p < DERIVE_LANES; p++) begin
      if (derive_active && derive_free[p]) begin
        lane_valid[derive_lane(p)] = derive_issue[p];
        lane_side[derive_lane(p)] = derive_side[p];
        lane_slot[derive_lane(p)] = derive_slot[p];
        lane_a[derive_lane(p)] = derive_a[p];
        lane_b[derive_lane(p)] = derive_b[p];
      end
    end
  end

  // The lanes multiply straight from their ports, which leaves no room for
  // the operand selects in the same cycle, so every lane takes its operands
  // from a register. Lane work is still arbitrated here, a cycle before it
  // enters the lane, and every result comes back LANE_LATENCY cycles after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_side_q <= lane_side;
    lane_slot_q <= lane_slot;
    lane_a_q <= lane_a;
    lane_b_q <= lane_b;
  end

  assign bulk_free = (gen_state_q != GEN_RUN);

  // A borrowed lane is free when the chunk leaves it idle
  assign derive_free = {DERIVE_LANES{DERIVE_OWN_LANES || !(gen_issue
      && (9'((32'(gen_chunk_q) * PRODUCT_LANES) + PRODUCT_LANES - 1) < gen_entries))}};

  // ---------------------------------------------------------------------------
  // Set assembly and queue

  logic [LANE_LATENCY-1:0] chunk_valid_q;
  logic [LANE_LATENCY-1:0][CHUNK_W-1:0] chunk_index_q;
  logic [LANE_LATENCY-1:0] chunk_last_q;
  set_t set_stage_q;
  logic set_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= '0;
      chunk_last_q <= '0;
      set_complete_q <= 1'b0;
      sets_in_flight_q <= '0;
    end else begin
      chunk_valid_q <= {chunk_valid_q[LANE_LATENCY-2:0], gen_issue};
      chunk_last_q <= {chunk_last_q[LANE_LATENCY-2:0], gen_block_end};
      set_complete_q <= chunk_valid_q[LANE_LATENCY-1] && chunk_last_q[LANE_LATENCY-1];
      sets_in_flight_q <= sets_in_flight_q + $bits(
          sets_in_flight_q
      )'(gen_block_end) - $bits(
          sets_in_flight_q
      )'(set_push);
    end
  end

  always_ff @(posedge clk_i) begin
    chunk_index_q <= {chunk_index_q[LANE_LATENCY-2:0], gen_chunk_q};
    if (chunk_valid_q[LANE_LATENCY-1]) begin
      for (int unsigned l = 0; l < PRODUCT_LANES; l++) begin
        for (int unsigned c = 0; c < CHUNKS; c++) begin
          if (chunk_index_q[LANE_LATENCY-1] == CHUNK_W'(c) && c * PRODUCT_LANES + l < SET_COEFS
              && lane_out_side[l].op == TWID_SET) begin
            set_stage_q[c*PRODUCT_LANES+l] <= lane_out[l];
          end
        end
      end
    end
  end

  assign set_push = set_complete_q;

  // Uses of each set, one per block of its x. The queue entry leaves with the
  // last block that takes it.
  logic [7:0] set_uses;
  logic [7:0] set_use_q;
  logic set_uses_valid;
  logic set_uses_ready;
  logic [$clog2(SET_DEPTH+1)-1:0] set_uses_count;
  logic set_pop;

  agt_fifo #(
      .T    (logic [7:0]),
      .DEPTH(SET_DEPTH)
  ) u_set_uses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (gen_block_end),
      .in_ready_o (set_uses_ready),
      .in_i       (gen_block_last),
      .out_valid_o(set_uses_valid),
      .out_ready_i(set_pop),
      .out_o      (set_uses),
      .count_o    (set_uses_count)
  );

  assign set_pop = set_ready_i && (set_use_q == set_uses);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_use_q <= '0;
    end else if (set_ready_i) begin
      set_use_q <= set_pop ? 8'd0 : set_use_q + 1'b1;
    end
  end

  agt_ram_fifo #(
      .T    (set_t),
      .DEPTH(SET_DEPTH)
  ) u_sets (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (set_push),
      .in_ready_o (set_in_ready),
      .in_i       (set_stage_q),
      .out_valid_o(set_valid_o),
      .out_ready_i(set_pop),
      .out_o      (set_o),
      .count_o    (set_count)
  );

`ifndef SYNTHESIS
  if ((LIMB_CONTEXTS & (LIMB_CONTEXTS - 1)) != 0) begin : g_contexts_check
    $error("agt_twid takes the age order modulo a power of two");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gen_state_q == GEN_RUN && gen_info.kind == PASS_ROW |-> gen_laps == LAP_W'(L))
  else $error("agt_twid row pass shorter than a row");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count) <= ORDER_DEPTH)
  else $error("agt_twid pass order count past depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   order_valid_o && !order_ready_i |=> order_valid_o && $stable(
      order_o
  ))
  else $error("agt_twid pass order changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gen_state_q == GEN_RUN |-> slot_busy_q[gen_slot_q])
  else $error("agt_twid sets for a slot without a limb");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bulk_issue |-> !gen_issue)
  else $error("agt_twid derivation and set generator on one lane");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_push |-> set_in_ready)
  else $error("agt_twid set queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_block_end |-> set_uses_ready)
  else $error("agt_twid set use queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_o |-> set_uses_valid)
  else $error("agt_twid set without its use count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(set_uses_count) == 32'(set_count) + 32'(sets_in_flight_q))
  else $error("agt_twid set use counts out of step with the sets");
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
                   lane_out_valid[SEED_LANE] |-> lane_out_side[SEED_LANE].op == TWID_SEED)
  else $error("agt_twid seed lane result of another kind");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gen_state_q == GEN_RUN |-> table_ready[gen_slot_q])
  else $error("agt_twid sets from a table still building");
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lane_valid[l] |-> slot_busy_q[lane_slot[l]])
    else $error("agt_twid lane work for a slot without a limb");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chunk_valid_q[LANE_LATENCY-1] |-> lane_out_valid[0]
                                                   && lane_out_side[0].op == TWID_SET)
  else $error("agt_twid chunk taken from the lanes out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lane_out_valid[0] && lane_out_side[0].op == TWID_SET
                   |-> chunk_valid_q[LANE_LATENCY-1])
  else $error("agt_twid set products back without their chunk");
`endif

endmodule
