// Constants of the specification that the reference model and the bus checkers use, typed in
// from the programming model (sections "Descriptor", "Completion record", "Status codes",
// "Key-load port"), the inline stream port (sideband word, egress status), the architecture
// specification (AddrWidth and IdWidth, of the configuration package) and the AMBA AXI4 protocol
// (burst and response encodings, 4 KiB pages), never taken from the RTL packages: a wrong field
// position or mask in the design then shows as a mismatch instead of being copied into the
// prediction. The class is a scope for the constants and is never constructed;
// jice_ref_spec_check compares the RTL packages' encodings with it at elaboration.
class jice_ref_spec;

  // -----------------------------------------------------------------------------------------------
  // Descriptor: 64 bytes, eight little-endian 64-bit words
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescWords = 8;
  // word 0
  localparam int unsigned CtxLsb = 0;  // [7:0] context number
  localparam int unsigned CtxBits = 8;
  localparam int unsigned DirBit = 8;  // 0 encrypt, 1 decrypt
  localparam int unsigned GmacBit = 9;  // authenticate the AAD only
  localparam int unsigned GatherBit = 10;  // 0 compact, 1 gather and scatter lists
  localparam int unsigned IrqBit = 11;  // raise IRQ_STATUS.CPL of the queue
  localparam int unsigned CmacBit = 12;  // AES-CMAC job: DIR 0 generate, 1 verify
  localparam int unsigned TagLenLsb = 16;  // [20:16] tag bytes (CMAC: MAC bytes)
  localparam int unsigned TagLenBits = 5;
  localparam int unsigned IvLenLsb = 24;  // [30:24] IV bytes
  localparam int unsigned IvLenBits = 7;
  localparam int unsigned AadLenLsb = 32;  // [47:32] AAD bytes
  localparam int unsigned TextLenLsb = 48;  // [63:48] text bytes (CMAC: message bytes)
  localparam int unsigned LenBits = 16;
  // reserved bits: word 0 bits 15:13, 23:21 and 31; word 1 bits 63:32; word 7 when the IV of a
  // GCM job sits behind a pointer
  localparam bit [63:0] W0Reserved = (64'h7 << 13) | (64'h7 << 21) | (64'h1 << 31);
  localparam bit [63:0] W1Reserved = 64'hffff_ffff << 32;
  // word 1 [31:0] cookie; words 2 to 5 the AAD, text, output and tag pointers (list pointers in
  // the gather form); words 6 and 7 the IV bytes 0..15 or, past IvInlineBytes, the IV pointer
  localparam int unsigned CookieBits = 32;
  localparam int unsigned AadPtrWord = 2;
  localparam int unsigned TextPtrWord = 3;
  localparam int unsigned OutPtrWord = 4;
  localparam int unsigned TagPtrWord = 5;
  localparam int unsigned IvWord = 6;

  // Field limits
  localparam int unsigned IvMinBytes = 1;
  localparam int unsigned IvMaxBytes = 64;
  localparam int unsigned IvInlineBytes = 16;  // IVs up to this length sit in words 6 and 7
  localparam int unsigned ListAlignBytes = 16;  // gather and scatter list pointers
  localparam int unsigned AddrWidth = SpecAddrWidth;  // pointer bits (AXI4 address bits)

  // Tag lengths that NIST SP 800-38D allows and the descriptor accepts: 4, 8, 12 to 16 bytes
  static function bit tag_len_ok(int unsigned len);
    return (len == 4) || (len == 8) || (len >= 12 && len <= 16);
  endfunction

  // MAC lengths of a CMAC job ("AES-CMAC jobs"): 1 to 16 bytes; IV_LEN and AAD_LEN must be 0,
  // the GMAC bit clear; words 2, 4, 6 and 7 are ignored
  localparam int unsigned MacMinBytes = 1;
  localparam int unsigned MacMaxBytes = 16;

  static function bit mac_len_ok(int unsigned len);
    return (len >= MacMinBytes) && (len <= MacMaxBytes);
  endfunction

  // CMAC subkey step of NIST SP 800-38B, section 6.1: x << 1, XOR R (0x87) when the most
  // significant bit of x is set; K1 = step(L), K2 = step(K1) with L = E(K, 0^128) = H
  localparam bit [127:0] CmacR = 128'h87;

  static function bit [127:0] cmac_subkey_step(bit [127:0] x);
    return {x[126:0], 1'b0} ^ (x[127] ? CmacR : 128'h0);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Gather and scatter list entry: 16 bytes
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned ListEntryBytes = 16;
  localparam int unsigned ListPtrOffset = 0;  // bytes 0..7: pointer
  localparam int unsigned ListLenOffset = 8;  // bytes 8..9: length, 1..65535
  localparam bit [63:0] ListLenMask = 64'hffff;  // of the entry's second word
  // bytes 10..15 reserved (ignored by the engine)
  localparam int unsigned MaxListEntries = 8;

  // -----------------------------------------------------------------------------------------------
  // Completion record: 16 bytes, two little-endian 64-bit words
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned CplBytes = 16;
  localparam int unsigned CplStatusLsb = 0;  // word 0 [7:0]
  localparam int unsigned CplDetailLsb = 8;  // word 0 [15:8]
  localparam int unsigned CplQueueLsb = 16;  // word 0 [23:16]
  localparam int unsigned CplPhaseBit = 24;  // word 0 [24]
  localparam int unsigned CplIdxLsb = 32;  // word 0 [47:32]
  // word 1 [31:0] cookie; the bits not listed are written as zero

  // Phase of the record of descriptor index idx on a ring of 2^ring_log2 entries: 1 on the
  // first pass of the ring (indices 0 .. size - 1), flipped on every wrap: NOT bit ring_log2
  static function bit cpl_phase(bit [15:0] idx, int unsigned ring_log2);
    return !idx[ring_log2];
  endfunction

  // Status codes of the completion record
  typedef enum bit [7:0] {
    ST_OK          = 8'h00,
    ST_AUTH_FAIL   = 8'h01,
    ST_RD_ERR      = 8'h02,
    ST_WR_ERR      = 8'h03,
    ST_MALFORMED   = 8'h04,
    ST_NO_KEY      = 8'h05,
    ST_DESC_RD_ERR = 8'h06,
    ST_POLICY      = 8'h07,
    ST_CTX_ERR     = 8'h08
  } status_e;

  // DETAIL of ST_MALFORMED
  typedef enum bit [7:0] {
    MAL_NONE      = 8'h00,
    MAL_RESERVED  = 8'h01,  // a reserved bit set
    MAL_IV_LEN    = 8'h02,  // IV_LEN outside 1..64
    MAL_TAG_LEN   = 8'h03,  // TAG_LEN not 4, 8, 12..16
    MAL_CTX       = 8'h04,  // CTX not below NumContexts
    MAL_GMAC_TEXT = 8'h05,  // GMAC with TEXT_LEN
    MAL_ADDR      = 8'h06,  // a pointer in use with bits at or above AddrWidth
    MAL_LIST      = 8'h07,  // list pointer, over eight entries, zero length or sum mismatch
    MAL_CMAC_AAD  = 8'h08,  // CMAC with AAD_LEN > 0
    MAL_CMAC_IV   = 8'h09,  // CMAC with IV_LEN > 0
    MAL_MAC_LEN   = 8'h0A,  // CMAC with TAG_LEN 0 or over 16
    MAL_CMAC_GMAC = 8'h0B   // CMAC with the GMAC bit
  } detail_e;

  // -----------------------------------------------------------------------------------------------
  // Usage policy of a context (programming model, "Key-load port", field POLICY; "Status codes",
  // ST_POLICY): set with the key by an install, cleared by a zeroize
  // -----------------------------------------------------------------------------------------------
  // From bit 14 down: modes (deny_gcm, allow_cmac: 0 GCM and GMAC only, 1 GCM, GMAC and CMAC,
  // 3 CMAC only, 2 none), queues, gmac_only, allow_inline, allow_lookaside, allow_decrypt,
  // allow_encrypt
  typedef struct packed {
    bit       deny_gcm;         // no GCM or GMAC job and no inline frame
    bit       allow_cmac;       // CMAC jobs
    bit [7:0] queues;           // a bit per look-aside queue allowed to use the context
    bit       gmac_only;        // GCM look-aside jobs without text only
    bit       allow_inline;     // inline frames
    bit       allow_lookaside;  // look-aside jobs
    bit       allow_decrypt;    // look-aside decryption and CMAC verify, inline validate
    bit       allow_encrypt;    // look-aside encryption, GMAC and CMAC generate, inline protect
  } policy_t;

  localparam policy_t PolicyAll = '{
    deny_gcm: 1'b0,
    allow_cmac: 1'b1,
    queues: 8'hff,
    gmac_only: 1'b0,
    allow_inline: 1'b1,
    allow_lookaside: 1'b1,
    allow_decrypt: 1'b1,
    allow_encrypt: 1'b1
  };

  // The policy lets a look-aside job run: look-aside use allowed, the queue's bit set, the
  // direction allowed (a decryption is DIR set without GMAC, a CMAC verify DIR set; encryption,
  // GMAC and CMAC generate need allow_encrypt), the mode allowed (CMAC: allow_cmac; GCM and
  // GMAC: deny_gcm clear), and for a GCM job no text on a gmac_only context
  static function bit policy_allows(policy_t p, int unsigned queue_idx, bit dir, bit gmac,
                                    int unsigned text_len, bit cmac = 1'b0);
    bit decrypt;
    decrypt = dir && !gmac;
    if (!p.allow_lookaside) return 1'b0;
    if (queue_idx >= 8 || !p.queues[queue_idx]) return 1'b0;
    if (decrypt && !p.allow_decrypt) return 1'b0;
    if (!decrypt && !p.allow_encrypt) return 1'b0;
    if (cmac) return p.allow_cmac;
    if (p.deny_gcm) return 1'b0;
    if (p.gmac_only && text_len != 0) return 1'b0;
    return 1'b1;
  endfunction

  // The modes of a context (programming model, "Key-load port", POLICY bits 14:13, from the top:
  // deny_gcm, allow_cmac): 0 GCM and GMAC only, 1 GCM, GMAC and CMAC, 3 CMAC only, 2 none. Kept
  // here beside policy_t (POLICY bits 12:0), with the field names and values of the
  // specification.
  typedef struct packed {
    bit deny_gcm;    // no GCM or GMAC job and no inline frame
    bit allow_cmac;  // AES-CMAC jobs
  } mode_use_t;

  localparam mode_use_t UseGcmOnly = '{deny_gcm: 1'b0, allow_cmac: 1'b0};
  localparam mode_use_t UseCmacOnly = '{deny_gcm: 1'b1, allow_cmac: 1'b1};
  localparam mode_use_t UseBoth = '{deny_gcm: 1'b0, allow_cmac: 1'b1};
  localparam mode_use_t UseNone = '{deny_gcm: 1'b1, allow_cmac: 1'b0};

  // The policy lets a CMAC job run: look-aside use allowed, the queue's bit set, CMAC allowed,
  // and the direction allowed (generate as encryption, verify as decryption); gmac_only does not
  // restrict CMAC jobs
  static function bit cmac_policy_allows(policy_t p, mode_use_t u, int unsigned queue_idx, bit dir);
    if (!u.allow_cmac || !p.allow_lookaside) return 1'b0;
    if (queue_idx >= 8 || !p.queues[queue_idx]) return 1'b0;
    if (dir && !p.allow_decrypt) return 1'b0;
    if (!dir && !p.allow_encrypt) return 1'b0;
    return 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Key-load port (programming model, "Key-load port"): field widths and encodings
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned KlOpBits = 3;  // OP
  localparam int unsigned KeySizeBits = 2;  // KEY_SIZE
  localparam int unsigned KeyBits = 256;  // KEY, block order from bit 255
  localparam int unsigned SciBits = 64;  // SCI
  localparam int unsigned SsciBits = 32;  // SSCI (XPN)
  localparam int unsigned SaltBits = 96;  // SALT (XPN)
  localparam int unsigned ReplayWindowBits = 32;  // REPLAY_WINDOW
  localparam int unsigned NextPnBits = 64;  // NEXT_PN
  localparam int unsigned PnStateBits = 65;  // TX_NEXT_PN, RX_LOWEST_PN of the PN operations
  localparam int unsigned PolicyBits = 15;  // POLICY
  localparam int unsigned KlStatusBits = 3;  // response status

  typedef enum bit [KlOpBits-1:0] {
    KL_INSTALL   = 3'd0,
    KL_ZERO_ONE  = 3'd1,
    KL_ZERO_ALL  = 3'd2,
    KL_SET_TX_PN = 3'd3,
    KL_SET_RX_PN = 3'd4,
    KL_READ_PN   = 3'd5
  } kl_op_e;

  typedef enum bit [KeySizeBits-1:0] {
    KEY_128 = 2'd0,
    KEY_192 = 2'd1,
    KEY_256 = 2'd2
  } key_size_e;

  // Response codes in the order the programming model lists them
  typedef enum bit [KlStatusBits-1:0] {
    KLR_OK         = 3'd0,
    KLR_BAD_CTX    = 3'd1,  // context number not below NumContexts
    KLR_BAD_SIZE   = 3'd2,  // key size not built (or not a key size)
    KLR_BAD_OP     = 3'd3,  // not an operation
    KLR_BAD_PN     = 3'd4,  // a PN of 2^32 or more for a context of 32-bit PNs
    KLR_BAD_WINDOW = 3'd5,  // XPN install with a replay window above 2^30
    KLR_ECC_ERR    = 3'd6   // PN operation: uncorrectable PN word
  } kl_status_e;

  // -----------------------------------------------------------------------------------------------
  // Inline stream port ("Inline stream port", sections "Frame format", "GCM mapping", "Egress")
  // -----------------------------------------------------------------------------------------------
  // Sideband word on the first ingress beat: the fields in the order the specification lists
  // them, from the most significant bit; each as wide as its range (CTX a context number, MODE
  // with the value 3 malformed, CONF_OFFSET 0..127, AAD_LEN up to 64 plus out-of-range values)
  typedef struct packed {
    bit [CtxBits-1:0] ctx;
    bit               dir;          // 0 protect, 1 validate
    bit [1:0]         mode;         // INL_INTEGRITY 0, INL_CONF 1, INL_CONF_OFS 2
    bit [6:0]         conf_offset;
    bit [7:0]         aad_len;
    bit [31:0]        pn;           // validate: the frame's PN; protect: ignored
    bit [11:0]        reserved;     // bits 11:1 must be zero; bit 0, see SbRxErrBit
  } sideband_t;
  localparam int unsigned SidebandBits = $bits(sideband_t);
  // tuser bit 0 of a frame's last ingress beat: RX_ERR, the upstream receive error of the MAC
  // (on a one-beat frame the sideband's reserved bit 0, which is not checked as reserved)
  localparam int unsigned SbRxErrBit = 0;

  localparam bit [1:0] InlModeIntegrity = 2'd0;  // the whole frame but the ICV is AAD
  localparam bit [1:0] InlModeConf = 2'd1;  // AAD_LEN bytes of AAD, the user data is text
  localparam bit [1:0] InlModeConfOfs = 2'd2;  // AAD_LEN + CONF_OFFSET bytes of AAD, then text

  // Egress status on the last egress beat ("Egress"): the error flags in bits 7:0 (zero when the
  // frame is good), the frame's direction in bit 8 and its context in bits 16:9, both as the
  // frame's sideband word gave them. Bit positions:
  localparam int unsigned EsIcvFail = 0;  // validate: ICV mismatch
  localparam int unsigned EsReplayFail = 1;  // validate: PN below the lowest acceptable PN
  localparam int unsigned EsNoKey = 2;  // the context holds no key
  localparam int unsigned EsPnExhaust = 3;  // protect: the transmit PN is used up
  localparam int unsigned EsMalformed = 4;  // sideband or frame length outside the limits
  localparam int unsigned EsPolicyFail = 5;  // the usage policy forbids the frame
  localparam int unsigned EsCtxErr = 6;  // uncorrectable context-word error
  localparam int unsigned EsRxErr = 7;  // upstream error flag on the frame's last ingress beat
  localparam int unsigned EsFlagBits = 8;
  localparam int unsigned EsDir = 8;  // 0 protect, 1 validate
  localparam int unsigned EsCtxLsb = 9;  // context, CtxBits bits
  localparam int unsigned EgressStatusBits = EsCtxLsb + CtxBits;

  // The flags as a packed struct, from bit 7 down
  typedef struct packed {
    bit rx_err;
    bit ctx_err;
    bit policy_fail;
    bit malformed;
    bit pn_exhaust;
    bit no_key;
    bit replay_fail;
    bit icv_fail;
  } egress_status_t;

  // The whole status word, from its top bit down
  typedef struct packed {
    bit [CtxBits-1:0] ctx;
    bit               dir;
    egress_status_t   flags;
  } egress_word_t;

  // -----------------------------------------------------------------------------------------------
  // AXI4 master
  // -----------------------------------------------------------------------------------------------
  localparam bit [1:0] AxiBurstIncr = 2'b01;
  localparam bit [1:0] AxiRespOkay = 2'b00;
  localparam bit [1:0] AxiRespExOkay = 2'b01;
  localparam bit [1:0] AxiRespSlv = 2'b10;
  localparam bit [1:0] AxiRespDec = 2'b11;
  localparam int unsigned AxiMaxBurstBeats = 16;  // bursts of up to 16 beats
  localparam int unsigned AxiPageBytes = 4096;  // no burst crosses a 4 KiB boundary
  localparam bit [3:0] AxiCache = 4'b0011;  // normal, non-cacheable, bufferable
  localparam bit [2:0] AxiProt = 3'b010;  // non-secure data, unprivileged
  localparam int unsigned AxiWriteId = 0;  // AWID of every write
  localparam int unsigned IdWidth = SpecIdWidth;  // AXI4 ID bits

endclass : jice_ref_spec
