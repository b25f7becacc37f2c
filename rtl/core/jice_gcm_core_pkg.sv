// Definitions of the crypto core (jice_gcm_core) that do not depend on the configuration: the
// idle time of the clock gate, the lent-slot burst, the item count of the shortest inline frame,
// the lent-slot identifiers and the entry of the lent-slot register.
//
// The depths that follow from the configuration (AES latency, job tags, lanes) are localparams
// of jice_gcm_core (crypto core document, section "Credits and FIFO depths").
package jice_gcm_core_pkg;

  import jice_pkg::*;

  // Quiet cycles before the AES and GHASH clock is gated off
  localparam int unsigned IdleCycles = 4;
  // Lent slots granted in a row while the look-aside stream runs (an IV hash of a 64-byte IV has
  // five blocks): the GHASH pending FIFO keeps this room besides the inline drain
  localparam int unsigned LendBurst = 5;
  // Slots of the shortest inline frame the buffers are sized for (60 bytes without FCS): two AAD
  // blocks, two text blocks and LEN; J0 rides the first AAD slot and the expected ICV the LEN
  localparam int unsigned MinFrameItems = 5;

  // Lent GHASH slot identifiers on the shared lend port
  localparam logic LendIdIvh = 1'b0;  // formatter IV hash
  localparam logic LendIdMul = 1'b1;  // H-power unit raw product

  // Lent GHASH slot with the identifier of its lender
  typedef struct packed {
    jice_ghlend_t lend;
    logic         id;
  } jice_gcm_lend_t;

endpackage : jice_gcm_core_pkg
