// Definitions of the crypto core (jice_gcm_core): buffer depths and the entries of its FIFOs.
//
// The depths follow from the AES pipeline (doc/core.rst, section "Credits and FIFO depths"):
// every buffer that an AES output writes without a stall has at least as many entries as the
// credit loop of its producer is long, so that the credits never stop a sustained stream.
package jice_gcm_core_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;

  localparam int unsigned AesLatency = jice_aes_latency(AesUnrolled, AesKeySizes);
  localparam int unsigned AesInFlight = jice_aes_max_in_flight(AesUnrolled, AesKeySizes);

  // Delay FIFO: one entry per AES slot in flight, plus the cycle of the credit return
  localparam int unsigned DlyDepth = AesInFlight + 4;
  // Output blocks: the credit loop is the AES latency plus the push, pop and return cycles
  localparam int unsigned OblkDepth = AesInFlight + 4;
  // E(K,J0), job info and hash FIFOs: one entry per job tag, so they never stop the formatter
  localparam int unsigned JobDepth = MaxJobs;
  // H powers waiting for the first block of their hash (512 bits each at q = 4): one hash per
  // eight items in flight (a 64-byte job with 16 bytes of AAD has 7 or 8 items), plus two
  localparam int unsigned HpowDepth = (AesInFlight + 4 + 7) / 8 + 2;
  // GHASH pending FIFO: absorbs lent slots; a lent slot is granted only below PendDepth - 1
  localparam int unsigned PendDepth = 8;
  // Quiet cycles before the AES and GHASH clock is gated off
  localparam int unsigned IdleCycles = 4;

  // Lent GHASH slot identifiers on the shared lend port
  localparam logic LendIdIvh = 1'b0;  // formatter IV hash
  localparam logic LendIdMul = 1'b1;  // H-power unit raw product

  // GHASH pending FIFO entry
  typedef struct packed {
    logic [127:0]        blk;    // block order
    logic [PowWidth-1:0] pow;
    logic                first;
    logic                last;
  } jice_gcm_pend_t;

  // Lent GHASH slot with the identifier of its lender
  typedef struct packed {
    jice_ghlend_t lend;
    logic         id;
  } jice_gcm_lend_t;

endpackage : jice_gcm_core_pkg
