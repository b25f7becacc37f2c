// SECDED decoder (extended Hamming code, jice_secded_pkg): corrects one flipped bit of a code
// word and detects two.
//
// The syndrome (stored check bits XOR the recomputed ones) and the parity of the whole code word
// decide: no error; one error (parity odd, syndrome zero, a check-bit position or a data
// position): the data bit it names is flipped back and corrected_o is set; anything else (parity
// even with a nonzero syndrome, or a syndrome that names no bit of the code word) is
// uncorrectable: uncorrectable_o is set and data_o is the stored data unchanged.
// Latency: combinational (syndrome tree, syndrome compare per data bit, one XOR).
// Handshakes: none.
`include "jice_assert.svh"
module jice_secded_dec
  import jice_secded_pkg::*;
#(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned CheckBits = jice_secded_check_bits(DataWidth)
) (
  // stored code word
  input  logic [DataWidth-1:0] data_i,
  input  logic [CheckBits-1:0] check_i,
  // corrected data and the verdict
  output logic [DataWidth-1:0] data_o,
  output logic                 corrected_o,     // one bit was wrong and is corrected
  output logic                 uncorrectable_o  // two (or more) bits are wrong
);

  localparam int unsigned HammingBits = CheckBits - 1;
  localparam int unsigned NumSyndromes = 2 ** HammingBits;

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth >= 1) && (DataWidth <= 1024),
                      "DataWidth must be 1..1024")

  typedef logic [DataWidth-1:0] data_mask_t;
  typedef logic [NumSyndromes-1:0] syndrome_set_t;

  function automatic data_mask_t cover_mask(int unsigned k);
    data_mask_t mask;
    for (int unsigned j = 0; j < DataWidth; j++) begin
      mask[j] = ((jice_secded_position(j) >> k) & 1) != 0;
    end
    return mask;
  endfunction

  // Syndromes of at most one error: zero, a check-bit position (a power of two), a data position
  function automatic syndrome_set_t single_syndromes();
    syndrome_set_t set;
    set = '0;
    set[0] = 1'b1;
    for (int unsigned k = 0; k < HammingBits; k++) begin
      set[2**k] = 1'b1;
    end
    for (int unsigned j = 0; j < DataWidth; j++) begin
      set[jice_secded_position(j)] = 1'b1;
    end
    return set;
  endfunction

  localparam syndrome_set_t SingleSyndromes = single_syndromes();

  logic [HammingBits-1:0] syndrome;
  logic                   parity;      // odd: an odd number of bits is wrong
  logic                   single;      // the syndrome names a bit of the code word (or none)
  logic [DataWidth-1:0]   flip;

  for (genvar k = 0; k < HammingBits; k++) begin : g_syndrome
    localparam data_mask_t Mask = cover_mask(k);
    assign syndrome[k] = check_i[k] ^ (^(data_i & Mask));
  end

  assign parity = (^data_i) ^ (^check_i);
  assign single = SingleSyndromes[syndrome];

  for (genvar j = 0; j < DataWidth; j++) begin : g_flip
    localparam logic [HammingBits-1:0] Position = HammingBits'(jice_secded_position(j));
    assign flip[j] = parity && (syndrome == Position);
  end

  assign data_o          = data_i ^ flip;
  assign corrected_o     = parity && single;
  assign uncorrectable_o = (!parity && (syndrome != '0)) || (parity && !single);

endmodule : jice_secded_dec
