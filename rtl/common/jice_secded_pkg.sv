// Constant functions of the SECDED code of jice_secded_enc and jice_secded_dec (extended
// Hamming code): the number of check bits of a data width and the Hamming position of each
// data bit. Evaluated at elaboration only.
//
// Data bit j has position p(j), the j-th integer from 3 up that is not a power of two; check
// bit k (k below the Hamming check count r) covers the data bits whose position has bit k set;
// the last check bit is the parity of the data bits and the other check bits.
package jice_secded_pkg;

  // Hamming check bits r (smallest with 2^r >= DataWidth + r + 1) plus the overall parity bit
  function automatic int unsigned jice_secded_check_bits(int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((2 ** r) < (data_width + r + 1)) begin
      r = r + 1;
    end
    return r + 1;
  endfunction

  // Hamming position of data bit j: the j-th integer from 3 up that is not a power of two
  function automatic int unsigned jice_secded_position(int unsigned j);
    int unsigned pos;
    int unsigned found;
    pos   = 2;
    found = 0;
    while (found <= j) begin
      pos = pos + 1;
      if ((pos & (pos - 1)) != 0) begin
        found = found + 1;
      end
    end
    return pos;
  endfunction

endpackage : jice_secded_pkg
