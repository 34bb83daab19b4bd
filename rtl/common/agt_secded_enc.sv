// SECDED encoder, extended Hamming code over one word
//
// The codeword keeps the data bits in place and puts the Hamming check bits
// and an overall parity bit above them. Data bit i sits at Hamming position
// data_position(i), and check bit k covers every data bit whose position has
// bit k set.
module agt_secded_enc
  import agt_secded_pkg::*;
#(
    parameter  int unsigned DATA_W    = agt_pkg::WORD_W,
    localparam int unsigned HAMMING_W = hamming_width(DATA_W),
    localparam int unsigned CODE_W    = DATA_W + HAMMING_W + 1
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  function automatic logic [DATA_W-1:0] check_mask(input int unsigned check);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i, HAMMING_W) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;

  // Hamming check bits
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(k);
    assign hamming[k] = ^(data_i & MASK);
  end

  // Overall parity makes the whole codeword even
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
