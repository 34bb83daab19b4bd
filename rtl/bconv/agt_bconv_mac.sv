// Multiply-accumulate array of the base-conversion unit
//
// Each issued operation multiplies one chunk of an input row, POSITIONS
// coefficients, by the factors of the four output limbs and adds the 72-bit
// products, unreduced, to the chunk's accumulators. The first input of a row
// position starts the sums and the last one writes them to one of two final
// buffers, which the drain reads one output and chunk at a time. The sums live
// in RAM and are read back four cycles after their last update at the
// earliest, because the chunks of a row are issued in turn.
module agt_bconv_mac
  import agt_pkg::*;
  import agt_bconv_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         issue_valid_i,
    input  agt_bconv_chunk_t             issue_chunk_i,
    input  logic                         issue_first_i,
    input  logic                         issue_last_i,
    input  logic                         issue_buffer_i,
    input  logic                         issue_fault_i,
    input  agt_coef_t        [ OUTS-1:0] factor_i,
    input  agt_bconv_coefs_t             input_i,
    output logic                         final_valid_o,
    output logic                         final_buffer_o,
    output agt_bconv_chunk_t             final_chunk_o,
    input  logic                         drain_valid_i,
    input  logic                         drain_buffer_i,
    input  agt_bconv_chunk_t             drain_chunk_i,
    input  logic             [OUT_W-1:0] drain_out_i,
    output agt_bconv_sums_t              drain_sums_o
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned SUMS_W = POSITIONS * ACC_W;
  localparam int unsigned FINAL_DEPTH = 2 * CHUNKS;

  typedef struct packed {
    agt_bconv_chunk_t chunk;
    logic first;
    logic last;
    logic buffer;
    logic fault;
  } op_t;

  // Operation side-band, one entry per stage
  logic [STAGES-1:0] valid_q;
  op_t [STAGES-1:0] op_q;
  op_t issue_op;

  assign issue_op = '{
          chunk: issue_chunk_i,
          first: issue_first_i,
          last: issue_last_i,
          buffer: issue_buffer_i,
          fault: issue_fault_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], issue_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= {op_q[STAGES-2:0], issue_op};
  end

  // Operands: factors at issue, input chunk one cycle later
  agt_coef_t [1:0][OUTS-1:0] factor_q;
  agt_bconv_coefs_t input_q;

  // A faulted group runs on zero factors. Its sums then stay inside the
  // reduction's bound, and no product ever uses a factor that failed the check.
  always_ff @(posedge clk_i) begin
    factor_q[0] <= factor_i;
    factor_q[1] <= op_q[0].fault ? '0 : factor_q[0];
    input_q <= input_i;
  end

  // Lanes, one per output and position
  agt_bconv_sums_t [OUTS-1:0] acc_rd;
  agt_bconv_sums_t [OUTS-1:0] sums;

  for (genvar j = 0; j < OUTS; j++) begin : g_out
    for (genvar k = 0; k < POSITIONS; k++) begin : g_position
      agt_bconv_mac_lane u_lane (
          .clk_i   (clk_i),
          .input_i (input_q[k]),
          .factor_i(factor_q[1][j]),
          .first_i (op_q[4].first),
          .acc_i   (acc_rd[j][k]),
          .sum_o   (sums[j][k])
      );
    end
  end

  // Running sums, one word of all outputs per chunk
  logic acc_rd_en;
  logic acc_wr_en;

  assign acc_rd_en = valid_q[3] && !op_q[3].first;
  assign acc_wr_en = valid_q[5] && !op_q[5].last;

  agt_ram_1r1w #(
      .WIDTH(OUTS * SUMS_W),
      .DEPTH(CHUNKS)
  ) u_acc (
      .clk_i    (clk_i),
      .rd_en_i  (acc_rd_en),
      .rd_addr_i(op_q[3].chunk),
      .rd_data_o(acc_rd),
      .wr_en_i  (acc_wr_en),
      .wr_addr_i(op_q[5].chunk),
      .wr_data_i(sums)
  );

  // Final sums, one RAM per output so the drain reads one output at a time
  logic final_wr_en;
  logic [OUT_W-1:0] drain_out_q;
  agt_bconv_sums_t [OUTS-1:0] final_rd;

  assign final_wr_en = valid_q[5] && op_q[5].last;

  for (genvar j = 0; j < OUTS; j++) begin : g_final
    agt_ram_1r1w #(
        .WIDTH(SUMS_W),
        .DEPTH(FINAL_DEPTH)
    ) u_final (
        .clk_i    (clk_i),
        .rd_en_i  (drain_valid_i && drain_out_i == OUT_W'(j)),
        .rd_addr_i({drain_buffer_i, drain_chunk_i}),
        .rd_data_o(final_rd[j]),
        .wr_en_i  (final_wr_en),
        .wr_addr_i({op_q[5].buffer, op_q[5].chunk}),
        .wr_data_i(sums[j])
    );
  end

  always_ff @(posedge clk_i) begin
    if (drain_valid_i) begin
      drain_out_q <= drain_out_i;
    end
  end

  assign drain_sums_o   = final_rd[drain_out_q];

  assign final_valid_o  = final_wr_en;
  assign final_buffer_o = op_q[5].buffer;
  assign final_chunk_o  = op_q[5].chunk;

`ifndef SYNTHESIS
  // The chunks of a row follow each other, so a sum is reread four issues later
  agt_bconv_chunk_t next_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_chunk_q <= '0;
    end else if (issue_valid_i) begin
      next_chunk_q <= issue_chunk_i + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_i |-> issue_chunk_i == next_chunk_q)
  else $error("agt_bconv_mac chunks issued out of turn");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_rd_en && acc_wr_en |-> op_q[3].chunk != op_q[5].chunk)
  else $error("agt_bconv_mac running sum read before its update");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_valid_i && final_wr_en |-> {
                     drain_buffer_i, drain_chunk_i
                   } != {
                     op_q[5].buffer, op_q[5].chunk
                   })
  else $error("agt_bconv_mac final sum read while written");
`endif

endmodule
