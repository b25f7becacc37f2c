// One GHASH of the unit testbench: a random hash subkey H with its powers H^1..H^q, the blocks
// and the expected hash, the sequential GHASH of the blocks (NIST SP 800-38D, section 6.4) from
// the reference model. For a lent IV hash, h_of() gives the multiplier of each block that the
// sender puts in the slot (pow = min(q, blocks left including itself), architecture
// specification, "Crypto core data flow"); a data hash carries no power.
// The monitor fills in the cycle each block was first offered, the cycle the H powers were
// first offered and the cycle of the result, for the timing model of the test.
class jice_ghash_tb_hash;

  jice_ref_hpow hp;
  jice_ref_blocks_t blocks;
  bit [127:0] expected;
  longint offered[$];  // cycle each block was first valid
  longint accepted[$];  // cycle each block was taken
  longint hpow_time;  // cycle the H powers were first valid
  longint result_time;  // cycle the hash was valid
  bit hpow_seen;

  function new(int unsigned n, int unsigned q);
    jice_ref_ghash gh;
    bit [127:0]    h;
    h  = {$urandom(), $urandom(), $urandom(), $urandom()};
    hp = new(h, q);
    gh = new(h);
    for (int unsigned i = 0; i < n; i++) begin
      blocks.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    expected    = gh.hash_blocks(blocks);
    hpow_time   = -1;
    result_time = -1;
    hpow_seen   = 1'b0;
  endfunction

  function int unsigned pow_of(int unsigned i);
    return hp.pow_of(i, blocks.size());
  endfunction

  // Multiplier of block i of a lent IV hash: H^pow
  function bit [127:0] h_of(int unsigned i);
    return hp.pw[pow_of(i)-1];
  endfunction

  function jice_ghash_tb_hpow_t hpow();
    jice_ghash_tb_hpow_t v;
    for (int unsigned i = 0; i < hp.q; i++) v[i] = hp.pw[i];
    return v;
  endfunction

endclass : jice_ghash_tb_hash
