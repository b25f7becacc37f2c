// One case of the MACsec frame vector file dv/tests/cases/macsec.jsonl (format in the vector
// document, section "MACsec frame vectors"): key, SCI, sideband fields, PN, the plaintext frame
// and the protected frame, "pass" or "fail" (forged). An XPN case (macsec_xpn.jsonl, section
// "MACsec XPN frame vectors") adds "xpn": "1", the SSCI, the salt and a 64-bit PN; pn keeps its
// low 32 bits (the SecTAG's). A padded case adds "pad": the octets after the ICV of the
// protected frame (SL nonzero), which a protection does not produce and a validation drops.
// load() reads a whole file; a line that does not parse, or whose
// fields are out of range, is counted as bad.
class jice_inl_vector;

  string                  name;
  bit                     expect_pass;
  string                  source;
  jice_ref_bytes_t        key;
  bit              [63:0] sci;
  bit              [ 1:0] mode;
  int unsigned            conf_offset;
  int unsigned            aad_len;
  bit              [31:0] pn;
  bit              [63:0] pn64;  // the full PN (the SecTAG's 32 bits for a 32-bit case)
  bit                     xpn;
  bit              [31:0] ssci;
  bit              [95:0] salt;
  jice_ref_bytes_t        frame;
  jice_ref_bytes_t        prot;
  int unsigned            pad;  // octets of padding at the end of prot

  static function bit [95:0] hex_wide(string s);
    jice_ref_bytes_t b;
    bit [95:0]       v;
    b = jice_ref_util::from_hex(s);
    v = '0;
    foreach (b[i]) v = {v[87:0], b[i]};
    return v;
  endfunction

  static function bit [63:0] hex_value(string s);
    jice_ref_bytes_t b;
    bit [63:0]       v;
    b = jice_ref_util::from_hex(s);
    v = '0;
    foreach (b[i]) v = {v[55:0], b[i]};
    return v;
  endfunction

  function bit parse(string line);
    string e;
    string m;
    string f;
    name        = jice_ref_vector::field(line, "name");
    e           = jice_ref_vector::field(line, "expect");
    expect_pass = (e == "pass");
    source      = jice_ref_vector::field(line, "source");
    key         = jice_ref_util::from_hex(jice_ref_vector::field(line, "key"));
    sci         = hex_value(jice_ref_vector::field(line, "sci"));
    m           = jice_ref_vector::field(line, "mode");
    f           = jice_ref_vector::field(line, "conf_offset");
    conf_offset = f.atoi();
    f           = jice_ref_vector::field(line, "aad_len");
    aad_len     = f.atoi();
    pn64        = hex_value(jice_ref_vector::field(line, "pn"));
    pn          = pn64[31:0];
    xpn         = jice_ref_vector::field(line, "xpn") == "1";
    ssci        = 32'(hex_value(jice_ref_vector::field(line, "ssci")));
    salt        = hex_wide(jice_ref_vector::field(line, "salt"));
    frame       = jice_ref_util::from_hex(jice_ref_vector::field(line, "frame"));
    prot        = jice_ref_util::from_hex(jice_ref_vector::field(line, "protected"));
    f           = jice_ref_vector::field(line, "pad");
    pad         = f.atoi();
    case (m)
      "INL_INTEGRITY": mode = jice_ref_inline::ModeIntegrity;
      "INL_CONF":      mode = jice_ref_inline::ModeConf;
      "INL_CONF_OFS":  mode = jice_ref_inline::ModeConfOfs;
      default:         return 1'b0;
    endcase
    if (e != "pass" && e != "fail") return 1'b0;
    if (key.size() != 16 && key.size() != 32) return 1'b0;
    if (prot.size() != frame.size() + 16 + pad || frame.size() < aad_len) return 1'b0;
    if (aad_len < jice_ref_inline::AadLenMin || aad_len > jice_ref_inline::AadLenMax) return 1'b0;
    if (conf_offset > 127 || (mode != jice_ref_inline::ModeConfOfs && conf_offset != 0)) begin
      return 1'b0;
    end
    if (!xpn && pn64[63:32] != 0) return 1'b0;
    return name != "";
  endfunction

  // The protected frame as a protection gives it: without the padding
  function jice_ref_bytes_t prot_unpadded();
    jice_ref_bytes_t b;
    b = prot;
    repeat (pad) void'(b.pop_back());
    return b;
  endfunction

  function jice_key_size_e key_size();
    return jice_ref_util::key_size_of_len(key.size());
  endfunction

  function bit [255:0] key_field();
    return jice_ref_util::key_field(key);
  endfunction

  static function void load(string path, output jice_inl_vector vecs[$], output int bad);
    int             fd;
    string          line;
    jice_inl_vector v;
    vecs.delete();
    bad = 0;
    fd  = $fopen(path, "r");
    if (fd == 0) begin
      bad = -1;
      return;
    end
    while ($fgets(
      line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      v = new();
      if (v.parse(line)) vecs.push_back(v);
      else bad++;
    end
    $fclose(fd);
  endfunction

endclass : jice_inl_vector
