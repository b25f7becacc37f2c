// Transaction-level reference model of Jerez-ICE.
//
// Plain classes, one per included file: AES-128/192/256 (FIPS 197), GF(2^128) arithmetic and
// GHASH, GCM and GMAC with IVs of any length and every tag length (NIST SP 800-38D), the H-power
// helper with the q-lane GHASH form of the architecture specification, AES-CMAC (NIST SP
// 800-38B), a byte-addressed memory with error ranges, the context table of the key-load port,
// the descriptor codec, the job model that predicts output, tag and completion record of one
// descriptor, and the inline frame model with extended packet numbering (IEEE Std
// 802.1AE-2018). Everything is written
// from the specification (architecture and programming model); nothing is taken from the RTL.
//
// The configuration (contexts, key sizes, q, the address and ID widths) is the specification's,
// from jice_tb_cfg_pkg; the descriptor, list and completion layouts, status and detail codes,
// limits, the key-load port's fields and encodings, the inline sideband word and egress status,
// and the AXI4 encodings are typed in from the specification in jice_ref_spec. The model imports
// no RTL package; jice_ref_spec_check compares the RTL's encodings with jice_ref_spec at
// elaboration. Data travel as byte queues; 128-bit blocks are in block order (byte 0 at bits
// [127:120]).
package jice_ref_pkg;

  import jice_tb_cfg_pkg::*;

  typedef bit [7:0] jice_ref_bytes_t[$];  // byte string, index 0 first
  typedef bit [127:0] jice_ref_blocks_t[$];  // block string, block order

  `include "jice_ref_spec.svh"
  `include "jice_ref_cfg.svh"
  `include "jice_ref_util.svh"
  `include "jice_ref_gf128.svh"
  `include "jice_ref_ghash.svh"
  `include "jice_ref_aes.svh"
  `include "jice_ref_gcm.svh"
  `include "jice_ref_cmac.svh"
  `include "jice_ref_hpow.svh"
  `include "jice_ref_mem.svh"
  `include "jice_ref_ctx_table.svh"
  `include "jice_ref_desc.svh"
  `include "jice_ref_result.svh"
  `include "jice_ref_engine.svh"
  `include "jice_ref_vector.svh"
  `include "jice_ref_inline.svh"

endpackage : jice_ref_pkg
