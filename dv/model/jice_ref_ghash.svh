// GHASH with one fixed hash subkey H (NIST SP 800-38D, section 6.4), by the 8-bit table method:
// mul_h(x) = x * H with mtab[b] = (b as coefficients x^0..x^7) * H, built once per H, and sixteen
// steps of z = z * x^8 + mtab[byte]. Also GHASH over byte strings with the zero padding and the
// length block of GCM (section 7.1, step 5).
class jice_ref_ghash;

  bit [127:0] h;
  bit [127:0] mtab[256];

  function new(bit [127:0] h_i);
    h = h_i;
    jice_ref_gf128::build_tables();
    // mtab[0x80] = H (x^0), each lower bit one more power of x; linear in the byte
    mtab[0] = '0;
    mtab[8'h80] = h;
    for (int unsigned k = 1; k < 8; k++) begin
      mtab[8'h80>>k] = jice_ref_gf128::mulx(mtab[8'h80>>(k-1)]);
    end
    for (int unsigned b = 1; b < 256; b++) begin
      int unsigned lsb;
      lsb = b & (~b + 1);
      if (b != lsb) mtab[b] = mtab[lsb] ^ mtab[b^lsb];
    end
  endfunction

  // x * H
  function bit [127:0] mul_h(bit [127:0] x);
    bit [127:0] z;
    z = mtab[x[7:0]];
    for (int k = 1; k < 16; k++) begin
      z = jice_ref_gf128::mulx8(z) ^ mtab[x[8*k+:8]];
    end
    return z;
  endfunction

  // One GHASH step: (y ^ x) * H
  function bit [127:0] step(bit [127:0] y, bit [127:0] x);
    return mul_h(y ^ x);
  endfunction

  // GHASH of a block string
  function bit [127:0] hash_blocks(const ref jice_ref_blocks_t x);
    bit [127:0] y;
    y = '0;
    foreach (x[i]) y = step(y, x[i]);
    return y;
  endfunction

  // Continue GHASH y over the bytes of b, zero padded to a whole block
  function bit [127:0] absorb(bit [127:0] y, const ref jice_ref_bytes_t b);
    for (int unsigned ofs = 0; ofs < b.size(); ofs += 16) begin
      y = step(y, jice_ref_util::block_at(b, ofs));
    end
    return y;
  endfunction

  // GHASH(A || 0^v || C || 0^u || [len(A)]64 || [len(C)]64), lengths in bits
  function bit [127:0] hash_gcm(const ref jice_ref_bytes_t a, const ref jice_ref_bytes_t c);
    bit [127:0] y;
    y = absorb('0, a);
    y = absorb(y, c);
    y = step(y, {64'(a.size()) * 64'd8, 64'(c.size()) * 64'd8});
    return y;
  endfunction

  // The same from zero-padded blocks and the byte lengths
  function bit [127:0] hash_gcm_blocks(const ref jice_ref_blocks_t a, input int unsigned a_len,
                                       const ref jice_ref_blocks_t c, input int unsigned c_len);
    bit [127:0] y;
    y = '0;
    foreach (a[i]) y = mul_h(y ^ a[i]);
    foreach (c[i]) y = mul_h(y ^ c[i]);
    return mul_h(y ^ {64'(a_len) * 64'd8, 64'(c_len) * 64'd8});
  endfunction

endclass : jice_ref_ghash
