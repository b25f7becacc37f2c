// Expected frame transform of the inline port, written from its specification (doc/inline.rst,
// sections "Frame format" to "Egress"), with the GCM of the reference model classes. frame()
// takes one ingress frame with its sideband word, in frame order, and returns the egress bytes
// and the status flags, updating the transmit PN, the replay state, the threshold events and
// the frame counters as the specification orders it.
// Open points resolved as the port documents them: a sideband MALFORMED error, CTX_ERR and
// NO_KEY each come alone, POLICY_FAIL and PN_EXHAUST together; start-error frames get no end
// checks; a frame with a MALFORMED end error has no ICV check and no replay check or update; a
// validated frame of exactly 16 bytes leaves empty (one null beat), a shorter one unstripped.
class jice_tb_inl_model;

  int unsigned num_contexts;
  jice_tb_inl_sa sa[256];
  bit [31:0] pn_thresh = SpecPnThreshReset;
  bit [7:0] pn_events[$];  // contexts of the expected threshold events, in order
  bit [31:0] cnt_protected = '0;
  bit [31:0] cnt_validated = '0;
  bit [31:0] cnt_icv_fail = '0;
  bit [31:0] cnt_replay_fail = '0;
  bit [31:0] cnt_err = '0;

  function new(int unsigned n);
    num_contexts = n;
    foreach (sa[i]) sa[i] = new();
  endfunction

  // Engine reset: every context empty (the store sweeps them), counters zero
  function void reset();
    foreach (sa[i]) sa[i] = new();
    pn_events.delete();
    cnt_protected   = '0;
    cnt_validated   = '0;
    cnt_icv_fail    = '0;
    cnt_replay_fail = '0;
    cnt_err   = '0;
  endfunction

  // Install through the key-load port: both next PNs start at the initial PN (0 counts as 1)
  function void install(int unsigned ctx, key_size_e size, bit [255:0] key, bit [63:0] sci,
                        policy_t policy, bit [31:0] window, bit [31:0] init_pn = 32'd1);
    sa[ctx]           = new();
    sa[ctx].tx_next   = {1'b0, (init_pn == 0) ? 32'd1 : init_pn};
    sa[ctx].rx_next   = sa[ctx].tx_next;
    sa[ctx].installed = 1'b1;
    sa[ctx].key_size  = size;
    sa[ctx].key       = jice_ref_aes::key_used(key, size);
    sa[ctx].sci       = sci;
    sa[ctx].policy    = policy;
    sa[ctx].window    = window;
  endfunction

  // Zeroize one: the context holds no key; frames that read it before keep their state
  function void zeroize(int unsigned ctx);
    sa[ctx] = new();
  endfunction

  function bit sb_malformed(sb_t sb);
    if (sb.mode == inl_mode_e'(2'd3)) return 1'b1;
    if (sb.conf_offset != 0 && sb.mode != INL_CONF_OFS) return 1'b1;
    if (sb.aad_len < SpecAadLenMin || sb.aad_len > SpecAadLenMax) return 1'b1;
    if (int'(sb.ctx) >= int'(num_contexts)) return 1'b1;
    return sb.reserved[11:1] != 0;  // bit 0 is RX_ERR on a frame of one beat
  endfunction

  // AAD bytes of a frame region of n bytes (ICV excluded); the text is the rest
  static function int unsigned aad_bytes(sb_t sb, int unsigned n);
    int unsigned a;
    case (sb.mode)
      INL_CONF:     a = sb.aad_len;
      INL_CONF_OFS: a = sb.aad_len + sb.conf_offset;
      default:      a = n;
    endcase
    return (a < n) ? a : n;
  endfunction

  // IV = SCI || PN, big-endian
  function jice_ref_bytes_t iv_of(int unsigned ctx, bit [31:0] pn);
    jice_ref_bytes_t iv;
    for (int i = 7; i >= 0; i--) iv.push_back(sa[ctx].sci[8*i+:8]);
    for (int i = 3; i >= 0; i--) iv.push_back(pn[8*i+:8]);
    return iv;
  endfunction

  function es_t start_flags(sb_t sb);
    es_t f;
    jice_tb_inl_sa s;
    f = '0;
    if (sb_malformed(sb)) begin
      f.malformed = 1'b1;
      return f;
    end
    s = sa[sb.ctx];
    if (s.ctx_err) begin
      f.ctx_err = 1'b1;
    end else if (!s.installed) begin
      f.no_key = 1'b1;
    end else begin
      if (!s.policy.allow_inline) f.policy_fail = 1'b1;
      if (sb.dir == 1'b0 && !s.policy.allow_encrypt) f.policy_fail = 1'b1;
      if (sb.dir == 1'b1 && !s.policy.allow_decrypt) f.policy_fail = 1'b1;
      if (sb.dir == 1'b0 && s.tx_next[32]) f.pn_exhaust = 1'b1;
    end
    return f;
  endfunction

  // Protect of plain with PN pn on the context of sb, without any state change: bytes 16..19
  // get the PN, the text is encrypted, the ICV appended unless omit_icv
  function jice_ref_bytes_t seal(sb_t sb, bit [31:0] pn, const ref jice_ref_bytes_t plain,
                                 input bit omit_icv = 1'b0);
    jice_ref_bytes_t frm;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t text;
    jice_ref_bytes_t ct;
    jice_ref_bytes_t icv;
    jice_ref_bytes_t iv;
    jice_ref_gcm     g;
    int unsigned     a;
    frm = plain;
    for (int unsigned i = 0; i < 4; i++) begin
      if (SpecPnOffset + i < frm.size()) frm[SpecPnOffset+i] = pn[8*(3-i)+:8];
    end
    a = aad_bytes(sb, frm.size());
    for (int unsigned i = 0; i < a; i++) aad.push_back(frm[i]);
    for (int unsigned i = a; i < frm.size(); i++) text.push_back(frm[i]);
    g  = jice_ref_gcm::get(sa[sb.ctx].key, sa[sb.ctx].key_size);
    iv = iv_of(sb.ctx, pn);
    g.encrypt(iv, aad, text, SpecIcvBytes, ct, icv);
    frm = {aad, ct};
    if (!omit_icv) frm = {frm, icv};
    return frm;
  endfunction

  // One frame in frame order: egress bytes and flags; crypto = no start error
  function es_t frame(sb_t sb, const ref jice_ref_bytes_t in, output jice_ref_bytes_t out,
                      output bit crypto);
    es_t f;
    out.delete();
    f = start_flags(sb);
    crypto = (f == '0);
    if (!crypto) begin
      // no crypto work, no PN consumed: the ingress length, every byte zero
      foreach (in[i]) out.push_back(8'h00);
    end else if (sb.dir == 1'b0) begin
      f = protect(sb, in, out);
    end else begin
      f = validate(sb, in, out);
    end
    if (f == '0 && sb.dir == 1'b0) cnt_protected++;
    if (f == '0 && sb.dir == 1'b1) cnt_validated++;
    if (f.icv_fail) cnt_icv_fail++;
    if (f.replay_fail) cnt_replay_fail++;
    // INL_ERR: any flag other than ICV_FAIL and REPLAY_FAIL, once per frame
    if (f.malformed || f.no_key || f.pn_exhaust || f.policy_fail || f.ctx_err) cnt_err++;
    return f;
  endfunction

  function es_t protect(sb_t sb, const ref jice_ref_bytes_t in, output jice_ref_bytes_t out);
    es_t  f;
    bit [31:0] pn;
    int unsigned n;
    bit          sl_bad;
    int unsigned keep;
    f  = '0;
    n  = in.size();
    pn = sa[sb.ctx].tx_next[31:0];
    sa[sb.ctx].tx_next = sa[sb.ctx].tx_next + 33'd1;
    if (n < sb.aad_len || n > SpecFrameMaxBytes) f.malformed = 1'b1;
    jice_ref_inline::sl_rule(sb, in, sl_bad, keep);
    if (sl_bad) f.malformed = 1'b1;
    out = seal(sb, pn, in, f.malformed);
    return f;
  endfunction

  function es_t validate(sb_t sb, const ref jice_ref_bytes_t in, output jice_ref_bytes_t out);
    es_t        f;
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
    bit              sl_bad;
    int unsigned     keep;
    f = '0;
    n = in.size();
    if (n < sb.aad_len + SpecIcvBytes || n > SpecFrameMaxBytes) f.malformed = 1'b1;
    // SecTAG short length: padding after the ICV's end is dropped (the reference model's rule)
    jice_ref_inline::sl_rule(sb, in, sl_bad, keep);
    if (sl_bad) f.malformed = 1'b1;
    body = (keep >= SpecIcvBytes) ? keep - SpecIcvBytes : keep;
    a = aad_bytes(sb, body);
    for (int unsigned i = 0; i < a; i++) aad.push_back(in[i]);
    for (int unsigned i = a; i < body; i++) ct.push_back(in[i]);
    for (int unsigned i = body; i < keep; i++) icv.push_back(in[i]);
    g = jice_ref_gcm::get(sa[sb.ctx].key, sa[sb.ctx].key_size);
    iv = iv_of(sb.ctx, sb.pn);
    icv_ok = g.decrypt(iv, aad, ct, icv, pt) && (icv.size() == SpecIcvBytes);
    out = {aad, pt};
    if (f.malformed) return f;
    if (!icv_ok) f.icv_fail = 1'b1;
    if (!sa[sb.ctx].replay_ok(sb.pn)) f.replay_fail = 1'b1;
    if (f == '0) sa[sb.ctx].replay_update(sb.pn);
    return f;
  endfunction

endclass : jice_tb_inl_model
