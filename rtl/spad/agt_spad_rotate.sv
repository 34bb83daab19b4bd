// Rotation of a word vector in one two-way multiplexer level per amount bit
//
// Output word j takes input word j + amount, or j - amount with REVERSE set,
// both modulo WORDS. Level k moves the whole vector by 2**k words when bit k of
// the amount is set, so every word passes the same log2(WORDS) multiplexers
// and the select lines are shared across the vector.
module agt_spad_rotate #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 144,
    parameter bit REVERSE = 1'b0,
    localparam int unsigned AMOUNT_W = $clog2(WORDS)
) (
    input  logic [   WORDS-1:0][WIDTH-1:0] data_i,
    input  logic [AMOUNT_W-1:0]            amount_i,
    output logic [   WORDS-1:0][WIDTH-1:0] data_o
);

  typedef logic [WORDS-1:0][WIDTH-1:0] vector_t;
  typedef logic [AMOUNT_W-1:0] index_t;

  vector_t words;
  vector_t moved;

  // The levels are written as one block, because Verilator orders a chain
  // of continuous assignments into one array as a combinational loop.
  always_comb begin
    words = data_i;
    for (int unsigned k = 0; k < AMOUNT_W; k++) begin
      for (int unsigned j = 0; j < WORDS; j++) begin
        if (REVERSE) begin
          moved[j] = words[index_t'(j-(1<<k))];
        end else begin
          moved[j] = words[index_t'(j+(1<<k))];
        end
      end

      if (amount_i[k]) begin
        words = moved;
      end
    end
  end

  assign data_o = words;

  // The amount wraps at WORDS only for a power of two
  if ((WORDS < 2) || (WORDS != (1 << AMOUNT_W))) begin : g_words_check
    $error("agt_spad_rotate needs a power of two of at least 2 words, got %0d", WORDS);
  end

endmodule
