// Position map of the SECDED code shared by encoder and decoder
package agt_secded_pkg;

  // Smallest Hamming check count that covers the data bits
  function automatic int unsigned hamming_width(input int unsigned data_w);
    int unsigned width;
    width = 1;
    while ((1 << width) < data_w + width + 1) begin
      width++;
    end
    return width;
  endfunction

  // Hamming position of data bit index, skipping the powers of two
  function automatic int unsigned data_position(input int unsigned index,
                                                input int unsigned hamming_w);
    int unsigned position;
    position = index + 1;
    for (int unsigned k = 0; k < hamming_w; k++) begin
      if (position >= (1 << k)) begin
        position++;
      end
    end
    return position;
  endfunction

endpackage
