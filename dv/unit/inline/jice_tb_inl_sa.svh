// State of one security association (context) as the specification describes it: key, key
// size, SCI, usage policy, replay window, next transmit PN and next receive PN (33 bits each,
// 2^32 = exhausted), and an injected uncorrectable context-word error. The model and the
// context-store stand-in each keep their own copy.
class jice_tb_inl_sa;

  bit                installed = 1'b0;
  key_size_e         key_size  = KEY_128;
  bit        [255:0] key       = '0;
  bit        [ 63:0] sci       = '0;
  policy_t           policy    = '0;
  bit        [ 31:0] window    = '0;
  bit        [ 32:0] tx_next   = 33'd1;
  bit        [ 32:0] rx_next   = 33'd1;
  bit                ctx_err   = 1'b0;
  bit                ecc_only  = 1'b0;  // the error only in the record (stand-in)

  function jice_tb_inl_sa copy();
    jice_tb_inl_sa c;
    c           = new();
    c.installed = installed;
    c.key_size  = key_size;
    c.key       = key;
    c.sci       = sci;
    c.policy    = policy;
    c.window    = window;
    c.tx_next   = tx_next;
    c.rx_next   = rx_next;
    c.ctx_err   = ctx_err;
    c.ecc_only  = ecc_only;
    return c;
  endfunction

  // Replay check of IEEE 802.1AE: PN at or above max(1, rx_next - window), PN 0 never passes
  function bit replay_ok(bit [31:0] pn);
    longint low;
    low = longint'(rx_next) - longint'(window);
    if (low < 1) low = 1;
    return (pn != 0) && (longint'(pn) >= low);
  endfunction

  // Update of the receive state by a good frame
  function void replay_update(bit [31:0] pn);
    bit [32:0] nxt;
    nxt = {1'b0, pn} + 33'd1;
    if (nxt > rx_next) rx_next = nxt;
  endfunction

endclass : jice_tb_inl_sa
