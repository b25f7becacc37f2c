// Definitions of the GHASH unit: multiplier register placement, the slot kinds of jice_ghash, the
// data streams and the data block record.
//
// The register table gives, for each multiplier latency, the boundaries of the Karatsuba-Ofman
// multiplier that hold a pipeline register (besides the product register, always present). It
// minimises the deepest stage and, among equal choices, the register bits; the document "GHASH
// unit", section "Register placement per L", lists the boundaries, their widths and the
// resulting stage depths.
package jice_ghash_pkg;

  localparam int unsigned MaxLanes = 8;  // q
  localparam int unsigned MaxMulStages = 8;  // L
  localparam int unsigned KaraLevels = 4;  // 128 -> 64 -> 32 -> 16 -> 8-bit leaves

  // Register boundaries of jice_gf128_mul, in data-flow order. Boundary CutIn + k (k = 0..4)
  // holds the operand pairs of expansion level k: 1 x 2 x 128, 3 x 2 x 64, 9 x 2 x 32, 27 x 2 x 16
  // and 81 x 2 x 8 bits. CutLeaf holds the 81 leaf products of 15 bits; CutCmb0 + m (m = 0..3)
  // the combined products: 27 x 31, 9 x 63, 3 x 127 and 1 x 255 bits.
  localparam int unsigned CutIn = 0;
  localparam int unsigned CutLeaf = KaraLevels + 1;
  localparam int unsigned CutCmb0 = KaraLevels + 2;
  localparam int unsigned NumCuts = 2 * KaraLevels + 2;

  // Bit b set: register at boundary b. Index: multiplier latency (MulStages), 1..8.
  function automatic logic [NumCuts-1:0] jice_gf128_cuts(int unsigned stages);
    logic [NumCuts-1:0] cuts;
    unique case (stages)
      1:       cuts = 10'b00_0000_0000;
      2:       cuts = 10'b00_0001_0000;  // 8-bit pairs
      3:       cuts = 10'b00_0100_0010;  // 64-bit pairs, 31-bit products
      4:       cuts = 10'b01_0010_0001;  // operands, leaves, 127-bit products
      5:       cuts = 10'b01_0101_0001;  // operands, 8-bit pairs, 31- and 127-bit products
      6:       cuts = 10'b10_1010_1001;  // operands, 16-bit pairs, leaves, 63- and 255-bit
      7:       cuts = 10'b11_1100_0101;  // operands, 32-bit pairs, 31- to 255-bit products
      8:       cuts = 10'b11_1110_0101;  // as 7, and the leaves
      default: cuts = '0;
    endcase
    return cuts;
  endfunction

  // Kind of a multiplier slot
  typedef enum logic [1:0] {
    SLOT_DATA = 2'd0,  // block of a data hash
    SLOT_IV   = 2'd1,  // block of a lent IV hash
    SLOT_RAW  = 2'd2   // lent raw product x * h
  } jice_ghash_slot_e;

  // Data streams. Each has its own look-ahead, H powers, lane state and accumulator sets; a block
  // of the inline stream has priority at the multiplier over lent slots, and lent slots over a
  // block of the look-aside stream.
  localparam int unsigned NumStreams = 2;
  localparam int unsigned StreamLookaside = 0;  // formatter items (look-aside jobs)
  localparam int unsigned StreamInline = 1;  // inline port items (frames)

  // Data block of a hash: the sender gives the framing, jice_ghash selects the power
  typedef struct packed {
    logic [127:0] data;   // block order
    logic         first;  // first block of its hash
    logic         last;   // last block of its hash
  } jice_ghash_blk_t;

endpackage : jice_ghash_pkg
