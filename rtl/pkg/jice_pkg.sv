// Shared definitions of Jerez-ICE: widths, encodings, the descriptor and completion layouts, and
// the packed structs of the inter-unit streams whose layout does not depend on the configuration
// (the others are declared from the configuration by jice_cfg_types.svh).
//
// The architecture specification (sections "Interfaces between units" and "Programming model")
// is the reference for every field. Byte order: a "bus-order" word holds stream byte i at bits
// [8i+7:8i], as on the AXI4 data bus; a "block-order" 128-bit block holds byte 0 at bits
// [127:120], as the GCM specification writes bit strings. Conversion is a byte reversal.
package jice_pkg;

  // ---------------------------------------------------------------------------------------------
  // Widths that every configuration shares
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AddrWidth = 48;  // AXI4 address bits
  localparam int unsigned IdWidth = 4;  // AXI4 ID bits: up to 16 outstanding read bursts
  localparam int unsigned BlockBits = 128;
  localparam int unsigned BlockBytes = 16;
  localparam int unsigned KeyBits = 256;
  localparam int unsigned BlkCntWidth = 5;  // byte count of one block, 0..16
  localparam int unsigned CtxWidth = 8;  // context field of descriptors
  localparam int unsigned LenWidth = 16;  // AAD, text and segment bytes
  localparam int unsigned IdxWidth = 16;  // ring index
  localparam int unsigned UserWidth = 8;  // read request user field

  // ---------------------------------------------------------------------------------------------
  // Specification limits
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IvMinBytes = 1;
  localparam int unsigned IvMaxBytes = 64;
  localparam int unsigned IvInlineBytes = 16;  // IVs up to this length sit in the descriptor
  localparam int unsigned MaxListEntries = 8;  // entries per gather or scatter list
  localparam int unsigned SegCountWidth = $clog2(MaxListEntries + 1);  // entries of one list, 0..8
  localparam int unsigned ListEntryBytes = 16;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned WrrWeightWidth = 4;  // queue weight, jobs per round (0 counts as 1)
  localparam int unsigned RingLog2Width = 4;  // ring size exponent field
  localparam int unsigned MinRingLog2 = 2;  // ring of 4 entries
  localparam int unsigned MaxRingLog2 = 12;  // ring of 4096 entries

  // ---------------------------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KEY_128 = 2'd0,
    KEY_192 = 2'd1,
    KEY_256 = 2'd2
  } jice_key_size_e;

  // Completion status
  typedef enum logic [7:0] {
    ST_OK          = 8'h00,  // job done, tag written or tag matched
    ST_AUTH_FAIL   = 8'h01,  // decryption: computed tag differs from the expected tag
    ST_RD_ERR      = 8'h02,  // SLVERR or DECERR on an IV, AAD, text, tag or list read
    ST_WR_ERR      = 8'h03,  // SLVERR or DECERR on an output or tag write
    ST_MALFORMED   = 8'h04,  // descriptor field outside the specification; detail says which
    ST_NO_KEY      = 8'h05,  // context holds no installed key
    ST_DESC_RD_ERR = 8'h06,  // SLVERR or DECERR on the descriptor fetch
    ST_POLICY      = 8'h07,  // the context's usage policy forbids the job
    ST_CTX_ERR     = 8'h08,  // uncorrectable (double-bit) ECC error in the context's key word
    ST_JOB_ERR     = 8'h09   // the tag unit joined a job's info with another job's entry
  } jice_status_e;

  // Detail code of ST_MALFORMED
  typedef enum logic [7:0] {
    MAL_NONE      = 8'h00,
    MAL_RESERVED  = 8'h01,  // a reserved bit is set
    MAL_IV_LEN    = 8'h02,  // IV length 0 or over 64 bytes
    MAL_TAG_LEN   = 8'h03,  // tag length not 4, 8 or 12 to 16 bytes
    MAL_CTX       = 8'h04,  // context number not below NumContexts
    MAL_GMAC_TEXT = 8'h05,  // GMAC-only job with a text length
    MAL_ADDR      = 8'h06,  // pointer bits above AddrWidth set
    MAL_LIST      = 8'h07,  // list over MaxListEntries, zero-length entry or length sum mismatch
    MAL_CMAC_AAD  = 8'h08,  // CMAC job with an AAD length or an AAD list
    MAL_CMAC_IV   = 8'h09,  // CMAC job with an IV length
    MAL_MAC_LEN   = 8'h0A,  // CMAC job with a MAC length of 0 or over 16 bytes
    MAL_CMAC_GMAC = 8'h0B   // CMAC job with the GMAC bit
  } jice_mal_e;

  // Read DMA clients
  typedef enum logic [2:0] {
    RD_DESC = 3'd0,  // descriptors (scheduler)
    RD_LIST = 3'd1,  // gather and scatter list entries (scheduler)
    RD_IV   = 3'd2,  // IV longer than the inline field (formatter)
    RD_AAD  = 3'd3,  // AAD segments (formatter)
    RD_TEXT = 3'd4,  // text segments (formatter)
    RD_TAG  = 3'd5   // expected tag of a decryption (formatter)
  } jice_rd_client_e;

  // Crypto items, formatter to crypto core
  typedef enum logic [2:0] {
    ITEM_J0   = 3'd0,  // E(K, J0) for the tag unit
    ITEM_AAD  = 3'd1,  // AAD block: GHASH only
    ITEM_TEXT = 3'd2,  // text block: counter through AES, XOR, GHASH of the ciphertext
    ITEM_LEN  = 3'd3,  // length block: GHASH only, last block of the data hash
    ITEM_TAG  = 3'd4,  // expected tag of a decryption: to the tag unit
    ITEM_END  = 3'd5,  // job without crypto work (malformed, no key): status only
    // CMAC message block, block order, to the chaining unit: the last block of a message is
    // already XORed with K1 (complete block) or padded with 10* and XORed with K2; hash_first
    // marks the first block of the message, hash_last the last, whose cipher output is the MAC;
    // job_last is on the last block of a generate job and on the ITEM_TAG of a verify job
    ITEM_CMAC = 3'd6
  } jice_item_kind_e;

  // Key-load port
  typedef enum logic [2:0] {
    KL_INSTALL   = 3'd0,
    KL_ZERO_ONE  = 3'd1,
    KL_ZERO_ALL  = 3'd2,
    KL_SET_TX_PN = 3'd3,  // transmit next PN := max(itself, next_pn, 1)
    KL_SET_RX_PN = 3'd4,  // lowest acceptable PN := max(itself, next_pn, 1)
    KL_READ_PN   = 3'd5   // PN state of the context, unchanged
  } jice_kl_op_e;

  typedef enum logic [2:0] {
    KLR_OK         = 3'd0,
    KLR_BAD_CTX    = 3'd1,  // context number not below NumContexts
    KLR_BAD_SIZE   = 3'd2,  // key size not built in this configuration
    KLR_BAD_OP     = 3'd3,
    KLR_BAD_PN     = 3'd4,  // a PN of 2^32 or more for a context of 32-bit PNs
    KLR_BAD_WINDOW = 3'd5,  // an XPN install with a replay window above 2^30
    KLR_ECC_ERR    = 3'd6   // PN operation: uncorrectable PN word
  } jice_kl_status_e;

  // Key-load field widths
  localparam int unsigned KlPnBits = 64;  // initial PN and the PN of the sets
  localparam int unsigned KlPnStateBits = 65;  // PN state read back: 2^32 or 2^64 is past the end
  localparam int unsigned KlSsciBits = 32;
  localparam int unsigned KlSaltBits = 96;
  localparam logic [31:0] KlXpnMaxWindow = 32'h4000_0000;  // 2^30

  // AXI4 encodings
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOk = 2'b01;
  localparam logic [1:0] AxiRespSlv = 2'b10;
  localparam logic [1:0] AxiRespDec = 2'b11;
  localparam int unsigned AxiMaxBurstBeats = 16;
  localparam int unsigned AxiPageBytes = 4096;

  // ---------------------------------------------------------------------------------------------
  // Descriptor (64 bytes, eight little-endian 64-bit words) and completion record (16 bytes)
  // ---------------------------------------------------------------------------------------------
  // word 0: control
  localparam int unsigned DescCtxLsb = 0;  // [7:0]   context
  localparam int unsigned DescDirBit = 8;  // [8]     0 encrypt, 1 decrypt
  localparam int unsigned DescGmacBit = 9;  // [9]     GMAC only: authenticate AAD, no text
  localparam int unsigned DescGatherBit = 10;  // [10]    0 compact, 1 gather and scatter lists
  localparam int unsigned DescIrqBit = 11;  // [11]    interrupt on completion
  localparam int unsigned DescCmacBit = 12;  // [12]    AES-CMAC: DIR 0 generate, 1 verify
  localparam int unsigned DescTagLenLsb = 16;  // [20:16] tag bytes: 4, 8, 12..16 (CMAC 1..16)
  localparam int unsigned DescIvLenLsb = 24;  // [30:24] IV bytes: 1..64 (CMAC 0)
  localparam int unsigned DescAadLenLsb = 32;  // [47:32] AAD bytes
  localparam int unsigned DescTextLenLsb = 48;  // [63:48] text bytes
  localparam logic [63:0] DescW0Reserved = 64'h0000_0000_80E0_E000;
  localparam int unsigned IvLenWidth = 7;  // IV bytes, 1..64
  localparam int unsigned TagLenWidth = 5;  // tag bytes, 4, 8, 12..16; CMAC MAC bytes 1..16
  localparam int unsigned CookieWidth = 32;  // word 1 [31:0]
  localparam int unsigned ListAlignBits = 4;  // list pointers: 16-byte aligned list entries
  // word 1: [31:0] cookie, returned in the completion; [63:32] reserved
  // word 2: AAD pointer (compact) or AAD gather list pointer (gather)
  // word 3: text pointer or text gather list pointer
  // word 4: output pointer or output scatter list pointer
  // word 5: tag pointer (encrypt and GMAC: written; decrypt: expected tag read)
  // words 6, 7: IV bytes 0..15 when IV length <= 16, else word 6 is the IV pointer
  // List entry (16 bytes): [63:0] pointer, [79:64] length in bytes (1..65535), rest reserved

  // Completion record word 0
  localparam int unsigned CplStatusLsb = 0;  // [7:0]   jice_status_e
  localparam int unsigned CplDetailLsb = 8;  // [15:8]  jice_mal_e for ST_MALFORMED
  localparam int unsigned CplQueueLsb = 16;  // [23:16] queue
  localparam int unsigned CplPhaseBit = 24;  // [24] phase: 1 on the first pass of the ring
  localparam int unsigned CplIdxLsb = 32;  // [47:32] descriptor index
  // Completion record word 1: [31:0] cookie, [63:32] reserved (zero)

  // ---------------------------------------------------------------------------------------------
  // AXI4 channels
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [2:0]           prot;   // AxPROT: Q_PROT of the transaction's queue
  } jice_axi_ax_t;  // AR and AW

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } jice_axi_b_t;

  // ---------------------------------------------------------------------------------------------
  // Read DMA streams
  // ---------------------------------------------------------------------------------------------
  // One segment of a read stream. Segments with last = 0 are packed with the next segment of
  // the same client into one contiguous byte stream; last = 1 closes the stream.
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [LenWidth-1:0]  len;     // bytes, 1..65535
    jice_rd_client_e      client;
    logic [UserWidth-1:0] user;    // returned on every word of the stream
    logic [2:0]           qid;     // queue of the descriptor or job (ARPROT from its Q_PROT)
    logic                 last;
  } jice_rd_req_t;

  // ---------------------------------------------------------------------------------------------
  // Scheduler to formatter and write DMA
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [LenWidth-1:0]  len;  // bytes, 1..65535
  } jice_seg_t;

  // ---------------------------------------------------------------------------------------------
  // Formatter to crypto core
  // ---------------------------------------------------------------------------------------------
  // AES input of an item: the counter block and the job's key travel beside the item
  typedef struct packed {
    logic [127:0]   ctr;       // block order: J0 or inc32 counter
    logic [255:0]   key;       // key bytes from bit 255 down; AES-128 uses [255:128]
    jice_key_size_e key_size;
  } jice_aes_op_t;

  // Lent GHASH multiplier slot: raw product x * h, or a block of an IV hash
  typedef struct packed {
    logic [127:0] x;
    logic [127:0] h;
    logic         raw;    // 1: return x * h; 0: IV hash block
    logic         first;  // IV hash: first block
    logic         last;   // IV hash: last block, returns the hash
  } jice_ghlend_t;

  // Lent AES slot: E(key, blk) returned to the lender
  typedef struct packed {
    logic [127:0]   blk;
    logic [255:0]   key;
    jice_key_size_e key_size;
  } jice_aeslend_t;

  // ---------------------------------------------------------------------------------------------
  // Crypto core to write DMA
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [127:0]           data;    // bus order
    logic [BlkCntWidth-1:0] nbytes;  // 1..16
    logic                   last;    // last output block of the job
  } jice_oblk_t;

  // ---------------------------------------------------------------------------------------------
  // Context store
  // ---------------------------------------------------------------------------------------------
  // Usage policy of a context, set with the key at install (key-load port only)
  // Modes (deny_gcm, allow_cmac): 0 GCM and GMAC only, 1 GCM, GMAC and CMAC, 3 CMAC only,
  // 2 none; the value 0 is the policy of a GCM-only key
  typedef struct packed {
    logic       deny_gcm;         // GCM and GMAC jobs and inline frames may not use the context
    logic       allow_cmac;       // CMAC jobs may use the context
    logic [7:0] queues;           // look-aside queues allowed to use the context, bit per queue
    logic       gmac_only;        // look-aside GCM: jobs without text only (GMAC, tag checks)
    logic       allow_inline;     // inline frames may use the context
    logic       allow_lookaside;  // look-aside jobs may use the context
    logic       allow_decrypt;    // look-aside decryption and CMAC verify, inline validate
    logic       allow_encrypt;    // look-aside encryption, GMAC and CMAC generate, inline protect
  } jice_policy_t;

  // Key-load request. Install: key, cipher suite (xpn: GCM-AES-XPN with ssci and salt, else
  // GCM-AES with sci), replay window, initial PN (0 counts as 1) and usage policy; the zeroize
  // operations use op and ctx; the PN sets op, ctx and next_pn; KL_READ_PN op and ctx
  typedef struct packed {
    jice_kl_op_e             op;
    logic [CtxWidth-1:0]     ctx;
    jice_key_size_e          key_size;
    logic [255:0]            key;
    logic                    xpn;
    logic [63:0]             sci;
    logic [KlSsciBits-1:0]   ssci;
    logic [KlSaltBits-1:0]   salt;
    logic [31:0]             replay_window;
    logic [KlPnBits-1:0]     next_pn;
    jice_policy_t            policy;
  } jice_kl_req_t;

  // Key-load response; xpn and the PN state only for a PN operation answered KLR_OK (else zero)
  typedef struct packed {
    jice_kl_op_e                op;
    logic [CtxWidth-1:0]        ctx;
    jice_kl_status_e            status;
    logic                       xpn;
    logic [KlPnStateBits-1:0]   tx_next_pn;
    logic [KlPnStateBits-1:0]   rx_lowest_pn;
  } jice_kl_rsp_t;

  // Context store: where an uncorrectable ECC event was found (with its event pulse): the word
  // (key word or PN word), its first code word with an uncorrectable syndrome, the context
  localparam int unsigned EccCodeWordBits = 5;
  typedef struct packed {
    logic                       pn_word;
    logic [EccCodeWordBits-1:0] code_word;
    logic [CtxWidth-1:0]        ctx;
  } jice_ctx_ecc_err_t;

  // ---------------------------------------------------------------------------------------------
  // Register file to scheduler (core clock domain copies)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 enable;     // fetch and run descriptors
    logic [WrrWeightWidth-1:0] weight;     // WRR weight: jobs per round, 0 counts as 1
    logic [RingLog2Width-1:0]  ring_log2;  // ring entries = 2^ring_log2, MinRingLog2..MaxRingLog2
    logic [AddrWidth-1:0] dbase;      // descriptor ring base, 64-byte aligned
    logic [AddrWidth-1:0] cbase;      // completion ring base, 16-byte aligned
  } jice_qcfg_t;

  typedef struct packed {
    logic [IdxWidth-1:0] cons;     // descriptors taken by the engine
    logic [IdxWidth-1:0] cpl;      // completions whose record write was acknowledged (Q_CPL)
    logic [IdxWidth-1:0] rec;      // completions whose record write was requested (cpl..cons)
    logic                busy;     // jobs of the queue in flight or prefetched
    logic                flushed;  // a flush finished and the queue is idle
    logic                flushing; // a flush started and has not finished
  } jice_qstat_t;

  // ---------------------------------------------------------------------------------------------
  // Inline stream port (ingress sideband word on the first beat, egress status on the last beat)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    INL_INTEGRITY = 2'd0,  // integrity only: the whole frame is AAD, ICV appended or checked
    INL_CONF      = 2'd1,  // confidentiality from the end of the SecTAG
    INL_CONF_OFS  = 2'd2   // confidentiality after conf_offset bytes of the user data
  } jice_inl_mode_e;

  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic                dir;          // 0 protect (encrypt, append ICV), 1 validate (strip)
    jice_inl_mode_e      mode;
    logic [6:0]          conf_offset;  // bytes of user data in clear (INL_CONF_OFS only)
    logic [7:0]          aad_len;      // header bytes (DA, SA, SecTAG): 20..64
    logic [31:0]         pn;           // validate: the frame's PN; protect: ignored
    logic [11:0]         reserved;     // zero
  } jice_sb_t;  // 70 bits

  // Error flags of the egress status (zero when the frame is good)
  typedef struct packed {
    logic rx_err;       // upstream error flag on the frame's last ingress beat
    logic ctx_err;      // uncorrectable error in the context word
    logic policy_fail;  // the context's usage policy forbids this direction or the inline path
    logic malformed;    // sideband or frame length outside the specification
    logic pn_exhaust;   // protect: the context's transmit PN is used up
    logic no_key;       // context holds no key
    logic replay_fail;  // validate: PN below the lowest acceptable PN
    logic icv_fail;     // validate: ICV mismatch
  } jice_es_flags_t;

  // Egress status on the last beat of a frame, zero on every other beat: the frame's context
  // and direction (as its sideband word gave them) and its error flags
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;    // context number of the sideband word
    logic                dir;    // 0 protect, 1 validate
    jice_es_flags_t      flags;  // zero when the frame is good
  } jice_es_t;  // 17 bits

  localparam int unsigned PolicyWidth = $bits(jice_policy_t);
  localparam int unsigned SidebandWidth = $bits(jice_sb_t);
  localparam int unsigned EgressStatusWidth = $bits(jice_es_t);

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic [127:0] jice_bswap128(logic [127:0] x);
    logic [127:0] y;
    for (int unsigned i = 0; i < 16; i++) begin
      y[8*i+:8] = x[8*(15-i)+:8];
    end
    return y;
  endfunction

  // Legal tag lengths of SP 800-38D: 4, 8, 12, 13, 14, 15 and 16 bytes
  function automatic logic jice_tag_len_ok(logic [TagLenWidth-1:0] len);
    return (len == 5'd4) || (len == 5'd8) || ((len >= 5'd12) && (len <= 5'd16));
  endfunction

  // Legal MAC lengths of a CMAC job: 1 to 16 bytes
  localparam int unsigned MacMaxBytes = 16;

  function automatic logic jice_mac_len_ok(logic [TagLenWidth-1:0] len);
    return (len != '0) && (len <= TagLenWidth'(MacMaxBytes));
  endfunction

endpackage : jice_pkg
