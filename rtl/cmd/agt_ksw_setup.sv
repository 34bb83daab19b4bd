// Geometry of a key switch job and its operand overlap check
//
// From the held job fields we derive, one small add or compare per stage, the
// digit and key strides, the record of the ModDown constants and the byte
// range of every operand. The overlap of the operand pairs that must be
// disjoint is ready KSW_SETUP_CYCLES cycles after the job fields are loaded,
// and the last block of each operand bounds its prefetch.
module agt_ksw_setup
  import agt_pkg::*;
  import agt_cmd_pkg::*;
(
    input  logic                            clk_i,
    input  agt_cmd_job_t                    job_i,
    output logic         [   KSW_NUM_W-1:0] limbs_ext_o,
    output logic         [   KSW_NUM_W-1:0] key_limbs_o,
    output logic         [   KSW_NUM_W-1:0] q_less_l_o,
    output logic         [   KSW_NUM_W-1:0] stride_o,
    output logic         [   KSW_NUM_W-1:0] key_stride2_o,
    output logic         [   KSW_NUM_W-1:0] key_stride4_o,
    output logic         [   KSW_NUM_W-1:0] key_stride6_o,
    output logic         [   KSW_NUM_W-1:0] down_o,
    output agt_addr_t    [KSW_OPERANDS-1:0] last_o,
    output logic                            overlap_o
);

  localparam int unsigned NUM_W = KSW_NUM_W;
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned PAIRS = 10;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NUM_W-1:0] num_t;
  typedef logic [END_W-1:0] end_t;


  count_t limbs;
  count_t alpha;
  count_t q_limbs;
  count_t p_limbs;

  assign limbs   = job_i.limbs;
  assign alpha   = job_i.alpha;
  assign q_limbs = job_i.q_limbs;
  assign p_limbs = job_i.p_limbs;

  // Setup stage 1
  num_t alpha2_q;
  num_t alpha3_q;
  num_t qk_q;
  num_t lk_q;
  num_t q_less_l_q;

  always_ff @(posedge clk_i) begin
    alpha2_q <= num_t'(alpha) << 1;
    alpha3_q <= num_t'(alpha) + (num_t'(alpha) << 1);
    qk_q <= num_t'(q_limbs) + num_t'(p_limbs);
    lk_q <= num_t'(limbs) + num_t'(p_limbs);
    q_less_l_q <= num_t'(q_limbs) - num_t'(limbs);
  end

  // Setup stage 2
  logic [2:0] digits_q;
  logic [2:0] dnum_q;
  num_t stride_q;
  num_t qk2_q;
  num_t qk4_q;
  num_t qk6_q;
  num_t lk2_q;

  always_ff @(posedge clk_i) begin
    digits_q <= 3'd1 + 3'(num_t'(limbs) > num_t'(alpha)) + 3'(num_t'(limbs) > alpha2_q) +
        3'(num_t'(limbs) > alpha3_q);
    dnum_q <= 3'd1 + 3'(num_t'(q_limbs) > num_t'(alpha)) + 3'(num_t'(q_limbs) > alpha2_q) +
        3'(num_t'(q_limbs) > alpha3_q);
    stride_q <= lk_q + 1'b1;
    qk2_q <= qk_q << 1;
    qk4_q <= qk_q << 2;
    qk6_q <= (qk_q << 1) + (qk_q << 2);
    lk2_q <= lk_q << 1;
  end

  // Setup stage 3
  num_t stride3_q;
  num_t key_limbs_q;

  always_ff @(posedge clk_i) begin
    stride3_q <= stride_q + (stride_q << 1);
    unique case (dnum_q)
      3'd1: key_limbs_q <= qk2_q;
      3'd2: key_limbs_q <= qk4_q;
      3'd3: key_limbs_q <= qk6_q;
      default: key_limbs_q <= qk_q << 3;
    endcase
  end

  // Setup stage 4, byte spans
  num_t down_q;
  logic [SPAN_W-1:0] span_source_q;
  logic [SPAN_W-1:0] span_table_q;
  logic [SPAN_W-1:0] span_key_q;
  logic [SPAN_W-1:0] span_work_q;

  always_ff @(posedge clk_i) begin
    unique case (digits_q)
      3'd1: down_q <= stride_q;
      3'd2: down_q <= stride_q << 1;
      3'd3: down_q <= stride3_q;
      default: down_q <= stride_q << 2;
    endcase
    span_source_q <= limb_span(num_t'(limbs), job_i.log_n);
    span_table_q  <= limb_span(num_t'(job_i.table_limbs), job_i.log_n);
    span_key_q    <= limb_span(key_limbs_q, job_i.log_n);
    span_work_q   <= limb_span(lk2_q, job_i.log_n);
  end

  // Setup stage 5, operand ends
  end_t [KSW_OPERANDS-1:0] start_q;
  end_t [KSW_OPERANDS-1:0] end_q;

  always_ff @(posedge clk_i) begin
    start_q[KSW_OPER_SOURCE] <= end_t'(job_i.addr0);
    start_q[KSW_OPER_TABLE] <= end_t'(job_i.addr1);
    start_q[KSW_OPER_DEST0] <= end_t'(job_i.addr2);
    start_q[KSW_OPER_DEST1] <= end_t'(job_i.addr3);
    start_q[KSW_OPER_KEY] <= end_t'(job_i.addr4);
    start_q[KSW_OPER_WORK] <= end_t'(job_i.addr5);
    end_q[KSW_OPER_SOURCE] <= end_t'(job_i.addr0) + end_t'(span_source_q);
    end_q[KSW_OPER_TABLE] <= end_t'(job_i.addr1) + end_t'(span_table_q);
    end_q[KSW_OPER_DEST0] <= end_t'(job_i.addr2) + end_t'(span_source_q);
    end_q[KSW_OPER_DEST1] <= end_t'(job_i.addr3) + end_t'(span_source_q);
    end_q[KSW_OPER_KEY] <= end_t'(job_i.addr4) + end_t'(span_key_q);
    end_q[KSW_OPER_WORK] <= end_t'(job_i.addr5) + end_t'(span_work_q);
  end

  // Setup stage 6, compares and last blocks
  localparam logic [PAIRS-1:0][5:0] PAIR_OPERS = '{
      {KSW_OPER_WORK, KSW_OPER_SOURCE},
      {KSW_OPER_WORK, KSW_OPER_TABLE},
      {KSW_OPER_WORK, KSW_OPER_KEY},
      {KSW_OPER_WORK, KSW_OPER_DEST0},
      {KSW_OPER_WORK, KSW_OPER_DEST1},
      {KSW_OPER_DEST0, KSW_OPER_DEST1},
      {KSW_OPER_DEST0, KSW_OPER_KEY},
      {KSW_OPER_DEST0, KSW_OPER_TABLE},
      {KSW_OPER_DEST1, KSW_OPER_KEY},
      {KSW_OPER_DEST1, KSW_OPER_TABLE}
  };

  logic [PAIRS-1:0] below_q;
  logic [PAIRS-1:0] above_q;
  agt_addr_t [KSW_OPERANDS-1:0] last_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PAIRS; p++) begin
      below_q[p] <= start_q[PAIR_OPERS[p][5:3]] < end_q[PAIR_OPERS[p][2:0]];
      above_q[p] <= start_q[PAIR_OPERS[p][2:0]] < end_q[PAIR_OPERS[p][5:3]];
    end
    for (int unsigned o = 0; o < KSW_OPERANDS; o++) begin
      last_q[o] <= AXI_ADDR_W'(end_q[o] - end_t'(BLOCK_BYTES));
    end
  end

  // Setup stage 7
  logic overlap_q;

  always_ff @(posedge clk_i) begin
    overlap_q <= |(below_q & above_q);
  end

  assign limbs_ext_o = lk_q;
  assign key_limbs_o = qk_q;
  assign q_less_l_o = q_less_l_q;
  assign stride_o = stride_q;
  assign key_stride2_o = qk2_q;
  assign key_stride4_o = qk4_q;
  assign key_stride6_o = qk6_q;
  assign down_o = down_q;
  assign last_o = last_q;
  assign overlap_o = overlap_q;

  // The job's identity and the sequencer's fields are not needed here
  logic unused_job;
  assign unused_job = ^{job_i.ctx, job_i.slot, job_i.epoch, job_i.opcode, job_i.eval,
                        job_i.galois, job_i.in_bufs, job_i.desc_addr, job_i.part_base};

endmodule
