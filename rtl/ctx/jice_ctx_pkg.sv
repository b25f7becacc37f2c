// Context store definitions: the layout of the key word (key RAM) and of the PN word (PN RAM),
// the operations of the PN read-modify-write pipeline and the inline policy check.
//
// Key word, bits from the least significant end (q = Cfg.GhashLanes):
//   [255:0]                       key, block order from bit 255 (AES-128 uses [255:128])
//   [256 + 128*i +: 128]          H^(i+1), i = 0..q-1, block order
//   ctrl_lsb = 256 + 128*q:
//   [ctrl_lsb +  0 +: 64]         SCI (secure channel identifier of the inline port)
//   [ctrl_lsb + 64 +: 13]         usage policy (jice_policy_t)
//   [ctrl_lsb + 77]               installed
//   [ctrl_lsb + 78 +: 2]          key size (jice_key_size_e)
//   the rest up to the word width reserved, written zero
// The word width rounds the used bits up to whole 256-bit macro columns: 1024 bits at q = 4
// (four 256x256 macros at 256 contexts), 768 bits at q = 2. The positions that depend on q are
// functions of the lane count; the modules declare them as localparams from Cfg.GhashLanes.
// PN word (jice_ctx_pn_t, 98 bits): replay window, transmit next PN and receive next PN.
package jice_ctx_pkg;

  import jice_pkg::*;

  localparam int unsigned CtxColumnBits = 256;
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

  // Bits a key word uses for q H powers
  function automatic int unsigned jice_ctx_used_bits(int unsigned ghash_lanes);
    return jice_ctx_ctrl_lsb(ghash_lanes) + CtxCtrlBits;
  endfunction

  // Key RAM word width for q H powers: whole macro columns
  function automatic int unsigned jice_ctx_word_width(int unsigned ghash_lanes);
    return ((jice_ctx_used_bits(ghash_lanes) + CtxColumnBits - 1) / CtxColumnBits) * CtxColumnBits;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // PN state of the inline port (doc/inline.rst, "Transmit PN", "Receive replay state")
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

  // Operations of the PN read-modify-write pipeline
  typedef enum logic [1:0] {
    PN_OP_START = 2'd0,  // frame start: start errors, protect takes the transmit PN
    PN_OP_END   = 2'd1,  // frame end of a validated frame: replay check and update
    PN_OP_SET   = 2'd2   // key-load write: install values or zero
  } jice_ctx_pn_op_e;

  // Direction bit of the inline frame start request
  localparam logic CtxInlProtect = 1'b0;

  // The usage policy forbids an inline frame: no inline use, or not this direction (the
  // look-aside fields are not read)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic jice_ctx_inl_policy_fail(jice_policy_t policy, logic dir);
    return !policy.allow_inline || ((dir == CtxInlProtect) && !policy.allow_encrypt) ||
           ((dir != CtxInlProtect) && !policy.allow_decrypt);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : jice_ctx_pkg
