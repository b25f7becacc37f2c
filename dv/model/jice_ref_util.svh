// Conversions between byte strings, blocks and hex text, shared by the model classes.
class jice_ref_util;

  // Sixteen bytes from offset ofs of b (missing bytes are zero) as a block-order block
  static function bit [127:0] block_at(const ref jice_ref_bytes_t b, input int unsigned ofs);
    bit [127:0] blk;
    blk = '0;
    for (int unsigned i = 0; i < 16; i++) begin
      if (ofs + i < b.size()) blk[127-8*i-:8] = b[ofs+i];
    end
    return blk;
  endfunction

  // Byte string as blocks, the last one zero padded
  static function jice_ref_blocks_t to_blocks(const ref jice_ref_bytes_t b);
    jice_ref_blocks_t x;
    bit [127:0]       blk;
    int unsigned      n;
    n = b.size();
    for (int unsigned ofs = 0; ofs < n; ofs += 16) begin
      blk = '0;
      if (ofs + 16 <= n) begin
        for (int unsigned i = 0; i < 16; i++) blk[127-8*i-:8] = b[ofs+i];
      end else begin
        for (int unsigned i = 0; ofs + i < n; i++) blk[127-8*i-:8] = b[ofs+i];
      end
      x.push_back(blk);
    end
    return x;
  endfunction

  // The n leading bytes of a block string
  static function jice_ref_bytes_t from_blocks(const ref jice_ref_blocks_t x, input int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(x[i/16][127-8*(i%16)-:8]);
    return b;
  endfunction

  // The n leading bytes of a block-order block
  static function jice_ref_bytes_t block_bytes(bit [127:0] blk, int unsigned n = 16);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n && i < 16; i++) b.push_back(blk[127-8*i-:8]);
    return b;
  endfunction

  // Byte string from hex text (two digits per byte, no prefix); bad digits give zero nibbles
  static function jice_ref_bytes_t from_hex(string s);
    jice_ref_bytes_t b;
    for (int i = 0; i + 1 < s.len(); i += 2) begin
      b.push_back({nibble(s.getc(i)), nibble(s.getc(i + 1))});
    end
    return b;
  endfunction

  static function bit [3:0] nibble(byte c);
    int v;
    v = int'(c);
    if (v >= "0" && v <= "9") return 4'(v - "0");
    if (v >= "a" && v <= "f") return 4'(v - "a" + 10);
    if (v >= "A" && v <= "F") return 4'(v - "A" + 10);
    return 4'h0;
  endfunction

  static function string to_hex(const ref jice_ref_bytes_t b);
    string s;
    s = "";
    foreach (b[i]) s = {s, $sformatf("%02x", b[i])};
    return s;
  endfunction

  // Block-order block from 32 hex digits
  static function bit [127:0] hex_block(string s);
    jice_ref_bytes_t b;
    b = from_hex(s);
    return block_at(b, 0);
  endfunction

  // 256-bit key field (block order from bit 255) from key bytes of 16, 24 or 32
  static function bit [255:0] key_field(const ref jice_ref_bytes_t k);
    bit [255:0] key;
    key = '0;
    for (int unsigned i = 0; i < 32 && i < k.size(); i++) key[255-8*i-:8] = k[i];
    return key;
  endfunction

  static function jice_ref_spec::key_size_e key_size_of_len(int unsigned nbytes);
    case (nbytes)
      24:      return jice_ref_spec::KEY_192;
      32:      return jice_ref_spec::KEY_256;
      default: return jice_ref_spec::KEY_128;
    endcase
  endfunction

  static function bit bytes_equal(const ref jice_ref_bytes_t a, const ref jice_ref_bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

endclass : jice_ref_util
