// Descriptor of the programming model ("Descriptor", 64 bytes, eight little-endian 64-bit words)
// as fields, with the codec to and from its bytes. Reserved bits are kept so that a test can set
// them (ST_MALFORMED, detail 1). The IV sits in words 6 and 7 (byte 0 at the lowest address) for
// IV_LEN <= 16; otherwise word 6 is the IV pointer and word 7 is reserved. write_list() writes a
// gather or scatter list (16-byte entries: pointer, length, reserved) into a memory.
class jice_ref_desc;

  bit [jice_ref_spec::CtxBits-1:0] ctx;
  bit dir;  // 0 encrypt, 1 decrypt
  bit gmac;
  bit gather;
  bit irq;
  bit cmac;  // AES-CMAC: dir 0 generate, 1 verify; the message is the text, the MAC at tag_ptr
  bit [jice_ref_spec::TagLenBits-1:0] tag_len;
  bit [jice_ref_spec::IvLenBits-1:0] iv_len;
  bit [jice_ref_spec::LenBits-1:0] aad_len;
  bit [jice_ref_spec::LenBits-1:0] text_len;
  bit [jice_ref_spec::CookieBits-1:0] cookie;
  bit [63:0] aad_ptr;  // or AAD gather list pointer
  bit [63:0] text_ptr;  // or text gather list pointer
  bit [63:0] out_ptr;  // or output scatter list pointer
  bit [63:0] tag_ptr;
  bit [63:0] w6;  // IV bytes 0..7, or the IV pointer
  bit [63:0] w7;  // IV bytes 8..15, or reserved
  bit [63:0] w0_rsv;  // reserved bits of word 0 (only jice_ref_spec::W0Reserved bits are used)
  bit [31:0] w1_rsv;  // word 1 bits 63:32

  function new();
    tag_len = 5'd16;
    iv_len  = 7'd12;
  endfunction

  // Inline IV (up to 16 bytes) into words 6 and 7
  function void set_iv_inline(const ref jice_ref_bytes_t iv);
    bit [127:0] v;
    v = '0;
    for (int unsigned i = 0; i < jice_ref_spec::IvInlineBytes && i < iv.size(); i++) begin
      v[8*i+:8] = iv[i];
    end
    w6 = v[63:0];
    w7 = v[127:64];
  endfunction

  function jice_ref_bytes_t iv_inline();
    jice_ref_bytes_t b;
    bit [127:0]      v;
    v = {w7, w6};
    for (int unsigned i = 0; i < jice_ref_spec::IvInlineBytes && i < iv_len; i++) begin
      b.push_back(v[8*i+:8]);
    end
    return b;
  endfunction

  function bit [63:0] word(int unsigned i);
    case (i)
      0: begin
        return (64'(ctx) << jice_ref_spec::CtxLsb) | (64'(dir) << jice_ref_spec::DirBit)
          | (64'(gmac) << jice_ref_spec::GmacBit) | (64'(gather) << jice_ref_spec::GatherBit)
          | (64'(irq) << jice_ref_spec::IrqBit) | (64'(cmac) << jice_ref_spec::CmacBit)
          | (64'(tag_len) << jice_ref_spec::TagLenLsb)
          | (64'(iv_len) << jice_ref_spec::IvLenLsb) | (64'(aad_len) << jice_ref_spec::AadLenLsb)
          | (64'(text_len) << jice_ref_spec::TextLenLsb) | (w0_rsv & jice_ref_spec::W0Reserved);
      end
      1: return {w1_rsv, cookie};
      jice_ref_spec::AadPtrWord: return aad_ptr;
      jice_ref_spec::TextPtrWord: return text_ptr;
      jice_ref_spec::OutPtrWord: return out_ptr;
      jice_ref_spec::TagPtrWord: return tag_ptr;
      jice_ref_spec::IvWord: return w6;
      default: return w7;
    endcase
  endfunction

  function jice_ref_bytes_t to_bytes();
    jice_ref_bytes_t b;
    bit [63:0]       v;
    for (int unsigned i = 0; i < jice_ref_spec::DescWords; i++) begin
      v = word(i);
      for (int unsigned k = 0; k < 8; k++) b.push_back(v[8*k+:8]);
    end
    return b;
  endfunction

  // Field of len bits at lsb of a word
  static function bit [63:0] field(bit [63:0] w, int unsigned lsb, int unsigned len);
    return (w >> lsb) & ((64'd1 << len) - 1);
  endfunction

  function void from_bytes(const ref jice_ref_bytes_t b);
    bit [63:0] v[jice_ref_spec::DescWords];
    for (int unsigned i = 0; i < jice_ref_spec::DescWords; i++) begin
      for (int unsigned k = 0; k < 8; k++) v[i][8*k+:8] = (8 * i + k < b.size()) ? b[8*i+k] : 0;
    end
    ctx      = jice_ref_spec::CtxBits'(field(v[0], jice_ref_spec::CtxLsb, jice_ref_spec::CtxBits));
    dir      = v[0][jice_ref_spec::DirBit];
    gmac     = v[0][jice_ref_spec::GmacBit];
    gather   = v[0][jice_ref_spec::GatherBit];
    irq      = v[0][jice_ref_spec::IrqBit];
    cmac     = v[0][jice_ref_spec::CmacBit];
    tag_len  = jice_ref_spec::TagLenBits'(field(v[0], jice_ref_spec::TagLenLsb,
                                                jice_ref_spec::TagLenBits));
    iv_len   = jice_ref_spec::IvLenBits'(field(v[0], jice_ref_spec::IvLenLsb,
                                               jice_ref_spec::IvLenBits));
    aad_len  = jice_ref_spec::LenBits'(field(v[0], jice_ref_spec::AadLenLsb,
                                             jice_ref_spec::LenBits));
    text_len = jice_ref_spec::LenBits'(field(v[0], jice_ref_spec::TextLenLsb,
                                             jice_ref_spec::LenBits));
    w0_rsv   = v[0] & jice_ref_spec::W0Reserved;
    cookie   = jice_ref_spec::CookieBits'(field(v[1], 0, jice_ref_spec::CookieBits));
    w1_rsv   = 32'((v[1] & jice_ref_spec::W1Reserved) >> jice_ref_spec::CookieBits);
    aad_ptr  = v[jice_ref_spec::AadPtrWord];
    text_ptr = v[jice_ref_spec::TextPtrWord];
    out_ptr  = v[jice_ref_spec::OutPtrWord];
    tag_ptr  = v[jice_ref_spec::TagPtrWord];
    w6       = v[jice_ref_spec::IvWord];
    w7       = v[jice_ref_spec::IvWord+1];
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
      longint unsigned e;
      e = addr + jice_ref_spec::ListEntryBytes * i;
      mem.write_u64(e + jice_ref_spec::ListPtrOffset, ptrs[i]);
      mem.write_u64(e + jice_ref_spec::ListLenOffset, {rsv, 16'(lens[i])});
    end
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
      "ctx %0d dir %0d gmac %0d cmac %0d gather %0d tag_len %0d iv_len %0d aad %0d text %0d",
      ctx,
      dir,
      gmac,
      cmac,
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
