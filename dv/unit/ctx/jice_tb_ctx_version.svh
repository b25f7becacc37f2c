// One version of a context as the key-load port defines it (doc/ctx.rst, doc/programming.rst
// "Key-load port"): the state after an install (key, key size, H powers of the reference
// model, SCI, usage policy, replay window, both next PNs at the initial PN, 0 counting as 1) or
// after a zeroize (everything zero), with the PN state of that version (doc/inline.rst) as the
// frames that used it have moved it. idx counts the versions of the context; accept and
// respond are the cycles of the key-load request transfer and of the first cycle of its
// response (reset version: both before the first cycle).
class jice_tb_ctx_version;

  int unsigned         idx;
  int unsigned         ctx;
  longint              accept;
  longint              respond;  // -1 until the response
  bit                  installed;
  key_size_e           key_size;
  bit          [255:0] key;
  jice_hpow_t          hpow;
  bit          [ 63:0] sci;
  policy_t             policy;
  bit          [ 31:0] window;
  bit          [ 32:0] tx_next;
  bit          [ 32:0] rx_next;

  function new(int unsigned ctx_i, int unsigned idx_i, longint accept_i);
    ctx       = ctx_i;
    idx       = idx_i;
    accept    = accept_i;
    respond   = -1;
    installed = 1'b0;
    key_size  = KEY_128;
    key       = '0;
    hpow      = '0;
    sci       = '0;
    policy    = '0;
    window    = '0;
    tx_next   = '0;
    rx_next   = '0;
  endfunction

  function void set_install(key_size_e size, bit [255:0] key_i, bit [63:0] sci_i, policy_t policy_i,
                            bit [31:0] window_i, bit [31:0] next_pn);
    jice_ref_hpow hp;
    installed = 1'b1;
    key_size  = size;
    key       = jice_ref_aes::key_used(key_i, size);
    hp        = jice_ref_hpow::from_key(key, size, GhashLanes);
    for (int unsigned i = 0; i < GhashLanes; i++) hpow[i] = hp.pw[i];
    sci     = sci_i;
    policy  = policy_i;
    window  = window_i;
    tx_next = (next_pn == 0) ? 33'd1 : 33'(next_pn);
    rx_next = tx_next;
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
