// Geometry and types of the element-wise unit
package agt_alu_pkg;
  import agt_pkg::*;

  // Lanes and chunks
  localparam int unsigned LANES = AGT_CFG.alu_lanes;
  localparam int unsigned CHUNKS = ROW_COEFS / LANES;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned CHUNK_W = LANES * COEF_W;
  localparam int unsigned QBITS_W = $clog2(COEF_W + 1);

  // Buffers
  localparam int unsigned TASKS = 4;
  localparam int unsigned TASK_PTR_W = $clog2(TASKS) + 1;
  localparam int unsigned IN_ROWS = 4;
  localparam int unsigned IN_ROW_W = $clog2(IN_ROWS);
  localparam int unsigned OUT_ROWS = 6;
  localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS);

  // Operands and constants of a task
  localparam int unsigned OPERANDS = 3;
  localparam int unsigned CONSTS = 3;
  localparam int unsigned OPER_A = 0;
  localparam int unsigned OPER_B = 1;
  localparam int unsigned OPER_C = 2;
  localparam int unsigned TABLE_SUM_W = TABLE_IDX_W + 1;

  // Pull ports of the read streams
  localparam int unsigned PULLS = PULL_PORTS;
  localparam int unsigned PULL_A = 0;
  localparam int unsigned PULL_B = 1;

  typedef agt_coef_t [LANES-1:0] lane_vec_t;
  typedef logic [TASK_PTR_W-2:0] task_idx_t;
  typedef logic [IN_ROW_W-1:0] in_row_t;
  typedef logic [QBITS_W-1:0] qbits_t;

  // Task as the read issuer and the feeder keep it
  typedef struct packed {
    agt_job_t job;
    agt_alu_op_e op;
    agt_logn_t log_n;
    agt_row_t [OPERANDS-1:0] src_row;
    logic [OPERANDS-1:0] streamed;
    agt_row_t table_row;
    logic [TABLE_IDX_W-1:0] table_idx;
  } issue_info_t;

  typedef struct packed {
    agt_job_t job;
    agt_tag_t tag;
    agt_alu_op_e op;
    agt_coef_t q;
    agt_mu_t mu;
    qbits_t qbits;
    agt_row_t dst_row;
    agt_sel_t dst_sel;
    agt_sel_t [PULLS-1:0] pull;
    logic [OPERANDS-1:0] streamed;
    logic [OPERANDS-1:0] on_b;
  } feed_info_t;

  typedef struct packed {
    issue_info_t issue;
    feed_info_t  feed;
  } task_entry_t;

  // Arithmetic control that travels with a chunk
  typedef struct packed {
    agt_alu_op_e op;
    agt_coef_t q;
    agt_mu_t mu;
    qbits_t qbits;
    agt_coef_t [CONSTS-1:0] consts;
    logic drop;
  } arith_t;

  // Control left after the first multiply
  typedef struct packed {
    logic subtract;
    agt_coef_t q;
    agt_mu_t mu;
    qbits_t qbits;
    agt_coef_t factor;
    logic drop;
  } arith_late_t;

  typedef struct packed {
    arith_late_t ctl;
    lane_vec_t   addend;
  } first_side_t;

  // One row of results and where it goes
  typedef struct packed {
    agt_job_t job;
    agt_tag_t tag;
    agt_row_t addr;
    agt_rot_t rot;
    logic stream;
    agt_sid_t sid;
    logic last;
  } row_wr_t;

  // Landing of a read response
  typedef struct packed {
    logic constant;
    logic [1:0] index;
    task_idx_t entry;
    in_row_t slot;
    logic row_last;
    logic [LOG_ROW_COEFS-1:0] lane;
  } landing_t;

  // Operands read per row, bit OPER_A first
  function automatic logic [OPERANDS-1:0] operand_mask(input agt_alu_op_e op);
    case (op)
      ALU_ADD, ALU_SUB, ALU_MUL, ALU_RESCALE, ALU_MODSWITCH: return 3'b011;
      ALU_MAC: return 3'b111;
      default: return 3'b001;
    endcase
  endfunction

  // Table values read per task, bit k for value table_idx + 64k
  function automatic logic [CONSTS-1:0] const_mask(input agt_alu_op_e op);
    case (op)
      ALU_MULC: return 3'b001;
      ALU_ADDC: return 3'b010;
      ALU_MULADDC: return 3'b110;
      ALU_RED: return 3'b010;
      ALU_RESCALE: return 3'b001;
      ALU_MODSWITCH: return 3'b101;
      default: return 3'b000;
    endcase
  endfunction

  // Bit length of an odd modulus
  function automatic qbits_t qbits_of(input agt_coef_t q);
    qbits_t bits;
    bits = '0;
    for (int unsigned i = 0; i < COEF_W; i++) begin
      if (q[i]) begin
        bits = QBITS_W'(i + 1);
      end
    end
    return bits;
  endfunction

  // Lowest set bit of a three-bit mask
  function automatic logic [1:0] lowest_index(input logic [2:0] mask);
    if (mask[0]) begin
      return 2'd0;
    end else if (mask[1]) begin
      return 2'd1;
    end else if (mask[2]) begin
      return 2'd2;
    end
    return 2'd0;
  endfunction

endpackage
