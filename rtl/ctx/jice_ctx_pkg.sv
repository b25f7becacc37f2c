// Context store definitions: the layout of the key word (key RAM) and of the PN word (PN RAM),
// their SECDED code words, the operations of the PN read-modify-write pipeline and the inline
// policy check.
//
// Key word, bits from the least significant end (q = Cfg.GhashLanes):
//   [255:0]                       key, block order from bit 255 (AES-128 uses [255:128])
//   [256 + 128*i +: 128]          H^(i+1), i = 0..q-1, block order
//   ctrl_lsb = 256 + 128*q:
//   [ctrl_lsb +  0 +: 96]         IV base of the inline port: SCI || 0^32 (GCM-AES) or
//                                 (SSCI || 0^64) XOR salt (GCM-AES-XPN); IV = base ^ (0^32 || PN)
//   [ctrl_lsb + 96 +: P]          usage policy (jice_policy_t, P = its width)
//   [ctrl_lsb + 96 + P]           installed
//   [ctrl_lsb + 97 + P +: 2]      key size (jice_key_size_e)
//   ecc_lsb = ctrl_lsb + 99 + P:  8 check bits per 64 data bits (code word i at ecc_lsb + 8*i)
//   the rest up to the word width reserved, written zero
// The word width rounds the data and check bits up to whole 256-bit macro columns: 1024 bits at
// q = 4 (four 256x256 macros at 256 contexts), 768 bits at q = 2.
// PN word (jice_ctx_pn_t, 163 bits) and its 24 check bits: 187 bits in the PN RAM.
package jice_ctx_pkg;

  import jice_pkg::*;
  import jice_secded_pkg::*;

  localparam int unsigned CtxColumnBits = 256;
  // The key-size encoding that jice_key_size_e leaves unused: an install with it is refused
  localparam logic [1:0] CtxKeySizeReserved = 2'd3;
  localparam int unsigned CtxKeyLsb = 0;
  localparam int unsigned CtxHpowLsb = CtxKeyLsb + KeyBits;
  // Offsets of the control fields from the first bit after the H powers
  localparam int unsigned CtxIvBaseBits = 96;
  localparam int unsigned CtxPolicyBits = $bits(jice_policy_t);
  localparam int unsigned CtxIvBaseOfs = 0;
  localparam int unsigned CtxPolicyOfs = CtxIvBaseOfs + CtxIvBaseBits;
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

  // Address folded into the check bits: code word w of the word of context c is stored with its
  // Hamming check bits XOR F = (c >> w[0]) XOR w (seven bits: c[6:0] in even code words, c[7:1]
  // in odd ones) and its parity bit XOR the parity of F, so the stored word is a code word only
  // for its own address. A word read at another address of the same RAM differs from the
  // expected fold by a nonzero F in code word 0 or 1 (a context difference d has d[6:0] or
  // d[7:1] nonzero) and by an even number of check bits: an even-parity nonzero syndrome, which
  // the decoder reports as uncorrectable. w is the word index: the code word's number in the key
  // word, and EccPnWordBase plus its number in the PN word.
  localparam int unsigned EccHammingBits = EccCheckBits - 1;
  localparam int unsigned EccFoldCtxBits = 8;
  localparam int unsigned EccPnWordBase = 64;

  function automatic logic [EccCheckBits-1:0] jice_ctx_ecc_fold(int unsigned word,
                                                                logic [EccFoldCtxBits-1:0] ctx);
    logic [EccHammingBits-1:0] fold;
    fold = EccHammingBits'(ctx >> (word & 1)) ^ EccHammingBits'(word);
    return {^fold, fold};
  endfunction

  // The parities of the context bits that the fold's parity bit needs: bit 0 of the seven bits
  // of the even code words, bit 1 of the odd ones. A read registers them with its context, so
  // that its fold is a constant XOR of register bits (no XOR tree before the decoder).
  function automatic logic [1:0] jice_ctx_ecc_fold_par(logic [EccFoldCtxBits-1:0] ctx);
    return {^EccHammingBits'(ctx >> 1), ^EccHammingBits'(ctx)};
  endfunction

  // jice_ctx_ecc_fold from the context and its registered parities
  function automatic logic [EccCheckBits-1:0] jice_ctx_ecc_fold_reg(
    int unsigned word, logic [EccFoldCtxBits-1:0] ctx, logic [1:0] par);
    logic [EccHammingBits-1:0] w;
    w = EccHammingBits'(word);
    return {par[word&1] ^ (^w), EccHammingBits'(ctx >> (word & 1)) ^ w};
  endfunction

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
  // "Receive replay state"; "Context store", "Context word layout")
  // ---------------------------------------------------------------------------------------------
  // PNs are 65 bits: the state after the suite's last PN M (2^32 - 1, or 2^64 - 1 for XPN) is
  // M + 1, a value and not a wrap. Transmit: M + 1 is the exhausted state. Receive: the lowest
  // acceptable PN is M + 1 once the frame with PN M was validated with window 0.
  localparam int unsigned PnStateBits = 65;
  localparam logic [PnStateBits-1:0] PnOne = PnStateBits'(1);
  // Bit that is set past the last PN of a suite
  localparam int unsigned PnEndBit32 = 32;
  localparam int unsigned PnEndBit64 = 64;

  typedef struct packed {
    logic                   xpn;        // cipher suite: GCM-AES-XPN (64-bit PNs)
    logic [31:0]            window;     // replay window, 0 = strict order
    logic [PnStateBits-1:0] tx_next;    // transmit next PN; past the last PN: exhausted
    logic [PnStateBits-1:0] rx_lowest;  // lowest acceptable PN (at least 1 once installed)
  } jice_ctx_pn_t;

  localparam int unsigned PnWordWidth = $bits(jice_ctx_pn_t);
  // PN RAM word: the PN word, then the check bits of its code words (63:0, 127:64, 162:128)
  localparam int unsigned PnEccWords = (PnWordWidth + EccDataBits - 1) / EccDataBits;
  localparam int unsigned PnRamWidth = PnWordWidth + EccCheckBits * PnEccWords;

  // Operations of the PN read-modify-write pipeline
  typedef enum logic [2:0] {
    PN_OP_START  = 3'd0,  // frame start: start errors, protect takes the transmit PN
    PN_OP_END    = 3'd1,  // frame end of a validated frame: replay check and update
    PN_OP_SET    = 3'd2,  // install or zeroize one: the whole word
    PN_OP_SET_TX = 3'd3,  // transmit next PN := max(itself, value)
    PN_OP_SET_RX = 3'd4,  // lowest acceptable PN := max(itself, value)
    PN_OP_READ   = 3'd5   // PN state read back, unchanged
  } jice_ctx_pn_op_e;

  // The transmit next PN is past the last PN of the suite
  function automatic logic jice_ctx_pn_exhausted(logic xpn, logic [PnStateBits-1:0] tx_next);
    return xpn ? tx_next[PnEndBit64] : tx_next[PnEndBit32];
  endfunction

  // Recovery of an XPN frame's 64-bit PN from the SecTAG's 32 bits and the lowest acceptable PN
  // (IEEE 802.1AE-2018): the epoch of the lowest PN, or the one above it when the 32 bits are
  // below its low half. The compare and the increment run side by side; where no epoch above
  // exists the result wraps below the lowest PN and fails the replay check (a lowest PN of 2^64,
  // bit 64, admits nothing: its upper half reads zero here).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] jice_ctx_pn_recover(logic [31:0] pn_lo,
                                                      logic [PnStateBits-1:0] lowest);
    logic [31:0] hi;
    logic [31:0] hi_next;
    hi      = lowest[63:32];
    hi_next = hi + 32'd1;
    return {(pn_lo < lowest[31:0]) ? hi_next : hi, pn_lo};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
