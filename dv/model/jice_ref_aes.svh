// AES forward cipher and key expansion (FIPS 197, sections 5.1 and 5.2) for 128-, 192- and
// 256-bit keys. The round keys are expanded once per object; the rounds use the usual 32-bit
// tables that merge SubBytes, ShiftRows and MixColumns (te0..te3 are rotations of one table).
// The S-box is computed from its definition (inverse in GF(2^8) and the affine map, FIPS 197,
// section 5.1.1), not typed in. The key field is block order from bit 255 (architecture
// specification, "Byte and bit order"): AES-128 uses key[255:128], AES-192 key[255:64].
class jice_ref_aes;

  static bit [7:0] sbox[256];
  static bit [31:0] te0[256];
  static bit [31:0] te1[256];
  static bit [31:0] te2[256];
  static bit [31:0] te3[256];
  static bit tables_built = 1'b0;

  jice_ref_spec::key_size_e key_size;
  bit [255:0] key;
  int unsigned nr;  // rounds: 10, 12 or 14
  bit [31:0] w[60];  // expanded key, 4 * (nr + 1) words

  static function bit [7:0] xtime(bit [7:0] a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
  endfunction

  static function bit [7:0] gmul8(bit [7:0] a, bit [7:0] b);
    bit [7:0] p;
    p = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= a;
      a = xtime(a);
    end
    return p;
  endfunction

  static function void build_tables();
    bit [7:0] inv;
    bit [7:0] s;
    bit [7:0] s2;
    bit [7:0] s3;
    if (tables_built) return;
    for (int unsigned x = 0; x < 256; x++) begin
      // multiplicative inverse by search (256 x 256 products, once)
      inv = '0;
      for (int unsigned y = 1; y < 256; y++) begin
        if (gmul8(8'(x), 8'(y)) == 8'h01) inv = 8'(y);
      end
      s = inv ^ {inv[6:0], inv[7]} ^ {inv[5:0], inv[7:6]} ^ {inv[4:0], inv[7:5]}
        ^ {inv[3:0], inv[7:4]} ^ 8'h63;
      sbox[x] = s;
      s2 = xtime(s);
      s3 = s2 ^ s;
      te0[x] = {s2, s, s, s3};
      te1[x] = {s3, s2, s, s};
      te2[x] = {s, s3, s2, s};
      te3[x] = {s, s, s3, s2};
    end
    tables_built = 1'b1;
  endfunction

  static function bit [31:0] sub_word(bit [31:0] v);
    return {sbox[v[31:24]], sbox[v[23:16]], sbox[v[15:8]], sbox[v[7:0]]};
  endfunction

  // A narrow constructor argument taken from a packed-struct member reaches the constructor
  // with the bits above its width uncleared in Verilator 5.052: the size is masked here.
  function new(bit [255:0] key_i, jice_ref_spec::key_size_e size_i);
    int unsigned nk;
    int unsigned sz;
    bit [31:0]   t;
    bit [7:0]    rcon;
    build_tables();
    sz       = 32'(size_i) & 32'h3;
    key      = key_i;
    key_size = jice_ref_spec::key_size_e'(sz);
    case (sz)
      1:       nk = 6;
      2:       nk = 8;
      default: nk = 4;
    endcase
    nr = nk + 6;
    for (int unsigned i = 0; i < nk; i++) w[i] = key_i[255-32*i-:32];
    rcon = 8'h01;
    for (int unsigned i = nk; i < 4 * (nr + 1); i++) begin
      t = w[i-1];
      if (i % nk == 0) begin
        t = sub_word({t[23:0], t[31:24]}) ^ {rcon, 24'h0};
        rcon = xtime(rcon);
      end else if (nk > 6 && i % nk == 4) begin
        t = sub_word(t);
      end
      w[i] = w[i-nk] ^ t;
    end
  endfunction

  // Cipher(in) with the expanded key (FIPS 197, section 5.1)
  function bit [127:0] encrypt(bit [127:0] blk);
    bit [31:0] s0;
    bit [31:0] s1;
    bit [31:0] s2;
    bit [31:0] s3;
    bit [31:0] t0;
    bit [31:0] t1;
    bit [31:0] t2;
    bit [31:0] t3;
    s0 = blk[127:96] ^ w[0];
    s1 = blk[95:64] ^ w[1];
    s2 = blk[63:32] ^ w[2];
    s3 = blk[31:0] ^ w[3];
    for (int unsigned r = 1; r < nr; r++) begin
      t0 = te0[s0[31:24]] ^ te1[s1[23:16]] ^ te2[s2[15:8]] ^ te3[s3[7:0]] ^ w[4*r];
      t1 = te0[s1[31:24]] ^ te1[s2[23:16]] ^ te2[s3[15:8]] ^ te3[s0[7:0]] ^ w[4*r+1];
      t2 = te0[s2[31:24]] ^ te1[s3[23:16]] ^ te2[s0[15:8]] ^ te3[s1[7:0]] ^ w[4*r+2];
      t3 = te0[s3[31:24]] ^ te1[s0[23:16]] ^ te2[s1[15:8]] ^ te3[s2[7:0]] ^ w[4*r+3];
      s0 = t0;
      s1 = t1;
      s2 = t2;
      s3 = t3;
    end
    t0 = {sbox[s0[31:24]], sbox[s1[23:16]], sbox[s2[15:8]], sbox[s3[7:0]]} ^ w[4*nr];
    t1 = {sbox[s1[31:24]], sbox[s2[23:16]], sbox[s3[15:8]], sbox[s0[7:0]]} ^ w[4*nr+1];
    t2 = {sbox[s2[31:24]], sbox[s3[23:16]], sbox[s0[15:8]], sbox[s1[7:0]]} ^ w[4*nr+2];
    t3 = {sbox[s3[31:24]], sbox[s0[23:16]], sbox[s1[15:8]], sbox[s2[7:0]]} ^ w[4*nr+3];
    return {t0, t1, t2, t3};
  endfunction

  // Key field with the bits unused by the key size cleared (the cipher ignores them)
  static function bit [255:0] key_used(bit [255:0] key_i, jice_ref_spec::key_size_e size_i);
    case (size_i)
      jice_ref_spec::KEY_192: return {key_i[255:64], 64'h0};
      jice_ref_spec::KEY_256: return key_i;
      default: return {key_i[255:128], 128'h0};
    endcase
  endfunction

endclass : jice_ref_aes
