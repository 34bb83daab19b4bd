// SECDED decoder for the extended Hamming code of agt_secded_enc
//
// The syndrome is the recomputed check bits against the stored ones, and the
// overall parity tells odd from even error counts. Odd parity with a syndrome
// inside the codeword is a single error at that position and is corrected. Any
// other nonzero pattern is reported as uncorrectable. Purely combinational.
module agt_secded_dec
  import agt_secded_pkg::*;
#(
    parameter  int unsigned DATA_W    = agt_pkg::WORD_W,
    localparam int unsigned HAMMING_W = hamming_width(DATA_W),
    localparam int unsigned CODE_W    = DATA_W + HAMMING_W + 1
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrected_o
);

  // Highest Hamming position in use, and the count of all positions
  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;
  localparam int unsigned POSITIONS = 1 << HAMMING_W;

  function automatic logic [DATA_W-1:0] check_mask(input int unsigned check);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i, HAMMING_W) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [   DATA_W-1:0] data;
  logic [HAMMING_W-1:0] stored;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_odd;
  logic                 syndrome_inside;
  // Hits on check-bit positions and past the codeword flip no data bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POSITIONS-1:0] position_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   DATA_W-1:0] flip;

  assign data   = code_i[DATA_W-1:0];
  assign stored = code_i[DATA_W+:HAMMING_W];

  // Syndrome and parity
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(k);
    assign syndrome[k] = ^(data & MASK) ^ stored[k];
  end

  assign parity_odd = ^code_i;
  assign syndrome_inside = 32'(syndrome) <= LAST_POSITION;
  assign position_hit = parity_odd ? (POSITIONS'(1) << syndrome) : '0;

  // Data bits fill the positions between powers of two k and k + 1 in order
  for (genvar k = 1; k < HAMMING_W; k++) begin : g_segment
    localparam int unsigned FIRST = (1 << k) + 1;
    localparam int unsigned LAST = ((1 << (k + 1)) - 1 < LAST_POSITION) ?
        (1 << (k + 1)) - 1 : LAST_POSITION;
    localparam int unsigned DATA_FIRST = (1 << k) - k - 1;
    if (FIRST <= LAST) begin : g_used
      assign flip[DATA_FIRST+:LAST-FIRST+1] = position_hit[FIRST+:LAST-FIRST+1];
    end
  end

  assign data_o = data ^ flip;
  assign corrected_o = parity_odd && syndrome_inside;
  assign uncorrected_o = (!parity_odd && (syndrome != '0)) || (parity_odd && !syndrome_inside);

endmodule
