// Descriptor of the programming model ("Descriptor", 64 bytes, eight little-endian 64-bit words)
// as fields, with the codec to and from its bytes. Reserved bits are kept so that a test can set
// them (ST_MALFORMED, detail 1). The IV sits in words 6 and 7 (byte 0 at the lowest address) for
// IV_LEN <= 16; otherwise word 6 is the IV pointer and word 7 is reserved. write_list() writes a
// gather or scatter list (16-byte entries: pointer, length, reserved) into a memory.
class jice_ref_desc;

  bit [ 7:0] ctx;
  bit        dir;  // 0 encrypt, 1 decrypt
  bit        gmac;
  bit        gather;
  bit        irq;
  bit [ 4:0] tag_len;
  bit [ 6:0] iv_len;
  bit [15:0] aad_len;
  bit [15:0] text_len;
  bit [31:0] cookie;
  bit [63:0] aad_ptr;  // or AAD gather list pointer
  bit [63:0] text_ptr;  // or text gather list pointer
  bit [63:0] out_ptr;  // or output scatter list pointer
  bit [63:0] tag_ptr;
  bit [63:0] w6;  // IV bytes 0..7, or the IV pointer
  bit [63:0] w7;  // IV bytes 8..15, or reserved
  bit [63:0] w0_rsv;  // reserved bits of word 0 (only DescW0Reserved bits are used)
  bit [31:0] w1_rsv;  // word 1 bits 63:32

  function new();
    tag_len = 5'd16;
    iv_len  = 7'd12;
  endfunction

  // Inline IV (up to 16 bytes) into words 6 and 7
  function void set_iv_inline(const ref jice_ref_bytes_t iv);
    bit [127:0] v;
    v = '0;
    for (int unsigned i = 0; i < 16 && i < iv.size(); i++) v[8*i+:8] = iv[i];
    w6 = v[63:0];
    w7 = v[127:64];
  endfunction

  function jice_ref_bytes_t iv_inline();
    jice_ref_bytes_t b;
    bit [127:0]      v;
    v = {w7, w6};
    for (int unsigned i = 0; i < 16 && i < iv_len; i++) b.push_back(v[8*i+:8]);
    return b;
  endfunction

  function bit [63:0] word(int unsigned i);
    case (i)
      0: return (64'(ctx) << DescCtxLsb) | (64'(dir) << DescDirBit) | (64'(gmac) << DescGmacBit)
         | (64'(gather) << DescGatherBit) | (64'(irq) << DescIrqBit)
         | (64'(tag_len) << DescTagLenLsb) | (64'(iv_len) << DescIvLenLsb)
         | (64'(aad_len) << DescAadLenLsb) | (64'(text_len) << DescTextLenLsb)
         | (w0_rsv & DescW0Reserved);
      1: return {w1_rsv, cookie};
      2: return aad_ptr;
      3: return text_ptr;
      4: return out_ptr;
      5: return tag_ptr;
      6: return w6;
      default: return w7;
    endcase
  endfunction

  function jice_ref_bytes_t to_bytes();
    jice_ref_bytes_t b;
    bit [63:0]       v;
    for (int unsigned i = 0; i < 8; i++) begin
      v = word(i);
      for (int unsigned k = 0; k < 8; k++) b.push_back(v[8*k+:8]);
    end
    return b;
  endfunction

  function void from_bytes(const ref jice_ref_bytes_t b);
    bit [63:0] v[8];
    for (int unsigned i = 0; i < 8; i++) begin
      for (int unsigned k = 0; k < 8; k++) v[i][8*k+:8] = (8 * i + k < b.size()) ? b[8*i+k] : 0;
    end
    ctx      = v[0][DescCtxLsb+:8];
    dir      = v[0][DescDirBit];
    gmac     = v[0][DescGmacBit];
    gather   = v[0][DescGatherBit];
    irq      = v[0][DescIrqBit];
    tag_len  = v[0][DescTagLenLsb+:5];
    iv_len   = v[0][DescIvLenLsb+:7];
    aad_len  = v[0][DescAadLenLsb+:16];
    text_len = v[0][DescTextLenLsb+:16];
    w0_rsv   = v[0] & DescW0Reserved;
    cookie   = v[1][31:0];
    w1_rsv   = v[1][63:32];
    aad_ptr  = v[2];
    text_ptr = v[3];
    out_ptr  = v[4];
    tag_ptr  = v[5];
    w6       = v[6];
    w7       = v[7];
  endfunction

  function void write(jice_ref_mem mem, longint unsigned addr);
    jice_ref_bytes_t b;
    b = to_bytes();
    mem.write_bytes(addr, b);
  endfunction

  // A list of entries (pointer, length) at addr; rsv fills bytes 10..15 of every entry
  static function void write_list(jice_ref_mem mem, longint unsigned addr,
                                  const ref longint unsigned ptrs[$],
                                  const ref int unsigned lens[$], input bit [47:0] rsv = '0);
    foreach (ptrs[i]) begin
      mem.write_u64(addr + 16 * i, ptrs[i]);
      mem.write_u64(addr + 16 * i + 8, {rsv, 16'(lens[i])});
    end
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
      "ctx %0d dir %0d gmac %0d gather %0d tag_len %0d iv_len %0d aad %0d text %0d",
      ctx,
      dir,
      gmac,
      gather,
      tag_len,
      iv_len,
      aad_len,
      text_len
    );
    return {
      s,
      $sformatf(
        " aad_ptr %h text_ptr %h out_ptr %h tag_ptr %h w6 %h w7 %h",
        aad_ptr,
        text_ptr,
        out_ptr,
        tag_ptr,
        w6,
        w7
      )
    };
  endfunction

endclass : jice_ref_desc
