// One scratchpad bank: SECDED encode, one-read one-write RAM, decode
//
// A write is encoded and written in the cycle it is presented. A read returns
// its corrected word and error flags two cycles after the address, one cycle
// in the RAM and one in the decode register.
module agt_spad_bank
  import agt_pkg::*;
#(
    parameter int unsigned DEPTH = AGT_CFG.bank_depth
) (
    input  logic      clk_i,
    input  logic      rd_en_i,
    input  agt_row_t  rd_addr_i,
    output agt_word_t rd_data_o,
    output logic      rd_corrected_o,
    output logic      rd_uncorrected_o,
    input  logic      wr_en_i,
    input  agt_row_t  wr_addr_i,
    input  agt_word_t wr_data_i
);

  agt_code_t wr_code;
  agt_code_t rd_code;
  agt_word_t rd_data;
  logic      rd_corrected;
  logic      rd_uncorrected;
  logic      rd_enable;
  logic      wr_enable;

  // Enables are also qualified by the RAM range. The caller's bounds check
  // already does this, but its registers hold random values until the first
  // reset, and an access past the RAM must not occur even then.
  assign rd_enable = rd_en_i && (32'(rd_addr_i) < DEPTH);
  assign wr_enable = wr_en_i && (32'(wr_addr_i) < DEPTH);

  agt_secded_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  agt_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_enable),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_code),
      .wr_en_i  (wr_enable),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_code)
  );

  agt_secded_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .code_i       (rd_code),
      .data_o       (rd_data),
      .corrected_o  (rd_corrected),
      .uncorrected_o(rd_uncorrected)
  );

  // Decode register, qualified by the caller's read pipeline
  always_ff @(posedge clk_i) begin
    rd_data_o        <= rd_data;
    rd_corrected_o   <= rd_corrected;
    rd_uncorrected_o <= rd_uncorrected;
  end

endmodule
