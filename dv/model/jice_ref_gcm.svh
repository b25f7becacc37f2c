// GCM authenticated encryption and decryption and GMAC (NIST SP 800-38D, sections 6.5, 7.1 and
// 7.2) for one key: the hash subkey H = E(K, 0^128), the pre-counter block J0 for an IV of any
// length (section 7.1, step 2), GCTR with inc32 (section 6.2) and the tag truncated to its
// leading t bytes (section 5.2.1.2). get() keeps a bounded cache of objects by key, so that a
// test with many jobs on few keys expands each key and builds its GHASH table once.
class jice_ref_gcm;

  localparam int unsigned CacheMax = 2048;

  static jice_ref_gcm cache[bit [257:0]];

  jice_ref_aes   aes;
  jice_ref_ghash gh;
  bit [127:0]    h;
  bit [127:0]    last_tag;  // full tag computed by the last decrypt()

  function new(bit [255:0] key, jice_ref_spec::key_size_e key_size);
    jice_ref_spec::key_size_e sz;
    sz  = jice_ref_spec::key_size_e'(32'(key_size) & 32'h3);  // see jice_ref_aes::new
    aes = new(jice_ref_aes::key_used(key, sz), sz);
    h   = aes.encrypt('0);
    gh  = new(h);
  endfunction

  static function jice_ref_gcm get(bit [255:0] key, jice_ref_spec::key_size_e key_size);
    bit [257:0] idx;
    idx = {key_size, jice_ref_aes::key_used(key, key_size)};
    if (!cache.exists(idx)) begin
      if (cache.num() >= CacheMax) cache.delete();
      cache[idx] = new(key, key_size);
    end
    return cache[idx];
  endfunction

  // inc32: increment the rightmost 32 bits modulo 2^32 (section 6.2)
  static function bit [127:0] inc32(bit [127:0] x);
    return {x[127:32], x[31:0] + 32'd1};
  endfunction

  // J0 = IV || 0^31 || 1 for a 96-bit IV, else GHASH(IV || 0^(s+64) || [len(IV)]64)
  function bit [127:0] j0(const ref jice_ref_bytes_t iv);
    bit [127:0] y;
    if (iv.size() == 12) begin
      return jice_ref_util::block_at(iv, 0) | 128'd1;
    end
    y = gh.absorb('0, iv);
    y = gh.step(y, {64'h0, 64'(iv.size()) * 64'd8});
    return y;
  endfunction

  // GCTR(icb, x) on zero-padded blocks of n bytes: x XOR E(K, icb), E(K, inc32(icb)), ...;
  // the bytes of the last block past n stay zero
  function jice_ref_blocks_t gctr_blocks(bit [127:0] icb, const ref jice_ref_blocks_t x,
                                         input int unsigned n);
    jice_ref_blocks_t y;
    bit [127:0]       cb;
    bit [127:0]       ks;
    int unsigned      rem;
    cb = icb;
    foreach (x[i]) begin
      ks = aes.encrypt(cb);
      rem = n - 16 * i;
      if (rem < 16) ks &= ~('1 >> (8 * rem));
      y.push_back(x[i] ^ ks);
      cb = inc32(cb);
    end
    return y;
  endfunction

  function jice_ref_bytes_t gctr(bit [127:0] icb, const ref jice_ref_bytes_t x);
    jice_ref_blocks_t xb;
    jice_ref_blocks_t yb;
    xb = jice_ref_util::to_blocks(x);
    yb = gctr_blocks(icb, xb, x.size());
    return jice_ref_util::from_blocks(yb, x.size());
  endfunction

  // Full 16-byte tag E(K, J0) XOR GHASH(A, C)
  function bit [127:0] full_tag(bit [127:0] j0_blk, const ref jice_ref_bytes_t a,
                                const ref jice_ref_bytes_t c);
    return aes.encrypt(j0_blk) ^ gh.hash_gcm(a, c);
  endfunction

  // GCM-AE: ciphertext c and the leading tag_len bytes of the tag
  function void encrypt(const ref jice_ref_bytes_t iv, const ref jice_ref_bytes_t a,
                        const ref jice_ref_bytes_t p, input int unsigned tag_len,
                        output jice_ref_bytes_t c, output jice_ref_bytes_t tag);
    bit [127:0]       jb;
    jice_ref_blocks_t ab;
    jice_ref_blocks_t pb;
    jice_ref_blocks_t cb;
    jb  = j0(iv);
    ab  = jice_ref_util::to_blocks(a);
    pb  = jice_ref_util::to_blocks(p);
    cb  = gctr_blocks(inc32(jb), pb, p.size());
    c   = jice_ref_util::from_blocks(cb, p.size());
    tag = jice_ref_util::block_bytes(aes.encrypt(jb) ^ gh.hash_gcm_blocks(ab, a.size(), cb,
                                                                          p.size()), tag_len);
  endfunction

  // GCM-AD: plaintext p (always returned) and whether tag matches its own length of tag bytes;
  // last_tag keeps the computed full tag
  function bit decrypt(const ref jice_ref_bytes_t iv, const ref jice_ref_bytes_t a,
                       const ref jice_ref_bytes_t c, const ref jice_ref_bytes_t tag,
                       output jice_ref_bytes_t p);
    bit [127:0]       jb;
    jice_ref_blocks_t ab;
    jice_ref_blocks_t cb;
    jice_ref_blocks_t pb;
    jice_ref_bytes_t  t;
    jb = j0(iv);
    ab = jice_ref_util::to_blocks(a);
    cb = jice_ref_util::to_blocks(c);
    pb = gctr_blocks(inc32(jb), cb, c.size());
    p  = jice_ref_util::from_blocks(pb, c.size());
    last_tag = aes.encrypt(jb) ^ gh.hash_gcm_blocks(ab, a.size(), cb, c.size());
    t  = jice_ref_util::block_bytes(last_tag, tag.size());
    return jice_ref_util::bytes_equal(t, tag);
  endfunction

  // GMAC: the tag of GCM with an empty text
  function jice_ref_bytes_t gmac(const ref jice_ref_bytes_t iv, const ref jice_ref_bytes_t a,
                                 input int unsigned tag_len);
    jice_ref_bytes_t c;
    jice_ref_bytes_t tag;
    jice_ref_bytes_t empty;
    encrypt(iv, a, empty, tag_len, c, tag);
    return tag;
  endfunction

endclass : jice_ref_gcm
