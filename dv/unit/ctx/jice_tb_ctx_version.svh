// One version of a context as the key-load port defines it (doc/ctx.rst, doc/programming.rst
// "Key-load port"): the state after an install (key, key size, H powers of the reference
// model, cipher suite, IV base, usage policy, replay window, transmit next PN P = the initial
// PN with 0 counting as 1, lowest acceptable PN max(1, P - window)) or after a zeroize
// (everything zero), with the PN state of that version (doc/inline.rst) as the frames and the
// PN operations that used it have moved it. warned: the version has had its threshold event.
// idx counts the versions of the context; accept and respond are the cycles of the key-load
// request transfer and of the first cycle of its response (reset version: both before the
// first cycle).
class jice_tb_ctx_version;

  int unsigned         idx;
  int unsigned         ctx;
  longint              accept;
  longint              respond;  // -1 until the response
  bit                  installed;
  key_size_e           key_size;
  bit          [255:0] key;
  jice_hpow_t          hpow;
  bit                  xpn;
  bit          [ 95:0] iv_base;
  policy_t             policy;
  bit          [ 31:0] window;
  bit          [ 64:0] tx_next;
  bit          [ 64:0] rx_lowest;
  bit                  warned;

  function new(int unsigned ctx_i, int unsigned idx_i, longint accept_i);
    ctx       = ctx_i;
    idx       = idx_i;
    accept    = accept_i;
    respond   = -1;
    installed = 1'b0;
    key_size  = KEY_128;
    key       = '0;
    hpow      = '0;
    xpn       = 1'b0;
    iv_base   = '0;
    policy    = '0;
    window    = '0;
    tx_next   = '0;
    rx_lowest = '0;
    warned    = 1'b0;
  endfunction

  function void set_install(kl_req_t r);
    jice_ref_hpow hp;
    longint       low;
    bit    [65:0] diff;
    installed = 1'b1;
    key_size  = key_size_e'(r.key_size);
    key       = jice_ref_aes::key_used(r.key, key_size);
    hp        = jice_ref_hpow::from_key(key, key_size, GhashLanes);
    for (int unsigned i = 0; i < GhashLanes; i++) hpow[i] = hp.pw[i];
    xpn     = r.xpn;
    // IV = SCI || PN (GCM-AES) or (SSCI || PN) XOR salt (XPN), as base XOR (0^32 || PN)
    iv_base = r.xpn ? ({r.ssci, 64'd0} ^ r.salt) : {r.sci, 32'd0};
    policy  = r.policy;
    window  = r.replay_window;
    tx_next = (r.next_pn == 0) ? 65'd1 : 65'(r.next_pn);
    diff    = 66'(tx_next) - 66'(window);
    rx_lowest = (diff[65] || diff == 0) ? 65'd1 : diff[64:0];
  endfunction

  // The suite's transmit PN is used up
  function bit exhausted();
    return xpn ? tx_next[64] : tx_next[32];
  endfunction

  // The 64-bit PN of a validated frame whose SecTAG carries pn_lo (doc/ctx.rst, XPN recovery)
  function bit [63:0] recover(bit [31:0] pn_lo);
    bit [31:0] hi;
    if (!xpn) return 64'(pn_lo);
    hi = rx_lowest[63:32];
    if (pn_lo < rx_lowest[31:0]) hi = hi + 32'd1;
    return {hi, pn_lo};
  endfunction

  // The record a context read returns
  function jice_ctx_t record();
    jice_ctx_t c;
    c           = '0;
    c.installed = installed;
    c.key_size  = jice_key_size_e'(key_size);  // the specification's code in the record
    c.key       = key;
    c.hpow      = hpow;
    return c;
  endfunction

  function string name();
    return $sformatf("ctx %0d version %0d (%s)", ctx, idx, installed ? "installed" : "zero");
  endfunction

endclass : jice_tb_ctx_version
