// Code constants of the SECDED encoder and decoder.
package gr_secded_pkg;

  // Smallest r with 2^r >= width + r + 1
  function automatic int unsigned hamming_bits(int unsigned width);
    int unsigned bits;
    for (bits = 1; (1 << bits) < width + bits + 1; bits++) begin
    end
    return bits;
  endfunction

  // Code position of a data bit, counting from 1 and skipping the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned power = 1; power <= position; power <<= 1) begin
      position++;
    end
    return position;
  endfunction

endpackage
