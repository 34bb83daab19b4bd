// Base-conversion unit, z_j = sum over i of y_i * f_ij mod p_j
//
// Tasks are gathered into groups of up to four output limbs that share their
// input limbs. For every row position the unit reads each input row once, and
// the MAC array multiplies it, one chunk of POSITIONS coefficients per cycle,
// by the factors of all four outputs and accumulates the products without
// reducing them. After the last input each output row is reduced once and
// written. Two group banks let the table rows and reciprocals of the next group
// load while the current one runs, so groups follow each other without a gap.
module agt_bconv
  import agt_pkg::*;
  import agt_bconv_pkg::*;
#(
    parameter type task_t   = agt_task_t,
    parameter type done_t   = agt_done_t,
    parameter type rd_req_t = agt_vrd_req_t,
    parameter type rd_rsp_t = agt_vrd_rsp_t,
    parameter type wr_req_t = agt_vwr_req_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic    [SEQS-1:0] task_valid_i,
    output logic    [SEQS-1:0] task_ready_o,
    input  task_t   [SEQS-1:0] task_i,
    output logic               done_valid_o,
    input  logic               done_ready_i,
    output done_t              done_o,
    output logic               rd_req_valid_o,
    input  logic               rd_req_ready_i,
    output rd_req_t            rd_req_o,
    input  logic               rd_rsp_valid_i,
    input  rd_rsp_t            rd_rsp_i,
    output logic               wr_req_valid_o,
    input  logic               wr_req_ready_i,
    output wr_req_t            wr_req_o
);

  localparam int unsigned BANKS_G = 2;
  localparam int unsigned IN_PTR_W = $clog2(INPUT_ROWS);
  localparam int unsigned IN_CNT_W = $clog2(INPUT_ROWS + 1);
  localparam int unsigned ROW_SLOT_W = $clog2(WRITE_ROWS);
  localparam int unsigned RECORD_SHIFT = $clog2(TABLE_RECORD);
  localparam int unsigned OFFSET_W = $clog2(TABLE_RECORD);

  typedef struct packed {
    logic factors;
    logic bank;
    logic [OUT_W-1:0] out;
    logic [RECORD_W-1:0] record;
    logic [OFFSET_W-1:0] offset;
  } rd_tag_t;

  typedef struct packed {
    logic [ROW_SLOT_W-1:0] slot;
    agt_bconv_chunk_t chunk;
  } red_side_t;

  // Group intake
  logic group_valid;
  logic group_ready;
  agt_bconv_group_t group_in;

  agt_bconv_intake #(
      .task_t(task_t)
  ) u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .task_valid_i (task_valid_i),
      .task_ready_o (task_ready_o),
      .task_i       (task_i),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready),
      .group_o      (group_in)
  );

  // Group banks
  logic fill_ptr_q;
  logic [BANKS_G-1:0] bank_full_q;
  logic [BANKS_G-1:0] bank_ready;
  logic [BANKS_G-1:0] recip_done_q;
  logic [BANKS_G-1:0] table_pending_q;
  logic [BANKS_G-1:0] input_pending_q;
  logic [BANKS_G-1:0][OUT_W:0] table_wait_q;
  agt_bconv_group_t [BANKS_G-1:0] group_q;
  agt_row_t [BANKS_G-1:0] rows_q;
  agt_row_t [BANKS_G-1:0][OUTS-1:0] table_addr_q;
  agt_rot_t [BANKS_G-1:0][OUTS-1:0] table_rot_q;
  logic [BANKS_G-1:0][OUTS-1:0][RECORD_W-1:0] table_record_q;
  logic [BANKS_G-1:0][OUTS-1:0][OFFSET_W-1:0] table_offset_q;
  agt_coef_t [OUTS-1:0][INPUTS_MAX-1:0] factor_q[BANKS_G];
  agt_bconv_red_const_t [BANKS_G-1:0][OUTS-1:0] red_q;
  logic fill;

  assign group_ready = !bank_full_q[fill_ptr_q];
  assign fill = group_valid && group_ready;

  // Factor check, a cycle behind each table row
  logic check_valid_q;
  logic check_bank_q;
  logic [OUT_W-1:0] check_out_q;
  logic check_high;
  logic [BANKS_G-1:0] factor_high_q;

  for (genvar b = 0; b < BANKS_G; b++) begin : g_bank_ready
    assign bank_ready[b] = bank_full_q[b] && recip_done_q[b] && table_wait_q[b] == '0 &&
        !(check_valid_q && check_bank_q == 1'(b));
  end

  // Table rows of the group, counted from the start of the table
  agt_row_t fill_rows;
  agt_row_t [OUTS-1:0] fill_table_row;

  assign fill_rows = agt_row_t'(1) << (group_in.log_n - LOGN_W'(LOG_ROW_COEFS));

  for (genvar j = 0; j < OUTS; j++) begin : g_fill_table
    assign fill_table_row[j] = agt_row_t'(group_in.out[j].table_idx >> LOG_ROW_COEFS);
  end

  always_ff @(posedge clk_i) begin
    if (fill) begin
      group_q[fill_ptr_q] <= group_in;
      rows_q[fill_ptr_q]  <= fill_rows;
      for (int unsigned j = 0; j < OUTS; j++) begin
        table_addr_q[fill_ptr_q][j] <= group_in.table_row + fill_table_row[j];
        table_rot_q[fill_ptr_q][j] <= agt_row_skew(fill_table_row[j] & (fill_rows - 1'b1));
        table_record_q[fill_ptr_q][j] <= RECORD_W'(group_in.out[j].table_idx >> RECORD_SHIFT);
        table_offset_q[fill_ptr_q][j] <= OFFSET_W'(group_in.out[j].table_idx);
      end
    end
  end

  // Reciprocals, one bank at a time
  logic recip_ptr_q;
  logic recip_busy_q;
  logic [OUTS-1:0] recip_done;
  logic recip_start;
  agt_bconv_recip_t [OUTS-1:0] recip;
  agt_bconv_qbits_t [OUTS-1:0] recip_qbits;
  logic [OUTS-1:0] unused_recip_busy;
  agt_coef_t [OUTS-1:0] recip_modulus;

  assign recip_start = !recip_busy_q && bank_full_q[recip_ptr_q] && !recip_done_q[recip_ptr_q];

  // Unused outputs repeat output 0, so every divider sees a valid modulus
  for (genvar j = 0; j < OUTS; j++) begin : g_recip
    assign recip_modulus[j] = ((OUT_W + 1)'(j) < group_q[recip_ptr_q].outs) ?
        group_q[recip_ptr_q].out[j].modulus : group_q[recip_ptr_q].out[0].modulus;

    agt_bconv_recip u_recip (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (recip_start),
        .modulus_i(recip_modulus[j]),
        .busy_o   (unused_recip_busy[j]),
        .done_o   (recip_done[j]),
        .recip_o  (recip[j]),
        .qbits_o  (recip_qbits[j])
    );
  end

  // The dividers run in step, so divider 0 speaks for all
  logic unused_recip_done;

  assign unused_recip_done = ^{recip_done[OUTS-1:1], unused_recip_busy};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_ptr_q  <= 1'b0;
      recip_busy_q <= 1'b0;
    end else begin
      if (recip_start) begin
        recip_busy_q <= 1'b1;
      end else if (recip_done[0]) begin
        recip_busy_q <= 1'b0;
        recip_ptr_q  <= !recip_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_done[0]) begin
      for (int unsigned j = 0; j < OUTS; j++) begin
        red_q[recip_ptr_q][j].modulus <= group_q[recip_ptr_q].out[j].modulus;
        red_q[recip_ptr_q][j].recip   <= recip[j];
        red_q[recip_ptr_q][j].qbits   <= recip_qbits[j];
      end
    end
  end

  // Read requests: table rows first, then input rows within the credit
  logic table_ptr_q;
  logic [OUT_W-1:0] table_out_q;
  logic input_ptr_q;
  agt_row_t input_row_q;
  agt_bconv_input_t input_idx_q;
  agt_row_t input_offset_q;
  logic [IN_CNT_W-1:0] input_used_q;
  logic table_cand;
  logic input_cand;
  logic req_load;
  logic req_valid_q;
  rd_req_t req_q;
  rd_tag_t req_tag_q;
  logic rd_take;
  logic table_last;
  logic input_last_idx;
  logic input_last_row;
  logic input_pop;

  assign table_cand = table_pending_q[table_ptr_q];
  assign input_cand = input_pending_q[input_ptr_q] && input_used_q != IN_CNT_W'(INPUT_ROWS);
  assign req_load = (!req_valid_q || rd_take) && (table_cand || input_cand);
  assign rd_take = rd_req_valid_o && rd_req_ready_i;
  assign table_last = {1'b0, table_out_q} == group_q[table_ptr_q].outs - 1'b1;
  assign input_last_idx = input_idx_q == group_q[input_ptr_q].inputs - 1'b1;
  assign input_last_row = input_row_q == rows_q[input_ptr_q] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ptr_q <= 1'b0;
      table_out_q <= '0;
      input_ptr_q <= 1'b0;
      input_row_q <= '0;
      input_idx_q <= '0;
      input_offset_q <= '0;
      input_used_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (rd_take) begin
        req_valid_q <= 1'b0;
      end

      if (req_load && table_cand) begin
        table_out_q <= table_last ? '0 : table_out_q + 1'b1;
        if (table_last) begin
          table_ptr_q <= !table_ptr_q;
        end
      end

      if (req_load && !table_cand) begin
        if (input_last_idx) begin
          input_idx_q <= '0;
          input_row_q <= input_last_row ? '0 : input_row_q + 1'b1;
          input_offset_q <= input_last_row ? '0 : input_row_q + 1'b1;
          if (input_last_row) begin
            input_ptr_q <= !input_ptr_q;
          end
        end else begin
          input_idx_q <= input_idx_q + 1'b1;
          input_offset_q <= input_offset_q + rows_q[input_ptr_q];
        end
      end

      case ({
        req_load && !table_cand, input_pop
      })
        2'b10:   input_used_q <= input_used_q + 1'b1;
        2'b01:   input_used_q <= input_used_q - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= '0;
      if (table_cand) begin
        req_q.job <= group_q[table_ptr_q].job;
        req_q.addr <= {BANKS{table_addr_q[table_ptr_q][table_out_q]}};
        req_q.rot <= table_rot_q[table_ptr_q][table_out_q];
        req_tag_q <= '{
            factors: 1'b1,
            bank: table_ptr_q,
            out: table_out_q,
            record: table_record_q[table_ptr_q][table_out_q],
            offset: table_offset_q[table_ptr_q][table_out_q]
        };
      end else begin
        req_q.job  <= group_q[input_ptr_q].job;
        req_q.addr <= {BANKS{group_q[input_ptr_q].src_row + input_offset_q}};
        req_q.rot  <= agt_row_skew(input_row_q);
        req_tag_q  <= '{factors: 1'b0, bank: input_ptr_q, out: '0, record: '0, offset: '0};
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // Responses arrive SPAD_RD_LATENCY cycles after their handshake
  logic [SPAD_RD_LATENCY-1:0] tag_valid_q;
  rd_tag_t [SPAD_RD_LATENCY-1:0] tag_q;
  rd_tag_t rsp_tag;
  logic table_rsp;
  logic input_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[SPAD_RD_LATENCY-2:0], rd_take};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[SPAD_RD_LATENCY-2:0], req_tag_q};
  end

  assign rsp_tag   = tag_q[SPAD_RD_LATENCY-1];
  assign table_rsp = rd_rsp_valid_i && rsp_tag.factors;
  assign input_rsp = rd_rsp_valid_i && !rsp_tag.factors;

  // Factors of one output, from value table_idx of its record onwards
  agt_coef_t [ROW_COEFS-1:0] rsp_lanes;
  agt_coef_t [TABLE_RECORD-1:0] record_lanes;
  agt_coef_t [TABLE_RECORD-1:0] rotated_lanes;

  assign rsp_lanes = rd_rsp_i.data;

  // Read errors fault the job in agt_spad itself
  logic unused_rsp_err;

  assign unused_rsp_err = rd_rsp_i.err;

  always_comb begin
    record_lanes = rsp_lanes[TABLE_RECORD-1:0];
    for (int unsigned r = 1; r < RECORDS_PER_ROW; r++) begin
      if (32'(rsp_tag.record) == r) begin
        record_lanes = rsp_lanes[r*TABLE_RECORD+:TABLE_RECORD];
      end
    end
  end

  // Rotation by the offset, one stage per offset bit
  agt_coef_t [TABLE_RECORD-1:0] rotate_prev;

  always_comb begin
    rotated_lanes = record_lanes;
    for (int unsigned b = 0; b < OFFSET_W; b++) begin
      rotate_prev = rotated_lanes;
      if (rsp_tag.offset[b]) begin
        for (int unsigned k = 0; k < TABLE_RECORD; k++) begin
          rotated_lanes[k] = rotate_prev[(k+(1<<b))&(TABLE_RECORD-1)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_rsp) begin
      factor_q[rsp_tag.bank][rsp_tag.out] <= rotated_lanes[INPUTS_MAX-1:0];
    end
  end

  // A factor at or above its output modulus faults every task of the group
  always_comb begin
    check_high = 1'b0;
    for (int unsigned i = 0; i < INPUTS_MAX; i++) begin
      if (INPUT_W'(i) < group_q[check_bank_q].inputs &&
          factor_q[check_bank_q][check_out_q][i] >= group_q[check_bank_q].out[check_out_q].modulus) begin
        check_high = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_bank_q  <= 1'b0;
      check_out_q   <= '0;
    end else begin
      check_valid_q <= table_rsp;
      if (table_rsp) begin
        check_bank_q <= rsp_tag.bank;
        check_out_q  <= rsp_tag.out;
      end
    end
  end

  // Input rows, one RAM per chunk
  logic [IN_PTR_W-1:0] in_wr_ptr_q;
  logic [IN_PTR_W-1:0] in_rd_ptr_q;
  logic [IN_CNT_W-1:0] in_landed_q;
  agt_bconv_coefs_t [CHUNKS-1:0] rsp_chunks;
  agt_bconv_coefs_t [CHUNKS-1:0] in_rd;

  assign rsp_chunks = rd_rsp_i.data;

  // MAC issue state
  logic mac_ptr_q;
  agt_row_t mac_row_q;
  agt_bconv_input_t mac_idx_q;
  agt_bconv_chunk_t mac_chunk_q;
  agt_bconv_chunk_t mac_chunk_rd_q;
  logic buffer_sel_q;
  logic [1:0] buffer_busy_q;
  logic [1:0][CHUNKS-1:0] buffer_written_q;
  agt_bconv_drain_t [1:0] drain_desc_q;
  logic mac_first;
  logic mac_last;
  logic mac_last_chunk;
  logic mac_last_row;
  logic mac_need_buffer;
  logic mac_issue;
  agt_coef_t [OUTS-1:0] mac_factor;
  agt_bconv_drain_t mac_desc;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_inputs
    agt_ram_1r1w #(
        .WIDTH($bits(agt_bconv_coefs_t)),
        .DEPTH(INPUT_ROWS)
    ) u_input (
        .clk_i    (clk_i),
        .rd_en_i  (mac_issue && mac_chunk_q == CHUNK_W'(c)),
        .rd_addr_i(in_rd_ptr_q),
        .rd_data_o(in_rd[c]),
        .wr_en_i  (input_rsp),
        .wr_addr_i(in_wr_ptr_q),
        .wr_data_i(rsp_chunks[c])
    );
  end

  assign input_pop = mac_issue && mac_last_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wr_ptr_q <= '0;
      in_rd_ptr_q <= '0;
      in_landed_q <= '0;
    end else begin
      if (input_rsp) begin
        in_wr_ptr_q <= in_wr_ptr_q + 1'b1;
      end
      if (input_pop) begin
        in_rd_ptr_q <= in_rd_ptr_q + 1'b1;
      end
      case ({
        input_rsp, input_pop
      })
        2'b10:   in_landed_q <= in_landed_q + 1'b1;
        2'b01:   in_landed_q <= in_landed_q - 1'b1;
        default: ;
      endcase
    end
  end

  // MAC issue, one chunk per cycle
  assign mac_first = mac_idx_q == '0;
  assign mac_last = mac_idx_q == group_q[mac_ptr_q].inputs - 1'b1;
  assign mac_last_chunk = mac_chunk_q == CHUNK_W'(CHUNKS - 1);
  assign mac_last_row = mac_row_q == rows_q[mac_ptr_q] - 1'b1;
  assign mac_need_buffer = mac_last && mac_chunk_q == '0;
  assign mac_issue = bank_ready[mac_ptr_q] && in_landed_q != '0
      && (!mac_need_buffer || !buffer_busy_q[buffer_sel_q]);

  for (genvar j = 0; j < OUTS; j++) begin : g_mac_factor
    assign mac_factor[j] = factor_q[mac_ptr_q][j][mac_idx_q];
  end

  always_comb begin
    mac_desc.job = group_q[mac_ptr_q].job;
    mac_desc.row = mac_row_q;
    mac_desc.last = mac_last_row;
    mac_desc.factor_high = factor_high_q[mac_ptr_q];
    mac_desc.outs = group_q[mac_ptr_q].outs;
    for (int unsigned j = 0; j < OUTS; j++) begin
      mac_desc.dst_row[j] = group_q[mac_ptr_q].out[j].dst_row;
      mac_desc.tag[j] = group_q[mac_ptr_q].out[j].tag;
      mac_desc.red[j] = red_q[mac_ptr_q][j];
    end
  end

  // Drain state
  logic drain_sel_q;
  logic [OUT_W-1:0] drain_out_q;
  agt_bconv_chunk_t drain_chunk_q;
  logic [ROW_SLOT_W-1:0] drain_slot_q;
  agt_bconv_drain_t drain_desc;
  logic drain_step;
  logic drain_need_slot;
  logic drain_last_chunk;
  logic drain_last_out;
  logic alloc_ready;
  logic [ROW_SLOT_W-1:0] alloc_slot;
  agt_bconv_dest_t alloc_dest;

  assign drain_desc = drain_desc_q[drain_sel_q];
  assign drain_need_slot = drain_chunk_q == '0;
  assign drain_last_chunk = drain_chunk_q == CHUNK_W'(CHUNKS - 1);
  assign drain_last_out = {1'b0, drain_out_q} == drain_desc.outs - 1'b1;
  assign drain_step = buffer_busy_q[drain_sel_q] && buffer_written_q[drain_sel_q][drain_chunk_q]
      && (!drain_need_slot || alloc_ready);

  // Bank, MAC and final buffer state
  logic final_valid;
  logic final_buffer;
  agt_bconv_chunk_t final_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= 1'b0;
      bank_full_q <= '0;
      recip_done_q <= '0;
      table_pending_q <= '0;
      input_pending_q <= '0;
      table_wait_q <= '0;
      factor_high_q <= '0;
      mac_ptr_q <= 1'b0;
      mac_row_q <= '0;
      mac_idx_q <= '0;
      mac_chunk_q <= '0;
      buffer_sel_q <= 1'b0;
      buffer_busy_q <= '0;
      buffer_written_q <= '0;
      drain_sel_q <= 1'b0;
      drain_out_q <= '0;
      drain_chunk_q <= '0;
    end else begin
      // Bank fill
      if (check_valid_q && check_high) begin
        factor_high_q[check_bank_q] <= 1'b1;
      end
      if (fill) begin
        factor_high_q[fill_ptr_q] <= 1'b0;
        fill_ptr_q <= !fill_ptr_q;
        bank_full_q[fill_ptr_q] <= 1'b1;
        table_pending_q[fill_ptr_q] <= 1'b1;
        input_pending_q[fill_ptr_q] <= 1'b1;
        table_wait_q[fill_ptr_q] <= group_in.outs;
      end

      // Read issue progress
      if (req_load && table_cand && table_last) begin
        table_pending_q[table_ptr_q] <= 1'b0;
      end
      if (req_load && !table_cand && input_last_idx && input_last_row) begin
        input_pending_q[input_ptr_q] <= 1'b0;
      end
      if (table_rsp) begin
        table_wait_q[rsp_tag.bank] <= table_wait_q[rsp_tag.bank] - 1'b1;
      end
      if (recip_done[0]) begin
        recip_done_q[recip_ptr_q] <= 1'b1;
      end

      // MAC progress
      if (mac_issue) begin
        mac_chunk_q <= mac_chunk_q + 1'b1;
        if (mac_need_buffer) begin
          buffer_busy_q[buffer_sel_q] <= 1'b1;
        end
        if (mac_last && mac_last_chunk) begin
          buffer_sel_q <= !buffer_sel_q;
        end
        if (mac_last_chunk) begin
          mac_idx_q <= mac_last ? '0 : mac_idx_q + 1'b1;
          if (mac_last) begin
            mac_row_q <= mac_last_row ? '0 : mac_row_q + 1'b1;
            if (mac_last_row) begin
              mac_ptr_q <= !mac_ptr_q;
              bank_full_q[mac_ptr_q] <= 1'b0;
              recip_done_q[mac_ptr_q] <= 1'b0;
            end
          end
        end
      end

      // Drain progress
      if (drain_step) begin
        drain_chunk_q <= drain_chunk_q + 1'b1;
        if (drain_last_chunk) begin
          drain_out_q <= drain_last_out ? '0 : drain_out_q + 1'b1;
          if (drain_last_out) begin
            drain_sel_q <= !drain_sel_q;
            buffer_busy_q[drain_sel_q] <= 1'b0;
            buffer_written_q[drain_sel_q] <= '0;
          end
        end
      end
      if (final_valid) begin
        buffer_written_q[final_buffer][final_chunk] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mac_issue) begin
      mac_chunk_rd_q <= mac_chunk_q;
    end
    if (mac_issue && mac_need_buffer) begin
      drain_desc_q[buffer_sel_q] <= mac_desc;
    end
    if (drain_step && drain_need_slot) begin
      drain_slot_q <= alloc_slot;
    end
  end

  // MAC array
  agt_bconv_sums_t drain_sums;

  agt_bconv_mac u_mac (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (mac_issue),
      .issue_chunk_i (mac_chunk_q),
      .issue_first_i (mac_first),
      .issue_last_i  (mac_last),
      .issue_buffer_i(buffer_sel_q),
      .issue_fault_i (factor_high_q[mac_ptr_q]),
      .factor_i      (mac_factor),
      .input_i       (in_rd[mac_chunk_rd_q]),
      .final_valid_o (final_valid),
      .final_buffer_o(final_buffer),
      .final_chunk_o (final_chunk),
      .drain_valid_i (drain_step),
      .drain_buffer_i(drain_sel_q),
      .drain_chunk_i (drain_chunk_q),
      .drain_out_i   (drain_out_q),
      .drain_sums_o  (drain_sums)
  );

  // Reduction, entered the cycle after the final sums are read
  logic red_valid_q;
  red_side_t red_side_q;
  agt_bconv_red_const_t red_const_q;
  logic red_valid;
  red_side_t red_side;
  agt_bconv_coefs_t red_coefs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_valid_q <= 1'b0;
    end else begin
      red_valid_q <= drain_step;
    end
  end

  always_ff @(posedge clk_i) begin
    red_side_q.slot <= drain_need_slot ? alloc_slot : drain_slot_q;
    red_side_q.chunk <= drain_chunk_q;
    red_const_q <= drain_desc.red[drain_out_q];
  end

  agt_bconv_red #(
      .side_t(red_side_t)
  ) u_red (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(red_valid_q),
      .side_i (red_side_q),
      .const_i(red_const_q),
      .sums_i (drain_sums),
      .valid_o(red_valid),
      .side_o (red_side),
      .coefs_o(red_coefs)
  );

  // Output rows and completions
  always_comb begin
    alloc_dest.job = drain_desc.job;
    alloc_dest.row = drain_desc.dst_row[drain_out_q] + drain_desc.row;
    alloc_dest.rot = agt_row_skew(drain_desc.row);
    alloc_dest.done = drain_desc.last;
    alloc_dest.factor_high = drain_desc.factor_high;
    alloc_dest.tag = drain_desc.tag[drain_out_q];
  end

  agt_bconv_wbuf #(
      .done_t  (done_t),
      .wr_req_t(wr_req_t)
  ) u_wbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (alloc_ready),
      .alloc_valid_i (drain_step && drain_need_slot),
      .alloc_dest_i  (alloc_dest),
      .alloc_slot_o  (alloc_slot),
      .chunk_valid_i (red_valid),
      .chunk_slot_i  (red_side.slot),
      .chunk_idx_i   (red_side.chunk),
      .chunk_i       (red_coefs),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_rsp_valid_i == tag_valid_q[SPAD_RD_LATENCY-1])
  else $error("agt_bconv read response without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mac_issue |-> !(check_valid_q && check_bank_q == mac_ptr_q))
  else $error("agt_bconv group issued before its factors were checked");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("agt_bconv read request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   input_rsp |-> in_landed_q != IN_CNT_W'(INPUT_ROWS))
  else $error("agt_bconv input row landed without room");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_landed_q <= input_used_q)
  else $error("agt_bconv more input rows landed than requested");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   table_rsp |-> table_wait_q[rsp_tag.bank] != '0)
  else $error("agt_bconv table row not expected");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_step |-> OUT_W'(drain_out_q) < OUT_W'(drain_desc.outs) || drain_desc.outs == 3'd4)
  else $error("agt_bconv drain past the group's outputs");
  cover property (@(posedge clk_i) disable iff (!rst_ni) mac_issue && bank_full_q == 2'b11);
  cover property (@(posedge clk_i) disable iff (!rst_ni) buffer_busy_q == 2'b11);
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q && check_high);
`endif

endmodule
