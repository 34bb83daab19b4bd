// Plan of a job for its sequencer
//
// From the dispatched job we derive, over three setup cycles, the byte size of
// a limb, the last block of each operand and the rows of the shared buffers.
// At the start of each phase the phase's program, thread count, ring width and
// buffer layout are loaded, so the sequencer's thread start reads registers only.
// A BCONV of more than BCONV_SLICE source limbs repeats its source and output
// phases once per slice, and every output phase after the first adds the
// partial sum already in the destination.
module agt_cmd_plan
  import agt_pkg::*;
  import agt_cmd_pkg::*;
(
    input  logic                             clk_i,
    input  agt_cmd_job_t                     job_i,
    input  logic          [     PHASE_W-1:0] phase_i,
    input  logic                             span_i,
    input  logic                             trim_i,
    input  logic                             bounds_i,
    input  logic                             load_i,
    output logic          [      LOGN_W-1:0] log_rows_o,
    output logic          [LIMB_BYTES_W-1:0] limb_bytes_o,
    output agt_addr_t                        end0_o,
    output agt_addr_t                        end1_o,
    output agt_addr_t                        end2_o,
    output agt_addr_t                        start0_o,
    output agt_row_t                         row_table_o,
    output agt_row_t                         row_last_o,
    output agt_row_t                         row_source_o,
    output agt_alu_op_e                      sub_main_o,
    output agt_alu_op_e                      sub_last_o,
    output agt_cmd_prog_e                    prog_o,
    output logic          [     COUNT_W-1:0] count_o,
    output logic          [      THREAD_W:0] width_o,
    output logic          [             1:0] per_o,
    output logic                             by_index_o,
    output logic          [   BUF_IDX_W-1:0] buf_base_o,
    output logic          [     COUNT_W-1:0] limb_off_o,
    output logic          [     COUNT_W-1:0] idx_off_o,
    output logic          [     COUNT_W-1:0] bconv_count_o,
    output logic          [     PHASE_W-1:0] next_phase_o,
    output logic                             overlap_o,
    output logic                             last_o
);


  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BUF_IDX_W-1:0] buf_idx_t;

  function automatic agt_row_t buf_row(input agt_row_t base, input buf_idx_t index,
                                       input logic [LOGN_W-1:0] shift);
    return base + (agt_row_t'(index) << shift);
  endfunction

  // Geometry of the job
  logic [LIMB_BYTES_W-1:0] limb_bytes_q;
  logic [SPAN_W-1:0] span0_q;
  logic [SPAN_W-1:0] span1_q;
  logic [SPAN_W-1:0] span2_q;
  logic [SPAN_W-1:0] last_off_q;
  agt_addr_t end0_q;
  agt_addr_t end1_q;
  agt_addr_t end2_q;
  agt_addr_t last0_q;
  agt_row_t row_table_q;
  agt_row_t row_last_q;
  agt_row_t row_source_q;
  agt_alu_op_e sub_main_q;
  agt_alu_op_e sub_last_q;
  count_t limbs_less_one;

  assign log_rows_o = job_i.log_n - LOGN_W'(LOG_ROW_COEFS);
  assign limbs_less_one = job_i.limbs - 1'b1;

  // Slices of a BCONV, the running one and the first limb and address of the next
  localparam int unsigned SLICE_SHIFT = $clog2(BCONV_SLICE);

  count_t slice_base_q;
  count_t slice_next_q;
  agt_addr_t slice_addr_q;
  logic sliced;
  count_t slice_left;
  count_t slice_count;
  count_t run_left;
  count_t run_count;
  logic bconv_source;
  logic bconv_output;

  assign sliced = (job_i.limbs > count_t'(BCONV_SLICE));
  assign slice_left = job_i.limbs - slice_next_q;
  assign slice_count = (slice_left > count_t'(BCONV_SLICE)) ? count_t'(BCONV_SLICE) : slice_left;
  assign run_left = job_i.limbs - slice_base_q;
  assign run_count = (run_left > count_t'(BCONV_SLICE)) ? count_t'(BCONV_SLICE) : run_left;
  assign bconv_source = load_i && (job_i.opcode == OP_BCONV) && (phase_i == PHASE_W'(1));
  assign bconv_output = (job_i.opcode == OP_BCONV) && (phase_i == PHASE_W'(2));


  // Phase parameters
  logic last_phase_q;
  agt_cmd_prog_e prog_q;
  count_t count_q;
  logic [THREAD_W:0] width_q;
  logic [1:0] per_q;
  logic by_index_q;
  buf_idx_t buf_base_q;
  count_t limb_off_q;
  count_t idx_off_q;
  count_t bconv_count_q;

  agt_cmd_prog_e phase_prog;
  count_t phase_count;
  logic [THREAD_W:0] phase_width;
  logic [1:0] phase_per;
  logic phase_by_index;
  buf_idx_t phase_buf_base;
  count_t phase_limb_off;
  count_t phase_idx_off;
  logic phase_last;

  always_comb begin
    phase_prog = PROG_NTT;
    phase_count = job_i.limbs;
    phase_width = (THREAD_W + 1)'(3);
    phase_per = 2'd2;
    phase_by_index = 1'b0;
    phase_buf_base = '0;
    phase_limb_off = '0;
    phase_idx_off = '0;
    phase_last = 1'b1;
    unique case (job_i.opcode)
      OP_NTT, OP_INTT: begin
        phase_prog  = (job_i.opcode == OP_NTT) ? PROG_NTT : PROG_INTT;
        phase_width = (THREAD_W + 1)'(4);
        phase_per   = 2'd1;
      end
      OP_ADD, OP_SUB, OP_MUL: begin
        phase_prog = PROG_ALU2;
      end
      OP_MAC: begin
        phase_prog = PROG_MAC;
        phase_per  = 2'd3;
      end
      OP_AUTOMORPH: begin
        phase_prog = PROG_AUTO;
      end
      OP_RESCALE, OP_MODSWITCH: begin
        if (phase_i == '0) begin
          phase_prog = job_i.eval ? PROG_RS_LAST_EVAL : PROG_RS_LAST;
          phase_count = count_t'(1);
          phase_width = (THREAD_W + 1)'(1);
          phase_per = 2'd0;
          phase_limb_off = limbs_less_one;
          phase_idx_off = limbs_less_one;
          phase_last = 1'b0;
        end else begin
          phase_prog = job_i.eval ? PROG_RS_LIMB_EVAL : PROG_RS_LIMB;
          phase_count = limbs_less_one;
          phase_buf_base = buf_idx_t'(2);
        end
      end
      OP_BCONV: begin
        phase_by_index = 1'b1;
        phase_per = 2'd1;
        phase_width = (THREAD_W + 1)'(4);
        if (phase_i == '0) begin
          phase_prog  = PROG_BC_TABLE;
          phase_count = count_t'(job_i.table_limbs);
          phase_last  = 1'b0;
        end else if (phase_i == PHASE_W'(1)) begin
          phase_prog = PROG_BC_SOURCE;
          phase_count = slice_count;
          phase_buf_base = buf_idx_t'(job_i.table_limbs);
          phase_limb_off = job_i.galois[7:0] + slice_next_q;
          phase_idx_off = slice_next_q;
          phase_last = 1'b0;
        end else begin
          phase_prog = (slice_base_q == '0) ? PROG_BC_OUTPUT : PROG_BC_OUT_ADD;
          phase_count = job_i.alpha;
          phase_width = (THREAD_W + 1)'(BCONV_OUT_BUFS);
          phase_by_index = 1'b0;
          phase_buf_base = buf_idx_t'(job_i.table_limbs) +
              (sliced ? buf_idx_t'(BCONV_SLICE) : buf_idx_t'(job_i.limbs));
          phase_limb_off = job_i.galois[15:8];
          phase_idx_off = slice_base_q;
          phase_last = (run_left <= count_t'(BCONV_SLICE));
        end
      end
      default: begin
        phase_count = '0;
      end
    endcase
  end

  // Phase parameters
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      prog_q <= phase_prog;
      count_q <= phase_count;
      width_q <= phase_width;
      per_q <= phase_per;
      by_index_q <= phase_by_index;
      buf_base_q <= phase_buf_base;
      limb_off_q <= phase_limb_off;
      idx_off_q <= phase_idx_off;
      last_phase_q <= phase_last;
      bconv_count_q <= bconv_output ? run_count : job_i.limbs;
    end
  end

  // The next slice's first limb and source address move on as its source phase loads
  always_ff @(posedge clk_i) begin
    if (span_i) begin
      slice_base_q <= '0;
      slice_next_q <= '0;
    end else if (bconv_source) begin
      slice_base_q <= slice_next_q;
      slice_next_q <= slice_next_q + count_t'(BCONV_SLICE);
    end
    if (bounds_i) begin
      slice_addr_q <= job_i.addr0;
    end else if (bconv_source) begin
      slice_addr_q <= slice_addr_q + (AXI_ADDR_W'(limb_bytes_q) << SLICE_SHIFT);
    end
  end

  // A BCONV destination must not meet its source or table, since slices read
  // the source after the first partial sums are stored
  assign overlap_o = (job_i.opcode == OP_BCONV) &&
      (((job_i.addr2 <= end0_q) && (job_i.addr0 <= end2_q)) ||
       ((job_i.addr2 <= end1_q) && (job_i.addr1 <= end2_q)));

  // Output phases return to the source phase of the next slice
  assign next_phase_o = bconv_output ? PHASE_W'(1) : phase_i + 1'b1;

  always_comb begin
    if ((job_i.opcode inside {OP_RESCALE, OP_MODSWITCH}) && (phase_i == '0)) begin
      start0_o = last0_q;
    end else if (job_i.opcode == OP_BCONV) begin
      start0_o = slice_addr_q;
    end else begin
      start0_o = job_i.addr0;
    end
  end

  // Geometry, one add per cycle during setup
  count_t span1_count;
  count_t span2_count;

  always_comb begin
    unique case (job_i.opcode)
      OP_ADD, OP_SUB, OP_MUL, OP_MAC: span1_count = job_i.limbs;
      OP_RESCALE, OP_MODSWITCH, OP_BCONV: span1_count = count_t'(job_i.table_limbs);
      default: span1_count = count_t'(1);
    endcase
    unique case (job_i.opcode)
      OP_RESCALE, OP_MODSWITCH: span2_count = limbs_less_one;
      OP_BCONV: span2_count = job_i.alpha;
      default: span2_count = job_i.limbs;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (span_i) begin
      limb_bytes_q <= LIMB_BYTES_W'(9) << (job_i.log_n - 1'b1);
      span0_q <= limb_span(KSW_NUM_W'(job_i.limbs), job_i.log_n);
      span1_q <= limb_span(KSW_NUM_W'(span1_count), job_i.log_n);
      span2_q <= limb_span(KSW_NUM_W'(span2_count), job_i.log_n);
      last_off_q <= limb_span(KSW_NUM_W'(limbs_less_one), job_i.log_n);
      row_table_q <= job_i.part_base;
      row_last_q <= buf_row(job_i.part_base, buf_idx_t'(1), log_rows_o);
      row_source_q <= buf_row(job_i.part_base, buf_idx_t'(job_i.table_limbs), log_rows_o);
      unique case (job_i.opcode)
        OP_SUB: sub_main_q <= ALU_SUB;
        OP_MUL: sub_main_q <= ALU_MUL;
        OP_RESCALE: sub_main_q <= ALU_RESCALE;
        OP_MODSWITCH: sub_main_q <= ALU_MODSWITCH;
        default: sub_main_q <= ALU_ADD;
      endcase
      sub_last_q <= (job_i.opcode == OP_MODSWITCH) ? ALU_MULADDC : ALU_ADDC;
    end
    if (trim_i) begin
      span0_q <= span0_q - SPAN_W'(BLOCK_BYTES);
      span1_q <= span1_q - SPAN_W'(BLOCK_BYTES);
      span2_q <= span2_q - SPAN_W'(BLOCK_BYTES);
    end
    if (bounds_i) begin
      end0_q  <= job_i.addr0 + AXI_ADDR_W'(span0_q);
      end1_q  <= job_i.addr1 + AXI_ADDR_W'(span1_q);
      end2_q  <= job_i.addr2 + AXI_ADDR_W'(span2_q);
      last0_q <= job_i.addr0 + AXI_ADDR_W'(last_off_q);
    end
  end

  // The job's identity and status address are the sequencer's, the rest is agt_ksw's
  logic unused_job;
  assign unused_job = ^{job_i.ctx, job_i.slot, job_i.epoch, job_i.desc_addr, job_i.q_limbs,
                        job_i.p_limbs, job_i.in_bufs, job_i.addr3, job_i.addr4, job_i.addr5};

  assign limb_bytes_o = limb_bytes_q;
  assign end0_o = end0_q;
  assign end1_o = end1_q;
  assign end2_o = end2_q;
  assign row_table_o = row_table_q;
  assign row_last_o = row_last_q;
  assign row_source_o = row_source_q;
  assign sub_main_o = sub_main_q;
  assign sub_last_o = sub_last_q;
  assign prog_o = prog_q;
  assign count_o = count_q;
  assign width_o = width_q;
  assign per_o = per_q;
  assign by_index_o = by_index_q;
  assign buf_base_o = buf_base_q;
  assign limb_off_o = limb_off_q;
  assign idx_off_o = idx_off_q;
  assign bconv_count_o = bconv_count_q;
  assign last_o = last_phase_q;

endmodule
