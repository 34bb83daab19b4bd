// Constants and records shared by the agt_cmd submodules
package agt_cmd_pkg;

  import agt_pkg::*;

  // Limb buffers of one NTT or INTT job, used round robin
  localparam int unsigned NBUF = 4;
  localparam int unsigned BUF_W = $clog2(NBUF);

  // Scratchpad pages
  localparam int unsigned PAGE_SHIFT = 4;
  localparam int unsigned PAGE_ROWS = 1 << PAGE_SHIFT;
  localparam int unsigned PAGES = AGT_CFG.bank_depth / PAGE_ROWS;
  localparam int unsigned PAGE_W = $clog2(PAGES + 1);

  // Limb buffers are aligned to min(R, 64) rows, at most four pages
  localparam int unsigned ALIGN_LOG2_MAX = 2;

  // Descriptor words 0 to 6, kept for dispatch; STATUS is never read back
  localparam int unsigned DESC_W = 448;

  // Limb counters and byte spans
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LIMB_BYTES_W = 20;
  localparam int unsigned SPAN_W = 28;

  // A dispatched job as handed to its sequencer
  typedef struct packed {
    agt_ctx_t ctx;
    agt_slot_t slot;
    agt_epoch_t epoch;
    agt_task_op_e op;
    logic [COUNT_W-1:0] limbs;
    agt_logn_t log_n;
    agt_addr_t src_addr;
    agt_addr_t dst_addr;
    agt_addr_t desc_addr;
    agt_row_t part_base;
  } agt_cmd_job_t;

  // The end of a job as reported by its sequencer
  typedef struct packed {
    agt_ctx_t ctx;
    agt_slot_t slot;
    agt_addr_t desc_addr;
    agt_status_t status;
    agt_addr_t fault_addr;
  } agt_cmd_end_t;

  // A status write-back that has come back, towards the context table
  typedef struct packed {
    agt_ctx_t ctx;
    logic [7:0] code;
    logic [7:0] cause;
    agt_addr_t fault_addr;
    agt_addr_t desc_addr;
    logic err;
  } agt_cmd_finish_t;

endpackage
