// One GHASH of the unit testbench: a random hash subkey H with its powers H^1..H^q, the blocks,
// the multiplier power of each block (pow = min(q, blocks left including itself), architecture
// specification, "Crypto core data flow") and the expected hash, the sequential GHASH of the
// blocks (NIST SP 800-38D, section 6.4) from the reference model.
class jice_ghash_tb_hash;

  jice_ref_hpow             hp;
  jice_ref_blocks_t         blocks;
  bit               [127:0] expected;

  function new(int unsigned n, int unsigned q);
    jice_ref_ghash gh;
    bit [127:0]    h;
    h  = {$urandom(), $urandom(), $urandom(), $urandom()};
    hp = new(h, q);
    gh = new(h);
    for (int unsigned i = 0; i < n; i++) begin
      blocks.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    expected = gh.hash_blocks(blocks);
  endfunction

  function int unsigned pow_of(int unsigned i);
    return hp.pow_of(i, blocks.size());
  endfunction

  // Multiplier of block i: H^pow
  function bit [127:0] h_of(int unsigned i);
    return hp.pw[pow_of(i)-1];
  endfunction

  function jice_hpow_t hpow();
    jice_hpow_t v;
    for (int unsigned i = 0; i < hp.q; i++) v[i] = hp.pw[i];
    return v;
  endfunction

endclass : jice_ghash_tb_hash
