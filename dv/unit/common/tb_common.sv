// Test harness for the SECDED codec, FIFOs and the round-robin arbiter
module tb_common
  import agt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  agt_word_t             enc_data_i,
    output agt_code_t             enc_code_o,
    input  agt_code_t             dec_code_i,
    output agt_word_t             dec_data_o,
    output logic                  dec_corrected_o,
    output logic                  dec_uncorrected_o,
    input  logic      [2:0]       fifo_flush_i,
    input  logic      [2:0]       fifo_in_valid_i,
    output logic      [2:0]       fifo_in_ready_o,
    input  logic      [2:0][15:0] fifo_in_i,
    output logic      [2:0]       fifo_out_valid_o,
    input  logic      [2:0]       fifo_out_ready_i,
    output logic      [2:0][15:0] fifo_out_o,
    output logic      [2:0][ 2:0] fifo_count_o,
    input  logic      [4:0]       arb_req_i,
    input  logic                  arb_advance_i,
    output logic      [4:0]       arb_gnt_o,
    output logic      [2:0]       arb_gnt_idx_o,
    output logic                  arb_valid_o
);

  localparam int unsigned FIFO_DEPTHS[3] = '{2, 4, 5};

  agt_secded_enc u_enc (
      .data_i(enc_data_i),
      .code_o(enc_code_o)
  );

  agt_secded_dec u_dec (
      .code_i       (dec_code_i),
      .data_o       (dec_data_o),
      .corrected_o  (dec_corrected_o),
      .uncorrected_o(dec_uncorrected_o)
  );

  for (genvar f = 0; f < 3; f++) begin : g_fifo
    localparam int unsigned DEPTH = FIFO_DEPTHS[f];
    logic [$clog2(DEPTH + 1)-1:0] count;

    agt_fifo #(
        .T    (logic [15:0]),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (fifo_flush_i[f]),
        .in_valid_i (fifo_in_valid_i[f]),
        .in_ready_o (fifo_in_ready_o[f]),
        .in_i       (fifo_in_i[f]),
        .out_valid_o(fifo_out_valid_o[f]),
        .out_ready_i(fifo_out_ready_i[f]),
        .out_o      (fifo_out_o[f]),
        .count_o    (count)
    );

    assign fifo_count_o[f] = 3'(count);
  end

  agt_rr_arb #(
      .N(5)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req_i),
      .advance_i(arb_advance_i),
      .gnt_o    (arb_gnt_o),
      .gnt_idx_o(arb_gnt_idx_o),
      .valid_o  (arb_valid_o)
  );

endmodule
