// Pass shapes, lane maps and interface structs of the transform datapath
package agt_ntt_pkg;
  import agt_pkg::*;

  // Ring geometry
  localparam int unsigned LAPS_MAX = LOG_ROW_COEFS;
  localparam int unsigned LAP_W = $clog2(LAPS_MAX + 1);
  localparam int unsigned RING_DEPTH = 10;
  localparam int unsigned PHASE_W = $clog2(RING_DEPTH);
  localparam int unsigned SET_COEFS = ROW_COEFS - 1;
  localparam int unsigned QBITS_W = $clog2(COEF_W + 1);
  localparam int unsigned PASS_IDX_W = 2;
  localparam int unsigned MAPS = 6;
  localparam int unsigned MAP_W = 3;
  localparam int unsigned LOG_G_W = 2;

  // Limb contexts in the ring and twiddle table slots
  localparam int unsigned LIMB_CONTEXTS = 4;
  localparam int unsigned LIMB_CTX_W = $clog2(LIMB_CONTEXTS);

  // Twiddle unit
  localparam int unsigned TWID_ROOTS = AGT_CFG.log_n_max + 1;
  localparam int unsigned TWID_PARITIES = 4;

  // Block buffers of agt_perm, in blocks
  localparam int unsigned GATHER_SLOTS = 16;
  localparam int unsigned SCATTER_SLOTS = 16;

  typedef enum logic [1:0] {
    PASS_ROW  = 2'd0,
    PASS_COL  = 2'd1,
    PASS_COLA = 2'd2,
    PASS_COLB = 2'd3
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e kind;
    logic [4:0] high_bits;
    logic [LAP_W-1:0] laps;
  } pass_t;

  typedef enum logic [1:0] {
    GAMMA_ID  = 2'd0,
    GAMMA_ROW = 2'd1,
    GAMMA_A1  = 2'd2,
    GAMMA_A2  = 2'd3
  } gamma_e;

  // Block side-band from the gather to the ring and on to the scatter
  typedef logic [LIMB_CTX_W-1:0] limb_ctx_t;

  typedef struct packed {
    limb_ctx_t ctx;
    logic [LAP_W-1:0] laps;
    logic [MAP_W-1:0] wmap;
    logic [LOG_G_W-1:0] log_g;
  } blk_info_t;

  typedef struct packed {
    agt_vrd_req_t req;
    logic [LOG_G_W-1:0] log_g;
    logic [MAP_W-1:0] rmap;
    blk_info_t info;
  } rd_cmd_t;

  typedef agt_coef_t [ROW_COEFS-1:0] blk_t;
  typedef agt_coef_t [SET_COEFS-1:0] set_t;

  // Kind of product on a twiddle lane
  typedef enum logic [1:0] {
    TWID_NONE  = 2'd0,
    TWID_SET   = 2'd1,
    TWID_SEED  = 2'd2,
    TWID_TABLE = 2'd3
  } twid_op_e;

  typedef struct packed {
    twid_op_e   op;
    logic [7:0] index;
  } twid_side_t;

  // Pass of one limb context, in the order agt_twid generates its sets
  typedef struct packed {
    limb_ctx_t ctx;
    logic [PASS_IDX_W-1:0] pass;
  } pass_job_t;

  // Limb job from agt_ntt to agt_twid
  typedef struct packed {
    limb_ctx_t ctx;
    logic inverse;
    agt_logn_t log_n;
    agt_coef_t q;
    agt_mu_t mu;
    logic [QBITS_W-1:0] qbits;
    agt_coef_t root;
  } twid_job_t;

  function automatic limb_ctx_t ctx_next(input limb_ctx_t ctx);
    return (ctx == limb_ctx_t'(LIMB_CONTEXTS - 1)) ? '0 : ctx + 1'b1;
  endfunction

  function automatic logic [PASS_IDX_W-1:0] pass_count(input agt_logn_t log_n);
    if (BANKS > 16 || log_n == 5'd12) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Pass in transform order; the inverse runs the forward list backwards
  function automatic pass_t pass_info(input agt_logn_t log_n, input logic inverse,
                                      input logic [PASS_IDX_W-1:0] index);
    logic [PASS_IDX_W-1:0] count;
    logic [PASS_IDX_W-1:0] forward_index;
    pass_t info;
    count = pass_count(log_n);
    forward_index = inverse ? count - 2'd1 - index : index;
    info.kind = PASS_ROW;
    info.high_bits = log_n - 5'(LOG_ROW_COEFS);
    info.laps = LAP_W'(LOG_ROW_COEFS);
    if (forward_index == count - 2'd1) begin
      info.kind = PASS_ROW;
    end else if (BANKS > 16) begin
      info.kind = PASS_COL;
      info.high_bits = '0;
      info.laps = LAP_W'(log_n - 5'(LOG_ROW_COEFS));
    end else if (forward_index == 2'd0 && count == 2'd3) begin
      info.kind = PASS_COLA;
      info.high_bits = '0;
      info.laps = LAP_W'(log_n - 5'd12);
    end else begin
      info.kind = PASS_COLB;
      info.high_bits = (count == 2'd3) ? log_n - 5'd12 : 5'd0;
      info.laps = LAP_W'(LOG_ROW_COEFS);
    end
    return info;
  endfunction

  // Vectors per block group, as a power of two
  function automatic logic [LOG_G_W-1:0] pass_log_g(input pass_kind_e kind, input agt_logn_t log_n);
    case (kind)
      PASS_COL:  return (log_n > 5'd14) ? LOG_G_W'(log_n - 5'd14) : '0;
      PASS_COLB: return 2'd2;
      default:   return '0;
    endcase
  endfunction

  // Block groups per pass, as a power of two
  function automatic logic [4:0] pass_log_groups(input pass_t info, input agt_logn_t log_n);
    logic [4:0] log_rows;
    log_rows = log_n - 5'(LOG_ROW_COEFS);
    case (info.kind)
      PASS_COL:  return (log_rows > 5'd6) ? 5'd6 : log_rows;
      PASS_COLA: return 5'd6 + 5'(info.laps);
      PASS_COLB: return 5'd4 + info.high_bits;
      default:   return log_rows;
    endcase
  endfunction

  // Lane map of one side. The ring takes lanes rotated by the pass length on
  // the forward read and the inverse write, and in C order otherwise.
  function automatic logic [MAP_W-1:0] pass_map(input pass_kind_e kind,
                                                input logic [LAP_W-1:0] laps, input logic rotated);
    case (kind)
      PASS_ROW:  return 3'd0;
      PASS_COLB: return 3'd1;
      PASS_COLA: return (laps == LAP_W'(1)) ? (rotated ? 3'd2 : 3'd3) : (rotated ? 3'd4 : 3'd5);
      default: begin
        if (!rotated || laps == LAP_W'(LOG_ROW_COEFS)) begin
          return 3'd1;
        end
        return 3'(32'(laps) - 2);
      end
    endcase
  endfunction

  function automatic gamma_e map_gamma(input int unsigned map);
    if (map == 0) begin
      return GAMMA_ROW;
    end
    if (BANKS == 16 && (map == 2 || map == 3)) begin
      return GAMMA_A1;
    end
    if (BANKS == 16 && (map == 4 || map == 5)) begin
      return GAMMA_A2;
    end
    return GAMMA_ID;
  endfunction

  function automatic int unsigned map_rotation(input int unsigned map);
    if (BANKS == 16) begin
      return (map == 2) ? 1 : (map == 4) ? 2 : 0;
    end
    return (map >= 2) ? map + 2 : 0;
  endfunction

  function automatic int unsigned rotate_left(input int unsigned value, input int unsigned amount);
    int unsigned mask;
    mask = ROW_COEFS - 1;
    if (amount == 0) begin
      return value;
    end
    return ((value << amount) | (value >> (LOG_ROW_COEFS - amount))) & mask;
  endfunction

  function automatic int unsigned rotate_right(input int unsigned value, input int unsigned amount);
    return rotate_left(value, (LOG_ROW_COEFS - amount) % LOG_ROW_COEFS);
  endfunction

  // Gathered lane of a C-order lane. The gather delivers {c_low, v, d}.
  function automatic int unsigned gamma_lane(input gamma_e gamma, input int unsigned lane);
    int unsigned laps;
    int unsigned span;
    int unsigned t;
    int unsigned s;
    int unsigned c;
    case (gamma)
      GAMMA_ROW: return ((lane & 3) << (LOG_ROW_COEFS - 2)) | (lane >> 2);
      GAMMA_A1, GAMMA_A2: begin
        laps = (gamma == GAMMA_A1) ? 1 : 2;
        span = 1 << laps;
        t = lane & (span - 1);
        s = (lane >> laps) & ((16 / span) - 1);
        c = lane >> 4;
        return (c << 4) | ((span * s + 5 * t) % 16);
      end
      default:   return lane;
    endcase
  endfunction

  // Bit length of an odd modulus
  function automatic logic [QBITS_W-1:0] qbits_of(input agt_coef_t q);
    logic [QBITS_W-1:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < COEF_W; i++) begin
      if (q[i]) begin
        bits = QBITS_W'(i + 1);
      end
    end
    return bits;
  endfunction

  function automatic logic [7:0] bit_reverse(input logic [7:0] value, input logic [4:0] bits);
    logic [7:0] reversed;
    reversed = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (5'(i) < bits) begin
        reversed[3'(bits-5'(i)-5'd1)] = value[i];
      end
    end
    return reversed;
  endfunction

  // Lap and lane table index of every twiddle set entry
  function automatic int unsigned entry_lap(input int unsigned entry);
    int unsigned lap;
    lap = 0;
    for (int unsigned k = 0; k < LAPS_MAX; k++) begin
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
    for (int unsigned i = 0; i + 1 < LAPS_MAX; i++) begin
      reversed |= ((low >> i) & 1) << (LAPS_MAX - 2 - i);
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

  localparam entry_laps_t TWID_ENTRY_LAP = entry_laps();
  localparam entry_tables_t TWID_ENTRY_TABLE = entry_tables();

endpackage
