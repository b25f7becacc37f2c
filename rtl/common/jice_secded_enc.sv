// SECDED encoder (extended Hamming code, jice_secded_pkg): the check bits of one code word.
//
// CheckBits follows from DataWidth (64 data bits: 8 check bits, a (72,64) code). Check bit k
// below CheckBits - 1 is the XOR of the data bits whose Hamming position has bit k set; the last
// one is the parity of all data bits and the other check bits. All-zero data encodes to
// all-zero check bits (the code is linear).
// Latency: combinational (an XOR tree of about DataWidth / 2 inputs per check bit).
// Handshakes: none.
`include "jice_assert.svh"
module jice_secded_enc
  import jice_secded_pkg::*;
#(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned CheckBits = jice_secded_check_bits(DataWidth)
) (
  input  logic [DataWidth-1:0] data_i,   // data bits of the code word
  output logic [CheckBits-1:0] check_o   // check bits, parity bit last
);

  localparam int unsigned HammingBits = CheckBits - 1;

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth >= 1) && (DataWidth <= 1024),
                      "DataWidth must be 1..1024")

  typedef logic [DataWidth-1:0] data_mask_t;

  // Data bits covered by Hamming check bit k
  function automatic data_mask_t cover_mask(int unsigned k);
    data_mask_t mask;
    for (int unsigned j = 0; j < DataWidth; j++) begin
      mask[j] = ((jice_secded_position(j) >> k) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HammingBits-1:0] hamming;

  for (genvar k = 0; k < HammingBits; k++) begin : g_check
    localparam data_mask_t Mask = cover_mask(k);
    assign hamming[k] = ^(data_i & Mask);
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule : jice_secded_enc
