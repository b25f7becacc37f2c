// Context store definitions: the layout of one context word in the single-port RAM.
//
// Bits from the least significant end (q = GhashLanes):
//   [255:0]                       key, block order from bit 255 (AES-128 uses [255:128])
//   [256 + 128*i +: 128]          H^(i+1), i = 0..q-1, block order
//   CtxCtrlLsb = 256 + 128*q:
//   [CtxCtrlLsb +   0 +: 32]      transmit PN (reserved, written zero)
//   [CtxCtrlLsb +  32 +: 32]      PN exhaustion threshold (reserved, written zero)
//   [CtxCtrlLsb +  64 +: 64]      receive replay state (reserved, written zero)
//   [CtxCtrlLsb + 128 +: 32]      usage policy (reserved, written zero)
//   [CtxCtrlLsb + 160]            installed
//   [CtxCtrlLsb + 161 +: 2]       key size (jice_key_size_e)
//   the rest up to CtxWordWidth   reserved, written zero
// CtxWordWidth rounds the used bits up to whole 256-bit macro columns: 1024 bits at q = 4 (four
// 256x256 macros at 256 contexts), 768 bits at q = 2.
package jice_ctx_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  localparam int unsigned CtxColumnBits = 256;
  localparam int unsigned CtxKeyLsb = 0;
  localparam int unsigned CtxHpowLsb = CtxKeyLsb + KeyBits;
  localparam int unsigned CtxCtrlLsb = CtxHpowLsb + GhashLanes * BlockBits;
  // Fields reserved for the inline port and the usage policy: no unit reads them yet
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CtxTxPnLsb = CtxCtrlLsb;
  localparam int unsigned CtxPnThrLsb = CtxCtrlLsb + 32;
  localparam int unsigned CtxReplayLsb = CtxCtrlLsb + 64;
  localparam int unsigned CtxPolicyLsb = CtxCtrlLsb + 128;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned CtxInstalledBit = CtxCtrlLsb + 160;
  localparam int unsigned CtxKeySizeLsb = CtxCtrlLsb + 161;
  localparam int unsigned CtxUsedBits = CtxCtrlLsb + 163;
  localparam int unsigned CtxWordWidth    =
    ((CtxUsedBits + CtxColumnBits - 1) / CtxColumnBits) * CtxColumnBits;

  typedef logic [CtxWordWidth-1:0] ctx_word_t;

  // Word of an installed context; the reserved fields start at zero
  function automatic ctx_word_t ctx_pack(jice_key_size_e key_size, logic [KeyBits-1:0] key,
                                         jice_hpow_t hpow);
    ctx_word_t w;
    w = '0;
    w[CtxKeyLsb+:KeyBits] = key;
    for (int unsigned i = 0; i < GhashLanes; i++) begin
      w[CtxHpowLsb+BlockBits*i+:BlockBits] = hpow[i];
    end
    w[CtxInstalledBit] = 1'b1;
    w[CtxKeySizeLsb+:2] = key_size;
    return w;
  endfunction

  // The fields of a word that the formatter needs
  function automatic jice_ctx_t ctx_unpack(ctx_word_t w);
    jice_ctx_t c;
    c.installed = w[CtxInstalledBit];
    c.key_size  = jice_key_size_e'(w[CtxKeySizeLsb+:2]);
    c.key       = w[CtxKeyLsb+:KeyBits];
    for (int unsigned i = 0; i < GhashLanes; i++) begin
      c.hpow[i] = w[CtxHpowLsb+BlockBits*i+:BlockBits];
    end
    return c;
  endfunction

endpackage : jice_ctx_pkg
