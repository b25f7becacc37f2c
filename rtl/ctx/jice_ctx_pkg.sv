// Context store definitions: the layout of the key word (key RAM) and of the PN word (PN RAM),
// their SECDED code words, the operations of the PN read-modify-write pipeline and the inline
// policy check.
//
// Key word, bits from the least significant end (q = Cfg.GhashLanes):
//   [255:0]                       key, block order from bit 255 (AES-128 uses [255:128])
//   [256 + 128*i +: 128]          H^(i+1), i = 0..q-1, block order
//   ctrl_lsb = 256 + 128*q:
//   [ctrl_lsb +  0 +: 64]         SCI (secure channel identifier of the inline port)
//   [ctrl_lsb + 64 +: 15]         usage policy (jice_policy_t)
//   [ctrl_lsb + 79]               installed
//   [ctrl_lsb + 80 +: 2]          key size (jice_key_size_e)
//   ecc_lsb = ctrl_lsb + 82:      8 check bits per 64 data bits (code word i at ecc_lsb + 8*i)
//   the rest up to the word width reserved, written zero
// The word width rounds the data and check bits up to whole 256-bit macro columns: 1024 bits at
// q = 4 (four 256x256 macros at 256 contexts), 768 bits at q = 2.
// PN word (jice_ctx_pn_t, 98 bits) and its 16 check bits: 114 bits in the PN RAM.
package jice_ctx_pkg;

  import jice_pkg::*;
  import jice_secded_pkg::*;

  localparam int unsigned CtxColumnBits = 256;
  // The key-size encoding that jice_key_size_e leaves unused: an install with it is refused
  localparam logic [1:0] CtxKeySizeReserved = 2'd3;
  localparam int unsigned CtxKeyLsb = 0;
  localparam int unsigned CtxHpowLsb = CtxKeyLsb + KeyBits;
  // Offsets of the control fields from the first bit after the H powers
  localparam int unsigned CtxSciBits = 64;
  localparam int unsigned CtxPolicyBits = $bits(jice_policy_t);
  localparam int unsigned CtxSciOfs = 0;
  localparam int unsigned CtxPolicyOfs = CtxSciOfs + CtxSciBits;
  localparam int unsigned CtxInstalledOfs = CtxPolicyOfs + CtxPolicyBits;
  localparam int unsigned CtxKeySizeOfs = CtxInstalledOfs + 1;
  localparam int unsigned CtxCtrlBits = CtxKeySizeOfs + 2;

  // First bit of the control fields for q H powers
  function automatic int unsigned jice_ctx_ctrl_lsb(int unsigned ghash_lanes);
    return CtxHpowLsb + ghash_lanes * BlockBits;
  endfunction

  // Data bits of a key word for q H powers
  function automatic int unsigned jice_ctx_used_bits(int unsigned ghash_lanes);
    return jice_ctx_ctrl_lsb(ghash_lanes) + CtxCtrlBits;
  endfunction

  // SECDED code words: 64 data bits each, the last one shortened (missing data bits are zero)
  localparam int unsigned EccDataBits = 64;
  localparam int unsigned EccCheckBits = jice_secded_check_bits(EccDataBits);

  // Code words of a key word, and the first check bit (right after the data bits)
  function automatic int unsigned jice_ctx_ecc_words(int unsigned ghash_lanes);
    return (jice_ctx_used_bits(ghash_lanes) + EccDataBits - 1) / EccDataBits;
  endfunction

  function automatic int unsigned jice_ctx_ecc_lsb(int unsigned ghash_lanes);
    return jice_ctx_used_bits(ghash_lanes);
  endfunction

  // Key RAM word width for q H powers: data and check bits in whole macro columns
  function automatic int unsigned jice_ctx_word_width(int unsigned ghash_lanes);
    int unsigned bits;
    bits = jice_ctx_used_bits(ghash_lanes) + EccCheckBits * jice_ctx_ecc_words(ghash_lanes);
    return ((bits + CtxColumnBits - 1) / CtxColumnBits) * CtxColumnBits;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // PN state of the inline port (document "Inline stream port", sections "Transmit PN" and
  // "Receive replay state")
  // ---------------------------------------------------------------------------------------------
  // Next PNs are 33 bits: 2^32 is the transmit PN after 0xFFFF_FFFF (exhausted), and the receive
  // next PN after a frame with PN 0xFFFF_FFFF
  localparam int unsigned PnStateBits = 33;
  localparam logic [PnStateBits-1:0] PnOne = PnStateBits'(1);

  typedef struct packed {
    logic [31:0]            window;   // replay window, 0 = strict order
    logic [PnStateBits-1:0] tx_next;  // transmit next PN; bit 32 set: exhausted
    logic [PnStateBits-1:0] rx_next;  // receive next expected PN
  } jice_ctx_pn_t;

  localparam int unsigned PnWordWidth = $bits(jice_ctx_pn_t);
  // PN RAM word: the PN word, then the check bits of its two code words (63:0 and 97:64)
  localparam int unsigned PnEccWords = (PnWordWidth + EccDataBits - 1) / EccDataBits;
  localparam int unsigned PnRamWidth = PnWordWidth + EccCheckBits * PnEccWords;

  // Operations of the PN read-modify-write pipeline
  typedef enum logic [1:0] {
    PN_OP_START = 2'd0,  // frame start: start errors, protect takes the transmit PN
    PN_OP_END   = 2'd1,  // frame end of a validated frame: replay check and update
    PN_OP_SET   = 2'd2   // key-load write: install values or zero
  } jice_ctx_pn_op_e;

  // Direction bit of the inline frame start request
  localparam logic CtxInlProtect = 1'b0;

  // The usage policy forbids an inline frame: no inline use, a CMAC-only or no-mode context
  // (deny_gcm: frames are GCM), or not this direction (the look-aside fields are not read)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic jice_ctx_inl_policy_fail(jice_policy_t policy, logic dir);
    return !policy.allow_inline || policy.deny_gcm ||
           ((dir == CtxInlProtect) && !policy.allow_encrypt) ||
           ((dir != CtxInlProtect) && !policy.allow_decrypt);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : jice_ctx_pkg
