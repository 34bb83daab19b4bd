// Geometry and records of the base-conversion unit
package agt_bconv_pkg;

  import agt_pkg::*;

  // Lane geometry
  localparam int unsigned OUTS = 4;
  localparam int unsigned OUT_W = 2;
  localparam int unsigned LANES = AGT_CFG.bconv_lanes;
  localparam int unsigned POSITIONS = LANES / OUTS;
  localparam int unsigned CHUNKS = ROW_COEFS / POSITIONS;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned RECORDS_PER_ROW = ROW_COEFS / TABLE_RECORD;
  localparam int unsigned RECORD_W = (RECORDS_PER_ROW > 1) ? $clog2(RECORDS_PER_ROW) : 1;

  // Inputs per output limb
  localparam int unsigned INPUTS_MAX = 48;
  localparam int unsigned INPUT_W = 6;

  // Accumulator holds 48 products of two 36-bit values
  localparam int unsigned DIGIT_W = 18;
  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam int unsigned ACC_W = PROD_W + 6;

  // Reduction constants
  localparam int unsigned QBITS_W = 6;
  localparam int unsigned RECIP_W = 44;
  localparam int unsigned QUOT_W = 43;
  localparam int unsigned REM_W = COEF_W + 2;

  // Buffer depths in rows
  localparam int unsigned INPUT_ROWS = 4;
  localparam int unsigned WRITE_ROWS = 4;

  typedef logic [INPUT_W-1:0] agt_bconv_input_t;
  typedef logic [OUT_W:0] agt_bconv_outs_t;
  typedef logic [CHUNK_W-1:0] agt_bconv_chunk_t;
  typedef logic [ACC_W-1:0] agt_bconv_acc_t;
  typedef logic [RECIP_W-1:0] agt_bconv_recip_t;
  typedef logic [QBITS_W-1:0] agt_bconv_qbits_t;
  typedef agt_coef_t [POSITIONS-1:0] agt_bconv_coefs_t;
  typedef agt_bconv_acc_t [POSITIONS-1:0] agt_bconv_sums_t;

  // One output limb of a group
  typedef struct packed {
    agt_row_t dst_row;
    agt_coef_t modulus;
    logic [TABLE_IDX_W-1:0] table_idx;
    agt_tag_t tag;
  } agt_bconv_out_t;

  // A group of up to four tasks that share their inputs
  typedef struct packed {
    agt_job_t job;
    agt_row_t src_row;
    agt_row_t table_row;
    agt_logn_t log_n;
    agt_bconv_input_t inputs;
    agt_bconv_outs_t outs;
    agt_bconv_out_t [OUTS-1:0] out;
  } agt_bconv_group_t;

  // Modulus and its reciprocal for the final reduction
  typedef struct packed {
    agt_coef_t modulus;
    agt_bconv_recip_t recip;
    agt_bconv_qbits_t qbits;
  } agt_bconv_red_const_t;

  // Destination of one output row
  typedef struct packed {
    agt_job_t job;
    agt_row_t row;
    agt_rot_t rot;
    logic done;
    logic factor_high;
    agt_tag_t tag;
  } agt_bconv_dest_t;

  // Everything the drain needs of one row position
  typedef struct packed {
    agt_job_t job;
    agt_row_t row;
    logic last;
    logic factor_high;
    agt_bconv_outs_t outs;
    agt_row_t [OUTS-1:0] dst_row;
    agt_tag_t [OUTS-1:0] tag;
    agt_bconv_red_const_t [OUTS-1:0] red;
  } agt_bconv_drain_t;

endpackage
