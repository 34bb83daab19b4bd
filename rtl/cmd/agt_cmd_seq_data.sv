// Thread data of one sequencer, written when a thread starts
//
// Each thread slot keeps its limb, its table indices, the rows of its buffers
// and its operand addresses. A key switch thread takes them from agt_ksw, and
// every other thread from the phase plan, with operand pointers that advance
// one limb per thread.
module agt_cmd_seq_data
  import agt_pkg::*;
  import agt_cmd_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              phase_i,
    input  logic                                              go_i,
    input  logic          [    THREAD_W-1:0]                  slot_i,
    input  logic          [     COUNT_W-1:0]                  started_i,
    input  logic                                              ksw_job_i,
    input  agt_cmd_prog_e                                     prog_i,
    input  logic          [     COUNT_W-1:0]                  count_i,
    input  logic          [             1:0]                  per_i,
    input  logic                                              by_index_i,
    input  logic          [   BUF_IDX_W-1:0]                  buf_base_i,
    input  agt_row_t                                          part_base_i,
    input  logic          [      LOGN_W-1:0]                  log_rows_i,
    input  logic          [LIMB_BYTES_W-1:0]                  limb_bytes_i,
    input  logic          [     COUNT_W-1:0]                  limb_off_i,
    input  logic          [     COUNT_W-1:0]                  idx_off_i,
    input  agt_addr_t                                         start0_i,
    input  agt_addr_t                                         addr1_i,
    input  agt_addr_t                                         addr2_i,
    input  agt_limb_t                                         ksw_limb_i,
    input  logic          [ TABLE_IDX_W-1:0]                  ksw_table_idx_i,
    input  logic          [ TABLE_IDX_W-1:0]                  ksw_table_idx2_i,
    input  logic                                              ksw_group_last_i,
    input  agt_addr_t     [        MEMS-1:0]                  ksw_addr_i,
    output agt_limb_t     [     THREADS-1:0]                  limb_o,
    output logic          [     THREADS-1:0][TABLE_IDX_W-1:0] table_idx_o,
    output logic          [     THREADS-1:0][TABLE_IDX_W-1:0] table_idx2_o,
    output logic          [     THREADS-1:0]                  group_last_o,
    output agt_row_t      [     THREADS-1:0]                  row_a_o,
    output agt_row_t      [     THREADS-1:0]                  row_b_o,
    output agt_row_t      [     THREADS-1:0]                  row_c_o,
    output agt_addr_t     [     THREADS-1:0][       MEMS-1:0] addr_o
);

  typedef logic [BUF_IDX_W-1:0] buf_idx_t;

  // Buffers of the new thread
  buf_idx_t  slot_offset;
  buf_idx_t  new_buf;
  agt_limb_t new_limb;

  assign new_limb = ksw_job_i ? ksw_limb_i : agt_limb_t'(started_i + limb_off_i);

  always_comb begin
    unique case (per_i)
      2'd0: slot_offset = '0;
      2'd1: slot_offset = buf_idx_t'(slot_i);
      2'd2: slot_offset = buf_idx_t'(slot_i) << 1;
      default: slot_offset = (buf_idx_t'(slot_i) << 1) + buf_idx_t'(slot_i);
    endcase
    if (by_index_i) begin
      new_buf = buf_base_i + buf_idx_t'(started_i);
    end else begin
      new_buf = buf_base_i + slot_offset;
    end
  end

  function automatic agt_row_t buf_row(input agt_row_t base, input buf_idx_t index,
                                       input logic [LOGN_W-1:0] shift);
    return base + (agt_row_t'(index) << shift);
  endfunction

  // Operand pointers
  agt_addr_t ptr0_q;
  agt_addr_t ptr1_q;
  agt_addr_t ptr2_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      ptr0_q <= start0_i;
      ptr1_q <= addr1_i;
      ptr2_q <= addr2_i;
    end else if (go_i) begin
      ptr0_q <= ptr0_q + AXI_ADDR_W'(limb_bytes_i);
      ptr1_q <= ptr1_q + AXI_ADDR_W'(limb_bytes_i);
      ptr2_q <= ptr2_q + AXI_ADDR_W'(limb_bytes_i);
    end
  end

  // Slot data
  always_ff @(posedge clk_i) begin
    if (go_i) begin
      limb_o[slot_i] <= new_limb;
      if (ksw_job_i) begin
        table_idx_o[slot_i] <= ksw_table_idx_i;
      end else if (prog_i inside {PROG_BC_OUTPUT, PROG_BC_OUT_ADD}) begin
        table_idx_o[slot_i] <= ((TABLE_IDX_W'(started_i) + 1'b1) << $clog2(TABLE_RECORD)) +
            TABLE_IDX_W'(idx_off_i);
      end else begin
        table_idx_o[slot_i] <= TABLE_IDX_W'(started_i + idx_off_i);
      end
      table_idx2_o[slot_i] <= ksw_table_idx2_i;
      if (ksw_job_i) begin
        group_last_o[slot_i] <= ksw_group_last_i;
      end else begin
        group_last_o[slot_i] <= (started_i[1:0] == 2'd3) || (started_i + 1'b1 == count_i);
      end
      row_a_o[slot_i] <= buf_row(part_base_i, new_buf, log_rows_i);
      // A partial sum goes to the shared buffer of the thread's parity
      row_b_o[slot_i] <= buf_row(
          part_base_i,
          (prog_i == PROG_BC_OUT_ADD) ? buf_base_i + buf_idx_t'(BCONV_OUT_BUFS + 32'(slot_i[0])) :
                                        new_buf + buf_idx_t'(1),
          log_rows_i
      );
      row_c_o[slot_i] <= buf_row(part_base_i, new_buf + buf_idx_t'(2), log_rows_i);
      addr_o[slot_i] <= ksw_job_i ? ksw_addr_i : {ptr2_q, ptr2_q, ptr2_q, ptr1_q, ptr0_q};
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) go_i |-> (started_i < count_i))
  else $error("agt_cmd_seq_data thread started past the phase's count");
  assert property (@(posedge clk_i) go_i |-> !phase_i)
  else $error("agt_cmd_seq_data thread started while the phase loads");
`endif

endmodule
