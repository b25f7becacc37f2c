// Definitions of the crypto core (jice_gcm_core): the idle time of the clock gate, the lent-slot
// burst, the item count of the shortest inline frame, the inline frames in flight (shared with
// the inline port's frame credits), the lent-slot identifiers and the lent-slot register entry.
//
// The depths that follow from the configuration (AES latency, job tags, lanes) are localparams
// of jice_gcm_core (crypto core document, section "Credits and FIFO depths").
package jice_gcm_core_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // Quiet cycles before the AES and GHASH clock is gated off
  localparam int unsigned IdleCycles = 4;
  // Lent slots granted in a row while the look-aside stream runs (an IV hash of a 64-byte IV has
  // five blocks): the GHASH pending FIFO keeps this room besides the inline drain
  localparam int unsigned LendBurst = 5;
  // Slots of the shortest inline frame the buffers are sized for (60 bytes without FCS): two AAD
  // blocks, two text blocks and LEN; J0 rides the first AAD slot and the expected ICV the LEN
  localparam int unsigned MinFrameItems = 5;

  // Inline frames in flight at most: the inline port's frame credits, one held by each frame
  // from its first ingress beat to its last egress beat. A frame holds its inline tag-unit entry,
  // job info and H-power set of the core only inside that span (J0 after the first beat, the
  // result taken no later than the last beat), so where the core has at least this many of each
  // (the unrolled AES, whose inline frames have a first-beat latency bound) its inline credits
  // and H-power ring never stop an inline slot, whatever the frames' lengths.
  /* verilator lint_off UNUSEDSIGNAL */  // only the data width matters
  function automatic int unsigned inl_max_frames(jice_cfg_t cfg);
    return (cfg.DataWidth == 128) ? 16 : 8;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The inline port times every protected first beat (the unrolled AES with 128-bit beats, where
  // it keeps its first-beat horizons): while the core asks for a gap for a lent GHASH slot, it
  // leaves a free AES input cycle before each protected frame's first slot (it takes the first
  // beat one cycle later, before the frame's latency counts), so the core holds no protected J0
  // slot for the lent slot; validated frames' J0 slots are held as everywhere else
  /* verilator lint_off UNUSEDSIGNAL */  // only the AES form and the data width matter
  function automatic bit inl_port_gaps(jice_cfg_t cfg);
    return cfg.AesUnrolled && (cfg.DataWidth == 128);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Direction of an item (dir): 0 encrypt (inline: protect), 1 decrypt (inline: validate)
  localparam logic ItemDirEncrypt = 1'b0;

  // Lent GHASH slot identifiers on the shared lend port
  localparam logic LendIdIvh = 1'b0;  // formatter IV hash
  localparam logic LendIdMul = 1'b1;  // H-power unit raw product

  // Lent GHASH slot with the identifier of its lender
  typedef struct packed {
    jice_ghlend_t lend;
    logic         id;
  } jice_gcm_lend_t;

endpackage : jice_gcm_core_pkg
