// Arithmetic in GF(2^128) as NIST SP 800-38D, section 6.3, defines it: a block-order block is a
// polynomial with the coefficient of x^0 at bit 127, reduced by x^128 + x^7 + x^2 + x + 1.
// mul() is the bit-serial algorithm of the specification (the independent reference);
// jice_ref_ghash holds the table method used for speed. The table reduce8 gives the reduction
// of the eight coefficients x^120..x^127 when an element is multiplied by x^8.
class jice_ref_gf128;

  localparam bit [127:0] R = {8'he1, 120'h0};

  static bit [127:0] reduce8     [256];
  static bit         tables_built       = 1'b0;

  static function void build_tables();
    bit [127:0] v;
    if (tables_built) return;
    for (int unsigned b = 0; b < 256; b++) begin
      v = 128'(b);
      for (int unsigned k = 0; k < 8; k++) v = mulx(v);
      reduce8[b] = v;
    end
    tables_built = 1'b1;
  endfunction

  // x * v
  static function bit [127:0] mulx(bit [127:0] v);
    return v[0] ? ((v >> 1) ^ R) : (v >> 1);
  endfunction

  // x^8 * v through the reduction table
  static function bit [127:0] mulx8(bit [127:0] v);
    return (v >> 8) ^ reduce8[v[7:0]];
  endfunction

  // a * b, bit-serial (NIST SP 800-38D, section 6.3, Algorithm 1)
  static function bit [127:0] mul(bit [127:0] a, bit [127:0] b);
    bit [127:0] z;
    bit [127:0] v;
    z = '0;
    v = b;
    for (int i = 127; i >= 0; i--) begin
      if (a[i]) z ^= v;
      v = mulx(v);
    end
    return z;
  endfunction

  // h^n for n >= 1 (n = 0 gives the unit element x^0)
  static function bit [127:0] pow(bit [127:0] h, int unsigned n);
    bit [127:0] z;
    z = {1'b1, 127'h0};
    for (int unsigned i = 0; i < n; i++) z = mul(z, h);
    return z;
  endfunction

endclass : jice_ref_gf128
