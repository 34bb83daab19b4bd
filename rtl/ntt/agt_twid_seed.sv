// Seed lane of the twiddle unit
//
// The factor of lap k for high index x is f(k) = a_k^(2x+1). We keep the
// factors of four consecutive x, one per parity of x, load a_k for x = 0 when
// the pass starts, form a_k^3, a_k^5 and a_k^7 on the lane, and step a parity
// by a_k^8 as soon as the set generator has finished its x and x + 4 is still
// in the pass. Each parity is ready as soon as its own products are back.
module agt_twid_seed
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         start_i,
    input  logic                                         run_i,
    input  agt_logn_t                                    log_n_i,
    input  logic       [        LAP_W-1:0]               laps_i,
    input  logic       [              4:0]               high_bits_i,
    input  agt_coef_t  [   TWID_ROOTS-1:0]               roots_i,
    input  logic                                         step_i,
    input  logic       [              1:0]               step_parity_i,
    output logic                                         idle_o,
    output logic       [TWID_PARITIES-1:0]               ready_o,
    output agt_coef_t  [TWID_PARITIES-1:0][LAPS_MAX-1:0] factors_o,
    output logic                                         issue_o,
    output twid_side_t                                   side_o,
    output agt_coef_t                                    a_o,
    output agt_coef_t                                    b_o,
    input  logic                                         result_valid_i,
    input  logic       [              4:0]               result_index_i,
    input  agt_coef_t                                    result_i
);

  localparam int unsigned L = LAPS_MAX;
  localparam int unsigned PARITIES = TWID_PARITIES;

  typedef enum logic [1:0] {
    SEED_IDLE = 2'd0,
    SEED_INIT = 2'd1,
    SEED_STEP = 2'd2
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

  function automatic agt_coef_t root_power(input logic [5:0] index, input agt_logn_t log_n);
    if (index > 6'(log_n)) begin
      return agt_coef_t'(1);
    end
    return roots_i[index[4:0]];
  endfunction

  assign seed_multi = (high_bits_i != '0);
  assign seed_n_minus_h = 6'(log_n_i) - 6'(high_bits_i);
  assign seed_last_k = (seed_k_q == 3'(laps_i - 1'b1));
  assign idle_o = (seed_state_q == SEED_IDLE) && (seed_step_pending_q == '0);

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
          || (seed_state_q == SEED_INIT && 2'(s) >= seed_phase_q);
      ready_o[s] = !seed_busy[s] && run_i;
    end
  end

  // Operands: a^3 = a * a^2, a^5 = a * a^4, a^7 = a^3 * a^4, next = f * a^8
  always_comb begin
    seed_issue = 1'b0;
    seed_a = base_q[seed_k_q];
    seed_b = root_power(seed_n_minus_h - 6'(seed_k_q), log_n_i);
    seed_target = 2'd1;
    case (seed_state_q)
      SEED_INIT: begin
        seed_issue  = 1'b1;
        seed_target = seed_phase_q;
        if (seed_phase_q != 2'd1) begin
          seed_b = root_power(seed_n_minus_h + 6'd1 - 6'(seed_k_q), log_n_i);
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
            - 4'(result_valid_i && result_index_i[1:0] == 2'(s));
      end
      if (step_i) begin
        seed_step_pending_q[step_parity_i] <= 1'b1;
      end
      case (seed_state_q)
        SEED_IDLE: begin
          if (start_i) begin
            seed_state_q <= seed_multi ? SEED_INIT : SEED_IDLE;
            seed_phase_q <= 2'd1;
            seed_k_q <= '0;
          end else if (seed_step_pending_q != '0) begin
            seed_state_q  <= SEED_STEP;
            seed_k_q      <= '0;
            seed_parity_q <= seed_next;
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

  // Every lap of x = 0 is loaded in the cycle the pass starts
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int unsigned k = 0; k < L; k++) begin
        base_q[k] <= root_power(seed_n_minus_h - 6'd1 - 6'(k), log_n_i);
        factor_q[0][k] <= root_power(seed_n_minus_h - 6'd1 - 6'(k), log_n_i);
        step_q[k] <= root_power(seed_n_minus_h + 6'd2 - 6'(k), log_n_i);
      end
    end
    if (result_valid_i) begin
      factor_q[result_index_i[1:0]][result_index_i[4:2]] <= result_i;
    end
  end

  assign factors_o = factor_q;
  assign issue_o = seed_issue;
  assign side_o = '{op: TWID_SEED, index: {3'd0, seed_k_q, seed_target}};
  assign a_o = seed_a;
  assign b_o = seed_b;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> seed_state_q == SEED_IDLE)
  else $error("agt_twid_seed started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i |-> seed_outstanding_q[result_index_i[1:0]] != '0)
  else $error("agt_twid_seed result with none outstanding");

  // Products out on the lane, by parity and lap. The a^7 products read a^3
  // without a wait, which holds only while 2P cycles cover the lane latency.
  logic [PARITIES-1:0][L-1:0] factor_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_out_q <= '0;
    end else begin
      if (result_valid_i) begin
        factor_out_q[result_index_i[1:0]][result_index_i[4:2]] <= 1'b0;
      end
      if (seed_issue) begin
        factor_out_q[seed_target][seed_k_q] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seed_state_q == SEED_INIT && seed_phase_q == 2'd3 |-> !factor_out_q[1][seed_k_q])
  else $error("agt_twid_seed a^7 issued before its a^3 is back");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seed_state_q == SEED_STEP |-> !factor_out_q[seed_parity_q][seed_k_q])
  else $error("agt_twid_seed step issued before the factor it steps is back");
`endif

endmodule
