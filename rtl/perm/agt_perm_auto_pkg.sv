// Pass plan and lane geometry of the automorphism unit
package agt_perm_auto_pkg;
  import agt_pkg::*;

  localparam int unsigned LANES = ROW_COEFS;
  localparam int unsigned LANE_W = LOG_ROW_COEFS;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned PASS_W = 2;
  localparam int unsigned SPAN_W = 16;
  localparam int unsigned GALOIS_W = SPAN_W + 1;
  localparam int unsigned SUM_W = 17;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned BETA_W = 2;

  // The destination field sits at this bit of every lane sum
  localparam int unsigned FIELD_LSB = (BANKS == 16) ? 10 : 8;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [PASS_W-1:0] pass_idx_t;
  typedef logic [BETA_W-1:0] beta_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  typedef agt_coef_t [LANES-1:0] lanes_t;

  // A task as the unit holds it
  typedef struct packed {
    agt_job_t  job;
    agt_tag_t  tag;
    logic      eval;
    agt_logn_t log_n;
    agt_coef_t q;
    agt_row_t  src_row;
    agt_row_t  dst_row;
    sum_t      multiplier;
    sum_t      offset;
  } ctx_t;

  // Side-band of a block through the tag stage and the network
  typedef struct packed {
    beta_t      beta;
    logic [1:0] log_g;
  } blk_side_t;

  typedef struct packed {
    blk_side_t blk;
    logic      eval;
    logic      single;
  } net_side_t;

  typedef enum logic [1:0] {
    KIND_ROW      = 2'd0,
    KIND_COLUMN   = 2'd1,
    KIND_COLUMN_A = 2'd2,
    KIND_COLUMN_B = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    TWIST_NONE = 2'd0,
    TWIST_PAIR = 2'd1,
    TWIST_QUAD = 2'd2
  } twist_e;

  // Constants of one pass, loaded into the tag stage before its first read
  typedef struct packed {
    sum_t a_shift;
    sum_t b_shift;
    sum_t delta_one;
    sum_t delta_two;
    shift_t [LANE_W-1:0] term_bit;
    lane_t field_mask;
    logic sign_en;
    shift_t sign_bit;
    logic eval;
    logic single;
    agt_coef_t q;
  } pass_const_t;

  function automatic pass_idx_t pass_count(input agt_logn_t log_n);
    return (BANKS > 16 || log_n == 5'd12) ? 2'd2 : 2'd3;
  endfunction

  // Coefficient order runs the top field first, evaluation order the reverse
  function automatic kind_e pass_kind(input agt_logn_t log_n, input logic eval,
                                      input pass_idx_t pass);
    pass_idx_t count;
    pass_idx_t plan;
    count = pass_count(log_n);
    plan  = eval ? count - 2'd1 - pass : pass;
    if (plan == count - 2'd1) begin
      return KIND_ROW;
    end
    if (BANKS > 16) begin
      return KIND_COLUMN;
    end
    if (count == 2'd3 && plan == 2'd0) begin
      return KIND_COLUMN_A;
    end
    return KIND_COLUMN_B;
  endfunction

  function automatic logic [3:0] log_rows(input agt_logn_t log_n);
    return 4'(log_n - 5'(LANE_W));
  endfunction

  // Vectors per corner-turn group, as a power of two
  function automatic logic [1:0] pass_log_g(input kind_e kind, input agt_logn_t log_n);
    case (kind)
      KIND_COLUMN:   return (log_rows(log_n) > 4'd6) ? 2'(log_rows(log_n) - 4'd6) : 2'd0;
      KIND_COLUMN_B: return 2'd2;
      default:       return 2'd0;
    endcase
  endfunction

  function automatic twist_e pass_twist(input kind_e kind, input agt_logn_t log_n);
    if (kind != KIND_COLUMN_A) begin
      return TWIST_NONE;
    end
    return (log_n == 5'd13) ? TWIST_PAIR : TWIST_QUAD;
  endfunction

  // Lowest block lane bit, lowest storage bit and width of the pass field
  function automatic shift_t field_lane_lsb(input kind_e kind, input logic [1:0] log_g);
    case (kind)
      KIND_COLUMN:   return (log_g == 2'd0) ? 5'd2 : 5'd0;
      KIND_COLUMN_A: return 5'd2;
      default:       return 5'd0;
    endcase
  endfunction

  function automatic shift_t field_span_lsb(input kind_e kind);
    case (kind)
      KIND_COLUMN:   return 5'd8;
      KIND_COLUMN_A: return 5'd12;
      KIND_COLUMN_B: return 5'd6;
      default:       return 5'd0;
    endcase
  endfunction

  function automatic shift_t field_width(input kind_e kind, input agt_logn_t log_n);
    case (kind)
      KIND_COLUMN:   return 5'(log_rows(log_n));
      KIND_COLUMN_A: return log_n - 5'd12;
      KIND_COLUMN_B: return 5'd6;
      default:       return 5'(LANE_W);
    endcase
  endfunction

  // Storage index bit that block lane bit k stands for
  function automatic shift_t span_bit(input kind_e kind, input agt_logn_t log_n,
                                      input logic [1:0] log_g, input shift_t bit_k);
    shift_t width;
    width = field_width(kind, log_n);
    case (kind)
      KIND_COLUMN: begin
        if (log_g == 2'd0) begin
          return (bit_k >= 5'd2 && bit_k < 5'd2 + width) ? bit_k + 5'd6 : bit_k;
        end
        if (log_g == 2'd1 && bit_k == 5'd7) begin
          return 5'd0;
        end
        return bit_k + 5'd8;
      end
      KIND_COLUMN_A: return (bit_k >= 5'd2 && bit_k < 5'd2 + width) ? bit_k + 5'd10 : bit_k;
      KIND_COLUMN_B: return bit_k + 5'd6;
      default:       return bit_k;
    endcase
  endfunction

  function automatic lane_t lane_reverse(input lane_t value);
    lane_t reversed;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      reversed[i] = value[LANE_W-1-i];
    end
    return reversed;
  endfunction

  function automatic span_t span_reverse(input span_t value, input agt_logn_t log_n);
    span_t reversed;
    for (int unsigned i = 0; i < SPAN_W; i++) begin
      reversed[i] = value[SPAN_W-1-i];
    end
    return reversed >> (5'(SPAN_W) - log_n);
  endfunction

  // Block lane order of a group of one vector is word-major, the network
  // takes coefficient order
  function automatic int unsigned word_major(input int unsigned lane);
    return (lane % 4) * BANKS + lane / 4;
  endfunction

  // Block lane that feeds network lane x, for each wiring
  function automatic int unsigned net_source(input lane_t x, input logic eval, input logic single);
    int unsigned natural;
    natural = eval ? int'(lane_reverse(x)) : int'(x);
    return single ? word_major(natural) : natural;
  endfunction

  // Network lane that feeds block lane z
  function automatic int unsigned block_source(input lane_t z, input logic eval,
                                               input logic single);
    lane_t natural;
    natural = single ? lane_t'(4 * (int'(z) % BANKS) + int'(z) / BANKS) : z;
    return eval ? int'(lane_reverse(natural)) : int'(natural);
  endfunction

  // Column A response lane of untwisted word position u
  function automatic int unsigned twist_lane(input int unsigned u, input int unsigned log_t);
    int unsigned span;
    span = 1 << log_t;
    return (span * (u >> log_t) + 5 * (u % span)) % BANKS;
  endfunction

  function automatic agt_vec_t untwist(input agt_vec_t words, input twist_e twist);
    agt_vec_t result;
    result = words;
    if (twist == TWIST_PAIR) begin
      for (int unsigned u = 0; u < BANKS; u++) begin
        result[u] = words[twist_lane(u, 1)];
      end
    end else if (twist == TWIST_QUAD) begin
      for (int unsigned u = 0; u < BANKS; u++) begin
        result[u] = words[twist_lane(u, 2)];
      end
    end
    return result;
  endfunction

  function automatic agt_vec_t retwist(input agt_vec_t words, input twist_e twist);
    agt_vec_t result;
    result = words;
    if (twist == TWIST_PAIR) begin
      for (int unsigned u = 0; u < BANKS; u++) begin
        result[twist_lane(u, 1)] = words[u];
      end
    end else if (twist == TWIST_QUAD) begin
      for (int unsigned u = 0; u < BANKS; u++) begin
        result[twist_lane(u, 2)] = words[u];
      end
    end
    return result;
  endfunction

  function automatic index_t last_index(input agt_logn_t log_n);
    return index_t'((9'd1 << log_rows(log_n)) - 9'd1);
  endfunction

  function automatic sum_t shift_left(input sum_t value, input shift_t amount);
    return (amount >= 5'(SUM_W)) ? '0 : value << amount;
  endfunction

  // Constants of pass `pass` of a task with multiplier a and offset b
  function automatic pass_const_t pass_setup(input agt_logn_t log_n, input logic eval,
                                             input pass_idx_t pass, input sum_t multiplier,
                                             input sum_t offset, input agt_coef_t q);
    pass_const_t setup;
    kind_e kind;
    logic [1:0] log_g;
    shift_t lane_lsb;
    shift_t width;
    shift_t net_lsb;
    shift_t sum_lsb;
    shift_t shift;
    shift_t step_bit;
    lane_t lane_mask;
    kind = pass_kind(log_n, eval, pass);
    log_g = pass_log_g(kind, log_n);
    lane_lsb = field_lane_lsb(kind, log_g);
    width = field_width(kind, log_n);
    net_lsb = eval ? 5'(LANE_W) - lane_lsb - width : lane_lsb;
    sum_lsb = eval ? log_n - field_span_lsb(kind) - width : field_span_lsb(kind);
    shift = 5'(FIELD_LSB) + net_lsb - sum_lsb;
    setup.a_shift = shift_left(multiplier, shift);
    setup.b_shift = shift_left(offset, shift);
    for (int unsigned k = 0; k < LANE_W; k++) begin
      setup.term_bit[k] = eval ? log_n - 5'd1 - span_bit(kind, log_n, log_g, 5'(LANE_W - 1 - k)) :
          span_bit(kind, log_n, log_g, 5'(k));
    end
    lane_mask = LANE_W'(((1 << width) - 1) << lane_lsb);
    setup.field_mask = eval ? lane_reverse(lane_mask) : lane_mask;
    setup.sign_en = !eval && (pass == '0);
    setup.sign_bit = 5'(FIELD_LSB) + net_lsb + width;
    setup.eval = eval;
    setup.single = (log_g == 2'd0);
    setup.q = q;
    // Block beta of a group adds beta times the step to the storage index
    step_bit = (kind == KIND_COLUMN && log_g == 2'd1) ? 5'd1 : 5'd0;
    setup.delta_one = shift_left(setup.a_shift, eval ? log_n - 5'd1 - step_bit : step_bit);
    setup.delta_two = shift_left(setup.a_shift, eval ? log_n - 5'd2 - step_bit : step_bit + 5'd1);
    return setup;
  endfunction

endpackage
