// H powers of one context, H^1..H^q, as the key install writes them into the context store
// (programming model, "Key-load port"), and the q-lane GHASH of the architecture specification
// ("Crypto core data flow"): block i of an n-block hash is multiplied by H^pow with
// pow = min(q, n - i) and accumulates in lane i mod q; the hash is the XOR of the lanes. This
// equals the sequential GHASH of the same blocks; hash_lanes() computes it the lane way so that
// a test can prove the equality and drive a unit with the same powers.
class jice_ref_hpow;

  int unsigned q;
  bit [127:0] h;
  bit [127:0] pw[];  // pw[i] = H^(i+1)

  function new(bit [127:0] h_i, int unsigned q_i);
    q  = q_i;
    h  = h_i;
    pw = new[q_i];
    pw[0] = h_i;
    for (int unsigned i = 1; i < q_i; i++) pw[i] = jice_ref_gf128::mul(pw[i-1], h_i);
  endfunction

  // H powers of the key (H = E(K, 0^128))
  static function jice_ref_hpow from_key(bit [255:0] key, jice_ref_spec::key_size_e key_size,
                                         int unsigned q_i);
    jice_ref_gcm g;
    jice_ref_hpow hp;
    g  = jice_ref_gcm::get(key, key_size);
    hp = new(g.h, q_i);
    return hp;
  endfunction

  // Power index of block i of an n-block hash: min(q, n - i)
  function int unsigned pow_of(int unsigned i, int unsigned n);
    return (n - i < q) ? (n - i) : q;
  endfunction

  // GHASH of the blocks computed with q lane accumulators and tail powers
  function bit [127:0] hash_lanes(const ref jice_ref_blocks_t x);
    bit [127:0] acc[];
    bit [127:0] y;
    int unsigned n;
    n   = x.size();
    acc = new[q];
    foreach (acc[l]) acc[l] = '0;
    for (int unsigned i = 0; i < n; i++) begin
      acc[i%q] = jice_ref_gf128::mul(acc[i%q] ^ x[i], pw[pow_of(i, n)-1]);
    end
    y = '0;
    foreach (acc[l]) y ^= acc[l];
    return y;
  endfunction

endclass : jice_ref_hpow
