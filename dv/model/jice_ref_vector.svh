// One test vector of the JSON Lines case files written by dv/vectors/gen_vectors.py and
// gen_cmac.py (format in doc/vectors.rst): hex strings key, iv, aad, plaintext, ciphertext and
// tag (GCM), or key, message and mac (AES-CMAC), expect "pass" or "fail", and an optional name.
// load() reads a whole file; the parser handles the flat objects of that file only (string
// values, no escapes, no nesting).
class jice_ref_vector;

  string           name;
  jice_ref_bytes_t key;
  jice_ref_bytes_t iv;
  jice_ref_bytes_t aad;
  jice_ref_bytes_t plaintext;
  jice_ref_bytes_t ciphertext;
  jice_ref_bytes_t tag;
  jice_ref_bytes_t message;  // AES-CMAC case
  jice_ref_bytes_t mac;  // AES-CMAC case: the MAC, 1 to 16 bytes
  bit              expect_pass;

  // String value of "field" in a flat JSON object, "" when absent
  static function string field(string line, string fname);
    string pat;
    int    n;
    int    i;
    int    j;
    pat = {"\"", fname, "\""};
    n   = pat.len();
    for (i = 0; i + n <= line.len(); i++) begin
      if (line.substr(i, i + n - 1) == pat) break;
    end
    if (i + n > line.len()) return "";
    i += n;
    while (i < line.len() && (line.getc(i) == " " || line.getc(i) == ":")) i++;
    if (i >= line.len() || line.getc(i) != "\"") return "";
    i++;
    for (j = i; j < line.len() && line.getc(j) != "\""; j++) begin
    end
    if (j == i) return "";
    return line.substr(i, j - 1);
  endfunction

  function bit parse(string line);
    string e;
    if (field(line, "key") == "") return 1'b0;
    name        = field(line, "name");
    key         = jice_ref_util::from_hex(field(line, "key"));
    iv          = jice_ref_util::from_hex(field(line, "iv"));
    aad         = jice_ref_util::from_hex(field(line, "aad"));
    plaintext   = jice_ref_util::from_hex(field(line, "plaintext"));
    ciphertext  = jice_ref_util::from_hex(field(line, "ciphertext"));
    tag         = jice_ref_util::from_hex(field(line, "tag"));
    message     = jice_ref_util::from_hex(field(line, "message"));
    mac         = jice_ref_util::from_hex(field(line, "mac"));
    e           = field(line, "expect");
    expect_pass = (e == "pass");
    return (e == "pass" || e == "fail");
  endfunction

  function jice_ref_spec::key_size_e key_size();
    return jice_ref_util::key_size_of_len(key.size());
  endfunction

  function bit [255:0] key_field();
    return jice_ref_util::key_field(key);
  endfunction

  // All vectors of a file; a line that does not parse is counted in bad
  static function void load(string path, output jice_ref_vector vecs[$], output int bad);
    int    fd;
    string line;
    jice_ref_vector v;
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

endclass : jice_ref_vector
