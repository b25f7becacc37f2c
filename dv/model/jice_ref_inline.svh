// Inline frame transform of the inline stream port, written from its specification (frame
// format, GCM mapping, transmit PN, receive replay state, errors, egress): per-context SA state
// (key, key size, SCI, usage policy, replay window, transmit and receive next PN) and frame(),
// which takes one ingress frame with its sideband word and returns the egress frame and the
// egress status flags, updating the PN and replay state as the specification orders it. One call
// is one frame; frames of a context are processed in call order, as the port keeps frame order.
//
// Extended packet numbering (IEEE Std 802.1AE-2018, cipher suites GCM-AES-XPN-128 and -256,
// sections 10.6 and 14.6): a context installed with the XPN cipher suite has a 32-bit SSCI and a
// 96-bit salt; its PNs are 64 bits, the SecTAG carries the low 32, the IV is (SSCI || PN) XOR
// salt (12 bytes, big-endian). The transmit PN is exhausted past 2^64 - 1 (2^32 - 1 for a 32-bit
// context).
//
// Receive state (both suites): the lowest acceptable PN L (65 bits), max(1, P - window) after
// an install with initial PN P; a validated frame passes the replay check when its PN is not 0
// and at or above L, and a frame that leaves without a flag moves L to max(L, PN + 1 - window).
// For XPN the upper 32 bits are recovered from L: with p the SecTAG's 32 bits, the PN is
// (L[63:32] + (p < L[31:0])) mod 2^32 || p, L's epoch or the one above it; where no epoch above
// exists the PN comes out below L and fails the replay check. The model keeps L as
// max(rx_floor_pn, max(1, rx_next_pn - window)), with rx_next_pn the PN after the highest
// validated one (or P) and rx_floor_pn the value of the last KL_SET_RX_PN (1 without one): the
// same value while the window stays that of the install.
//
// Cases the specification leaves open, resolved here (a checker may need to mask them):
// * A sideband MALFORMED start error reads no context and carries MALFORMED alone; CTX_ERR and
//   NO_KEY each come alone (the context word is not used further); POLICY_FAIL and PN_EXHAUST
//   are both reported when both apply. Start-error frames get no end checks.
// * A frame with a MALFORMED end error has neither an ICV check (no ICV_FAIL) nor, when
//   validated, a replay check (no REPLAY_FAIL) or replay update. A protected one has consumed
//   its PN and leaves with the text encrypted and no ICV.
// * A frame end that reads a PN word with an uncorrectable error (pn_err) fails its replay check
//   (REPLAY_FAIL, beside ICV_FAIL when the ICV also fails) and updates nothing; a MALFORMED
//   validated frame has no replay check, so it reports no REPLAY_FAIL there either.
// * The counters count frames that leave without a flag (protected, validated) and frames that
//   leave with ICV_FAIL, REPLAY_FAIL or MALFORMED.
// * SecTAG short length (IEEE Std 802.1AE-2018, 9.7; sl_rule()): the SL octet (byte 15) of a
//   frame with crypto work is read when the frame has more than 16 bytes (shorter frames are
//   MALFORMED by their length anyway). The SecTAG ends at byte 20, or 28 with the TCI's SC bit.
//   An octet of 48 or more is MALFORMED. SL 1..47 sets the frame's length: protect, SecTAG + SL
//   exactly; validate, SecTAG + SL + 16 at least, the octets after it padding that is dropped
//   (never hashed, never sent), and an SL whose end lies in the AAD_LEN header is MALFORMED. SL 0
//   asks for 48 octets of secure data at least (validate: and the ICV). A frame that breaks its
//   rule is MALFORMED (an end error); a padded validated frame is processed as its first
//   SecTAG + SL + 16 bytes.
class jice_ref_inline;

  // Egress status flags, bit positions, and the sideband fields: the specification's
  // (jice_ref_spec)
  localparam int unsigned EsIcvFail = jice_ref_spec::EsIcvFail;
  localparam int unsigned EsReplayFail = jice_ref_spec::EsReplayFail;
  localparam int unsigned EsNoKey = jice_ref_spec::EsNoKey;
  localparam int unsigned EsPnExhaust = jice_ref_spec::EsPnExhaust;
  localparam int unsigned EsMalformed = jice_ref_spec::EsMalformed;
  localparam int unsigned EsPolicyFail = jice_ref_spec::EsPolicyFail;
  localparam int unsigned EsCtxErr = jice_ref_spec::EsCtxErr;
  localparam int unsigned EsRxErr = jice_ref_spec::EsRxErr;
  localparam int unsigned EsWidth = jice_ref_spec::EsFlagBits;
  localparam int unsigned StatusWidth = jice_ref_spec::EgressStatusBits;

  localparam bit DirProtect = 1'b0;
  localparam bit DirValidate = 1'b1;
  localparam bit [1:0] ModeIntegrity = jice_ref_spec::InlModeIntegrity;
  localparam bit [1:0] ModeConf = jice_ref_spec::InlModeConf;
  localparam bit [1:0] ModeConfOfs = jice_ref_spec::InlModeConfOfs;

  // Limits and layout of the specification
  localparam int unsigned AadLenMin = 20;  // DA, SA, SecTAG without the SCI
  localparam int unsigned AadLenMax = 64;
  localparam int unsigned FrameMaxBytes = 16383;  // ingress frame length
  localparam int unsigned IcvBytes = 16;
  localparam int unsigned PnOffset = 16;  // PN field: bytes 16 to 19, big-endian
  localparam int unsigned PnBytes = 4;
  // SecTAG (IEEE Std 802.1AE-2018, clause 9): TCI/AN in byte 14 with its SC bit, the SL octet in
  // byte 15; the SecTAG ends at byte 20, 28 with the SCI
  localparam int unsigned TciOffset = 14;
  localparam int unsigned TciScBit = 5;
  localparam int unsigned SlOffset = 15;
  localparam int unsigned SecTagEnd = 20;
  localparam int unsigned SciBytes = 8;
  localparam int unsigned SlLimit = 48;
  localparam bit [63:0] PnThreshReset = 64'hc000_0000;  // INL_PN_THRESH at reset
  localparam bit [63:0] XpnThreshReset = 64'hc000_0000_0000_0000;  // INL_XPN_THRESH at reset
  localparam bit [64:0] PnExhausted = 65'h1_0000_0000;  // transmit next PN past 0xFFFF_FFFF
  localparam bit [64:0] XpnExhausted = 65'h1_0000_0000_0000_0000;  // XPN: past 2^64 - 1

  typedef bit [EsWidth-1:0] flags_t;
  // The egress status word: the frame's context and direction beside its flags
  typedef bit [StatusWidth-1:0] status_t;

  // Sideband word fields (the values as the MAC gives them; checked by frame())
  typedef jice_ref_spec::sideband_t sb_t;

  // Usage policy bits that concern the inline port
  typedef struct packed {
    bit allow_inline;    // inline frames may use the context
    bit allow_protect;   // protect frames (look-aside encryption shares the bit)
    bit allow_validate;  // validate frames (look-aside decryption shares the bit)
  } policy_t;

  localparam policy_t PolicyAll = '{
    allow_inline: 1'b1,
    allow_protect: 1'b1,
    allow_validate: 1'b1
  };

  jice_ref_cfg cfg;

  // Per-context SA state
  bit installed[256];
  jice_ref_spec::key_size_e key_size[256];
  bit [255:0] key[256];
  bit [63:0] sci[256];
  policy_t policy[256];
  bit [31:0] replay_window[256];  // 0: strict order
  bit [64:0] tx_next_pn[256];  // 2^32 (XPN: 2^64): exhausted
  bit [64:0] rx_next_pn[256];  // highest validated PN + 1 (install: P)
  bit [64:0] rx_floor_pn[256];  // lowest acceptable PN set by KL_SET_RX_PN (1 without one)
  bit xpn[256];  // XPN cipher suite: 64-bit PN, IV from SSCI and salt
  bit [31:0] ssci[256];
  bit [95:0] salt[256];
  bit ctx_err[256];  // error injection: uncorrectable context-word error
  // error injection: uncorrectable PN-word error alone (context store specification, "ECC"): a
  // frame start of either direction gets CTX_ERR (it reads the PN word); a frame end on such a
  // word fails its replay check and updates nothing (only a word corrupted between a frame's
  // start and its end, which one frame() call does not model)
  bit pn_err[256];

  // Registers of the port
  bit [63:0] pn_thresh;  // INL_PN_THRESH (contexts of 32-bit PNs; bits 31:0 are compared)
  bit [63:0] xpn_thresh;  // INL_XPN_THRESH_HI || _LO (XPN contexts)
  bit pn_status;  // interrupt status bit INL_PN
  // PN threshold events (context store specification, "PN threshold events"): a flag per
  // context (its event was raised since its install), the pending bitmap and the store's report
  // register, loaded from the lowest pending context while free and taken into INL_PN_CTX while
  // INL_PN is clear
  bit warned[256];
  bit pn_pending[256];
  bit report_valid;
  bit [7:0] report_ctx;
  bit end_err_in;  // the frame in frame() has an upstream or tkeep end error
  bit [7:0] pn_ctx;  // INL_PN_CTX: context of the threshold event being reported
  bit [31:0] cnt_protected;
  bit [31:0] cnt_validated;
  bit [31:0] cnt_icv_fail;
  bit [31:0] cnt_replay_fail;
  bit [31:0] cnt_malformed;

  // Details of the last frame (for a checker's messages and the self-test)
  bit [63:0] last_pn;  // PN used (protect) or checked (validate, recovered for XPN)
  bit [127:0] last_icv;  // ICV computed (protect: appended; validate: expected)

  function new(jice_ref_cfg cfg_i);
    cfg = cfg_i;
    reset();
  endfunction

  // Engine reset: no key in any context, registers at their reset values
  function void reset();
    foreach (installed[i]) zeroize(8'(i));
    pn_thresh       = PnThreshReset;
    xpn_thresh      = XpnThreshReset;
    pn_status       = 1'b0;
    report_valid    = 1'b0;
    report_ctx      = '0;
    end_err_in      = 1'b0;
    pn_ctx          = '0;
    cnt_protected   = '0;
    cnt_validated   = '0;
    cnt_icv_fail    = '0;
    cnt_replay_fail = '0;
    cnt_malformed   = '0;
    last_pn         = '0;
    last_icv        = '0;
  endfunction

  // Key install through the key-load port: the SA parameters; the transmit and the receive
  // next PN both start at the install's initial PN (0 counts as 1; a 32-bit context keeps the
  // low 32 bits of it)
  function void install(bit [7:0] ctx, jice_ref_spec::key_size_e size, bit [255:0] key_i,
                        bit [63:0] sci_i, policy_t policy_i = PolicyAll,
                        bit [31:0] replay_window_i = '0, bit [63:0] next_pn_i = 64'd1,
                        bit xpn_i = 1'b0, bit [31:0] ssci_i = '0, bit [95:0] salt_i = '0);
    bit [64:0] pn0;
    pn0 = xpn_i ? {1'b0, next_pn_i} : 65'(next_pn_i[31:0]);
    if (pn0 == '0) pn0 = 65'd1;
    xpn[ctx]           = xpn_i;
    ssci[ctx]          = xpn_i ? ssci_i : '0;
    salt[ctx]          = xpn_i ? salt_i : '0;
    installed[ctx]     = 1'b1;
    key_size[ctx]      = size;
    key[ctx]           = key_i;
    sci[ctx]           = sci_i;
    policy[ctx]        = policy_i;
    replay_window[ctx] = replay_window_i;
    tx_next_pn[ctx]    = pn0;
    rx_next_pn[ctx]    = pn0;
    rx_floor_pn[ctx]   = 65'd1;
    ctx_err[ctx]       = 1'b0;
    pn_err[ctx]        = 1'b0;
    warned[ctx]        = 1'b0;
    pn_pending[ctx]    = 1'b0;
    pn_reach(ctx, pn0);  // an install at or above the threshold warns at once
  endfunction

  function void zeroize(bit [7:0] ctx);
    installed[ctx]     = 1'b0;
    key_size[ctx]      = jice_ref_spec::KEY_128;
    key[ctx]           = '0;
    sci[ctx]           = '0;
    policy[ctx]        = '0;
    replay_window[ctx] = '0;
    tx_next_pn[ctx]    = 65'd1;
    rx_next_pn[ctx]    = 65'd1;
    rx_floor_pn[ctx]   = 65'd1;
    xpn[ctx]           = 1'b0;
    ssci[ctx]          = '0;
    salt[ctx]          = '0;
    ctx_err[ctx]       = 1'b0;
    pn_err[ctx]        = 1'b0;
    warned[ctx]        = 1'b0;
    pn_pending[ctx]    = 1'b0;  // a context already in the report register is still reported
  endfunction

  // PN threshold event: a PN of the context at or above its suite's threshold, once per key;
  // the event queues in the pending bitmap and moves on as the report path is free
  function void pn_reach(bit [7:0] ctx, bit [64:0] pn);
    bit [64:0] thr;
    thr = xpn[ctx] ? {1'b0, xpn_thresh} : 65'(pn_thresh[31:0]);
    if (!warned[ctx] && pn >= thr) begin
      warned[ctx]     = 1'b1;
      pn_pending[ctx] = 1'b1;
    end
    pn_report();
  endfunction

  // The report register takes the lowest pending context while free; INL_PN_CTX takes the
  // report register's context while INL_PN is clear
  function void pn_report();
    for (int unsigned k = 0; k < 2; k++) begin
      if (!pn_status && report_valid) begin
        pn_status    = 1'b1;
        pn_ctx       = report_ctx;
        report_valid = 1'b0;
      end
      if (!report_valid) begin
        for (int c = 0; c < 256; c++) begin
          if (pn_pending[c]) begin
            report_valid  = 1'b1;
            report_ctx    = 8'(c);
            pn_pending[c] = 1'b0;
            break;
          end
        end
      end
    end
  endfunction

  // Test hooks: PN state that only long traffic reaches (no engine operation sets it)
  function void set_tx_next_pn(bit [7:0] ctx, bit [64:0] pn);
    tx_next_pn[ctx] = pn;
  endfunction

  // (receive state as after an install with initial PN pn)
  function void set_rx_next_pn(bit [7:0] ctx, bit [64:0] pn);
    rx_next_pn[ctx]  = pn;
    rx_floor_pn[ctx] = 65'd1;
  endfunction

  // Key-load PN operations (programming model, "Key-load port"): KL_SET_TX_PN raises the
  // transmit next PN, KL_SET_RX_PN the lowest acceptable PN, to max(current, v, 1); neither ever
  // lowers it. A value of 2^32 or more on a 32-bit context is refused before (KLR_BAD_PN).
  function void set_tx_pn_op(bit [7:0] ctx, bit [63:0] v);
    bit [64:0] w;
    w = (v == '0) ? 65'd1 : {1'b0, v};
    if (w > tx_next_pn[ctx]) tx_next_pn[ctx] = w;
    pn_reach(ctx, tx_next_pn[ctx]);  // a set that leaves T at or above the threshold
  endfunction

  function void set_rx_pn_op(bit [7:0] ctx, bit [63:0] v);
    bit [64:0] w;
    w = (v == '0) ? 65'd1 : {1'b0, v};
    if (w > lowest_pn(ctx)) rx_floor_pn[ctx] = w;
  endfunction

  // max(1, p - w): the lowest acceptable PN of a state whose next expected PN is p
  static function bit [64:0] low_of(bit [64:0] p, bit [31:0] w);
    return (p <= 65'(w) + 65'd1) ? 65'd1 : p - 65'(w);
  endfunction

  // Clear the interrupt status bit INL_PN (the next pending context's event follows)
  function void clear_pn_status();
    pn_status = 1'b0;
    pn_report();
  endfunction

  // MALFORMED start error of the sideband word
  function bit sideband_malformed(sb_t sb);
    if (sb.mode == 2'd3) return 1'b1;
    if (sb.conf_offset != '0 && sb.mode != ModeConfOfs) return 1'b1;
    if (int'(sb.aad_len) < AadLenMin || int'(sb.aad_len) > AadLenMax) return 1'b1;
    if (int'(sb.ctx) >= cfg.num_contexts) return 1'b1;
    return sb.reserved[11:1] != '0;  // bit 0 is RX_ERR on a one-beat frame
  endfunction

  // Lowest acceptable PN of a context
  function bit [64:0] lowest_pn(bit [7:0] ctx);
    bit [64:0] l;
    l = low_of(rx_next_pn[ctx], replay_window[ctx]);
    return (rx_floor_pn[ctx] > l) ? rx_floor_pn[ctx] : l;
  endfunction

  // The transmit PN is used up: past 2^32 - 1, or 2^64 - 1 for an XPN context
  function bit tx_exhausted(bit [7:0] ctx);
    return tx_next_pn[ctx] >= (xpn[ctx] ? XpnExhausted : PnExhausted);
  endfunction

  // PN of a received frame: the SecTAG's 32 bits, or for an XPN context the 64-bit PN recovered
  // from the lowest acceptable PN (the epoch above L modulo 2^32 where p < L[31:0])
  function bit [63:0] rx_pn(bit [7:0] ctx, bit [31:0] pn_low);
    bit [64:0] low;
    bit [31:0] hi;
    if (!xpn[ctx]) return 64'(pn_low);
    low = lowest_pn(ctx);
    hi  = low[63:32] + ((pn_low < low[31:0]) ? 32'd1 : 32'd0);
    return {hi, pn_low};
  endfunction

  // Start-error flags from the sideband and the context (no state is read for a bad sideband)
  function flags_t start_flags(sb_t sb);
    flags_t f;
    f = '0;
    if (sideband_malformed(sb)) begin
      f[EsMalformed] = 1'b1;
    end else if (ctx_err[sb.ctx] || pn_err[sb.ctx]) begin
      // a frame start reads the PN word in both directions (the suite, the XPN recovery)
      f[EsCtxErr] = 1'b1;
    end else if (!installed[sb.ctx]) begin
      f[EsNoKey] = 1'b1;
    end else begin
      if (!policy[sb.ctx].allow_inline) f[EsPolicyFail] = 1'b1;
      if (sb.dir == DirProtect && !policy[sb.ctx].allow_protect) f[EsPolicyFail] = 1'b1;
      if (sb.dir == DirValidate && !policy[sb.ctx].allow_validate) f[EsPolicyFail] = 1'b1;
      if (sb.dir == DirProtect && tx_exhausted(sb.ctx)) f[EsPnExhaust] = 1'b1;
    end
    return f;
  endfunction

  // SecTAG short length rule of one frame with crypto work ("Frame format"): bad when the SL
  // octet breaks it (MALFORMED), keep the bytes of the frame that count (validate: up to the
  // ICV's end where SL 1..47 sets it and the frame is long enough; else the whole frame)
  static function void sl_rule(sb_t sb, const ref jice_ref_bytes_t in, output bit bad,
                               output int unsigned keep);
    int unsigned n;
    int unsigned tag_end;
    int unsigned sl;
    int unsigned lim;
    int unsigned icv;
    n    = in.size();
    bad  = 1'b0;
    keep = n;
    if (n <= SlOffset + 1) return;
    tag_end = in[TciOffset][TciScBit] ? SecTagEnd + SciBytes : SecTagEnd;
    sl      = in[SlOffset];
    icv     = (sb.dir == DirValidate) ? IcvBytes : 0;
    if (sl >= SlLimit) begin
      bad = 1'b1;
    end else if (sl != 0) begin
      lim = tag_end + sl + icv;
      if (lim < int'(sb.aad_len) + icv || n < lim) bad = 1'b1;
      if (sb.dir == DirProtect && n != lim) bad = 1'b1;
      if (sb.dir == DirValidate && n >= lim) keep = lim;
    end else if (n < tag_end + SlLimit + icv) begin
      bad = 1'b1;
    end
  endfunction

  // Length of the AAD region of a frame region of n bytes (the ICV excluded); the text is the
  // rest. A user-data region shorter than CONF_OFFSET leaves no text.
  static function int unsigned aad_bytes(sb_t sb, int unsigned n);
    int unsigned a;
    case (sb.mode)
      ModeConf:    a = int'(sb.aad_len);
      ModeConfOfs: a = int'(sb.aad_len) + int'(sb.conf_offset);
      default:     a = n;
    endcase
    return (a < n) ? a : n;
  endfunction

  // IV, 12 bytes, big-endian: SCI || PN[31:0], or (SSCI || PN) XOR salt for an XPN context
  function jice_ref_bytes_t iv_of(bit [7:0] ctx, bit [63:0] pn);
    jice_ref_bytes_t iv;
    bit [95:0]       v;
    v = xpn[ctx] ? ({ssci[ctx], pn} ^ salt[ctx]) : {sci[ctx], pn[31:0]};
    for (int i = 11; i >= 0; i--) iv.push_back(v[8*i+:8]);
    return iv;
  endfunction

  // One frame: egress bytes and flags (zero when the frame is good). ingress holds the bytes
  // as the port counts them; rx_err is the upstream error flag of its last beat, keep_err a
  // tkeep outside the stream contract on one of its beats (an end error, MALFORMED). Both are
  // end errors: a protected frame gets no ICV, a validated frame no ICV or replay check and no
  // replay update; RX_ERR is reported on every frame, a start-error frame included.
  function flags_t frame(sb_t sb, const ref jice_ref_bytes_t ingress,
                         output jice_ref_bytes_t egress, input bit rx_err = 1'b0,
                         input bit keep_err = 1'b0);
    flags_t f;
    egress.delete();
    f = start_flags(sb);
    if (f != '0) begin
      // no crypto work, no PN consumed, the ingress length with every data byte zero
      foreach (ingress[i]) egress.push_back(8'h00);
      if (f[EsMalformed]) cnt_malformed++;
      f[EsRxErr] = rx_err;
      return f;
    end
    end_err_in = rx_err || keep_err;
    if (sb.dir == DirProtect) f = protect(sb, ingress, egress);
    else f = validate(sb, ingress, egress);
    if (keep_err) f[EsMalformed] = 1'b1;
    f[EsRxErr] = rx_err;
    if (f == '0 && sb.dir == DirProtect) cnt_protected++;
    if (f == '0 && sb.dir == DirValidate) cnt_validated++;
    if (f[EsIcvFail]) cnt_icv_fail++;
    if (f[EsReplayFail]) cnt_replay_fail++;
    if (f[EsMalformed]) cnt_malformed++;
    return f;
  endfunction

  // Protect: the context's next PN into bytes 16 to 19, text encrypted in place, ICV appended
  function flags_t protect(sb_t sb, const ref jice_ref_bytes_t ingress,
                           output jice_ref_bytes_t egress);
    flags_t          f;
    jice_ref_gcm     g;
    jice_ref_bytes_t frm;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t text;
    jice_ref_bytes_t ct;
    jice_ref_bytes_t icv;
    jice_ref_bytes_t iv;
    int unsigned     n;
    int unsigned     a;
    bit [63:0]       pn;
    bit              end_err;
    bit              sl_bad;
    int unsigned     keep;
    f  = '0;
    pn = tx_next_pn[sb.ctx][63:0];
    tx_next_pn[sb.ctx] = tx_next_pn[sb.ctx] + 65'd1;
    last_pn = pn;
    pn_reach(sb.ctx, {1'b0, pn});
    frm = ingress;
    n   = frm.size();
    for (int unsigned i = 0; i < PnBytes; i++) begin
      if (PnOffset + i < n) frm[PnOffset+i] = pn[8*(PnBytes-1-i)+:8];
    end
    if (n < int'(sb.aad_len) || n > FrameMaxBytes) f[EsMalformed] = 1'b1;
    sl_rule(sb, ingress, sl_bad, keep);
    if (sl_bad) f[EsMalformed] = 1'b1;
    end_err = f[EsMalformed] || end_err_in;
    a = aad_bytes(sb, n);
    for (int unsigned i = 0; i < a; i++) aad.push_back(frm[i]);
    for (int unsigned i = a; i < n; i++) text.push_back(frm[i]);
    g = jice_ref_gcm::get(key[sb.ctx], key_size[sb.ctx]);
    iv = iv_of(sb.ctx, pn);
    g.encrypt(iv, aad, text, IcvBytes, ct, icv);
    last_icv = jice_ref_util::block_at(icv, 0);
    egress = {aad, ct};
    if (!end_err) egress = {egress, icv};
    return f;
  endfunction

  // Validate: the last 16 bytes are the ICV (stripped), text decrypted in place, ICV compare,
  // then the replay check and update in one step
  function flags_t validate(sb_t sb, const ref jice_ref_bytes_t ingress,
                            output jice_ref_bytes_t egress);
    flags_t          f;
    jice_ref_gcm     g;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t ct;
    jice_ref_bytes_t pt;
    jice_ref_bytes_t icv;
    jice_ref_bytes_t iv;
    int unsigned     n;
    int unsigned     body;
    int unsigned     a;
    bit              icv_ok;
    bit              replay_ok;
    bit [63:0]       pn_full;
    bit [64:0]       cand;
    bit              sl_bad;
    int unsigned     keep;
    f = '0;
    pn_full = rx_pn(sb.ctx, sb.pn);
    last_pn = pn_full;
    n = ingress.size();
    if (n < int'(sb.aad_len) + IcvBytes || n > FrameMaxBytes) f[EsMalformed] = 1'b1;
    // SL: a padded frame counts up to its ICV's end; the padding is dropped
    sl_rule(sb, ingress, sl_bad, keep);
    if (sl_bad) f[EsMalformed] = 1'b1;
    body = (keep >= IcvBytes) ? keep - IcvBytes : keep;
    a    = aad_bytes(sb, body);
    for (int unsigned i = 0; i < a; i++) aad.push_back(ingress[i]);
    for (int unsigned i = a; i < body; i++) ct.push_back(ingress[i]);
    for (int unsigned i = body; i < keep; i++) icv.push_back(ingress[i]);
    g = jice_ref_gcm::get(key[sb.ctx], key_size[sb.ctx]);
    iv = iv_of(sb.ctx, pn_full);
    icv_ok = g.decrypt(iv, aad, ct, icv, pt) && icv.size() == IcvBytes;
    last_icv = g.last_tag;
    egress = {aad, pt};
    // no ICV check, no replay check, no replay update
    if (f[EsMalformed] || end_err_in) return f;
    if (!icv_ok) f[EsIcvFail] = 1'b1;
    // the lowest is 1 or more for an installed context; PN 0 never passes
    replay_ok = (pn_full != '0) && ({1'b0, pn_full} >= lowest_pn(sb.ctx));
    if (pn_err[sb.ctx]) replay_ok = 1'b0;  // the frame end read an uncorrectable PN word
    if (!replay_ok) f[EsReplayFail] = 1'b1;
    if (f == '0) begin
      cand = {1'b0, pn_full} + 65'd1;
      if (cand > rx_next_pn[sb.ctx]) rx_next_pn[sb.ctx] = cand;
    end
    return f;
  endfunction

  // Egress status word of a frame ("Egress"): its flags, its direction and its context as the
  // sideband word gave them (a sideband with a MALFORMED start error included)
  static function status_t status(sb_t sb, flags_t f);
    jice_ref_spec::egress_word_t w;
    w.ctx   = sb.ctx;
    w.dir   = sb.dir;
    w.flags = jice_ref_spec::egress_status_t'(f);
    return status_t'(w);
  endfunction

  // Flags as text, for messages
  static function string flags_name(flags_t f);
    string s;
    s = "";
    if (f[EsIcvFail]) s = {s, " ICV_FAIL"};
    if (f[EsReplayFail]) s = {s, " REPLAY_FAIL"};
    if (f[EsNoKey]) s = {s, " NO_KEY"};
    if (f[EsPnExhaust]) s = {s, " PN_EXHAUST"};
    if (f[EsMalformed]) s = {s, " MALFORMED"};
    if (f[EsPolicyFail]) s = {s, " POLICY_FAIL"};
    if (f[EsCtxErr]) s = {s, " CTX_ERR"};
    if (f[EsRxErr]) s = {s, " RX_ERR"};
    return (s == "") ? "none" : s.substr(1, s.len() - 1);
  endfunction

endclass : jice_ref_inline
