// AES-CMAC (NIST SP 800-38B) for one key: the subkeys K1 and K2 from L = E(K, 0^128) (section
// 6.1: K1 = L << 1, XOR R128 = 0^120 || 10000111 when the MSB of L is set; K2 the same from K1),
// MAC generation (section 6.2: the last block XORed with K1 when it is complete, padded with
// 10^j and XORed with K2 otherwise, the empty message being one padded block; CBC-MAC over the
// blocks; the MAC the leading bytes of the last output) and verification (section 6.3: the
// received MAC against the leading bytes of a fresh MAC of its own length). get() keeps a
// bounded cache of objects by key, as jice_ref_gcm.
class jice_ref_cmac;

  localparam int unsigned CacheMax = 2048;
  localparam bit [127:0] Rb = 128'h87;  // R128 of section 5.3

  static jice_ref_cmac cache[bit [257:0]];

  jice_ref_aes aes;
  bit [127:0] l;  // E(K, 0^128), the GCM hash subkey H of the same key
  bit [127:0] k1;
  bit [127:0] k2;
  bit [127:0] last_mac;  // full MAC computed by the last mac() call

  function new(bit [255:0] key, jice_ref_spec::key_size_e key_size);
    jice_ref_spec::key_size_e sz;
    sz  = jice_ref_spec::key_size_e'(32'(key_size) & 32'h3);  // see jice_ref_aes::new
    aes = new(jice_ref_aes::key_used(key, sz), sz);
    l   = aes.encrypt('0);
    k1  = dbl(l);
    k2  = dbl(k1);
  endfunction

  static function jice_ref_cmac get(bit [255:0] key, jice_ref_spec::key_size_e key_size);
    bit [257:0] idx;
    idx = {key_size, jice_ref_aes::key_used(key, key_size)};
    if (!cache.exists(idx)) begin
      if (cache.num() >= CacheMax) cache.delete();
      cache[idx] = new(key, key_size);
    end
    return cache[idx];
  endfunction

  // Doubling in GF(2^128) as section 6.1 gives it: shift left by one, XOR R128 on a carry
  static function bit [127:0] dbl(bit [127:0] x);
    return {x[126:0], 1'b0} ^ (x[127] ? Rb : 128'h0);
  endfunction

  // The last block M_n* of section 6.2, step 4, before the XOR with the subkey: the message's
  // last (possibly partial) block padded with 10^j, or 10^127 for the empty message
  static function bit [127:0] pad_last(const ref jice_ref_bytes_t m, input int unsigned ofs);
    bit [127:0]  blk;
    int unsigned rem;
    blk = jice_ref_util::block_at(m, ofs);
    rem = m.size() - ofs;
    if (rem < 16) blk[127-8*rem] = 1'b1;
    return blk;
  endfunction

  // Full 128-bit MAC of a message of any length (section 6.2)
  function bit [127:0] mac(const ref jice_ref_bytes_t m);
    int unsigned n;
    int unsigned last_ofs;
    bit          complete;
    bit [127:0]  c;
    n        = (m.size() == 0) ? 1 : (m.size() + 15) / 16;
    last_ofs = 16 * (n - 1);
    complete = (m.size() != 0) && (m.size() % 16 == 0);
    c        = '0;
    for (int unsigned i = 0; i + 1 < n; i++)
    c = aes.encrypt(c ^ jice_ref_util::block_at(m, 16 * i));
    c        = aes.encrypt(c ^ pad_last(m, last_ofs) ^ (complete ? k1 : k2));
    last_mac = c;
    return c;
  endfunction

  // MAC generation: the leading mac_len bytes (1 to 16)
  function jice_ref_bytes_t gen_mac(const ref jice_ref_bytes_t m, input int unsigned mac_len);
    return jice_ref_util::block_bytes(mac(m), mac_len);
  endfunction

  // MAC verification: the received MAC's length sets the truncation (section 6.3); an empty or
  // over-long MAC is invalid
  function bit check_mac(const ref jice_ref_bytes_t m, const ref jice_ref_bytes_t t);
    jice_ref_bytes_t exp;
    exp = gen_mac(m, t.size());
    if (t.size() == 0 || t.size() > 16) return 1'b0;
    return jice_ref_util::bytes_equal(exp, t);
  endfunction

endclass : jice_ref_cmac
