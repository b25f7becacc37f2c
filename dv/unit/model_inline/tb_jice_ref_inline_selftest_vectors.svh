// MACsec vector part of the inline model self-test (included into tb_jice_ref_inline_selftest):
// every case of dv/tests/cases/macsec.jsonl (format in doc/vectors.rst) against the model in
// both directions. A "pass" case: protect of the plaintext frame, with the case's PN as the
// context's next PN, gives the protected frame (the ingress PN field is zeroed on every other
// case, so the model must write it); validate of the protected frame gives the plaintext frame
// and moves the next expected PN past the case's PN; the same frame again is a replay. A "fail"
// (forged) case: validate flags ICV_FAIL alone, sends the case's plaintext (the bytes decrypted
// before the flag) and leaves the replay state unchanged. A padded case ("pad", SL nonzero):
// protect gives the protected frame without its padding; validate of the padded frame drops
// the padding.

// One case of the file, the fields as the flat JSON object gives them
typedef struct {
  string           name;
  bit              expect_pass;
  string           source;
  jice_ref_bytes_t key;
  bit [63:0]       sci;
  bit              send_sci;
  bit [1:0]        mode;
  int unsigned     conf_offset;
  int unsigned     aad_len;
  bit [31:0]       pn;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t prot;
  int unsigned     pad;  // octets after the ICV of prot
} macsec_case_t;

function automatic bit [63:0] hex_bits(string s);
  jice_ref_bytes_t b;
  bit [63:0] v;
  b = jice_ref_util::from_hex(s);
  v = '0;
  foreach (b[i]) v = {v[55:0], b[i]};
  return v;
endfunction

// Parse one line; 0 when a field is missing or out of range
function automatic bit parse_case(string line, output macsec_case_t c);
  string e;
  string m;
  string f;
  c.name = jice_ref_vector::field(line, "name");
  e = jice_ref_vector::field(line, "expect");
  c.expect_pass = (e == "pass");
  c.source = jice_ref_vector::field(line, "source");
  c.key = jice_ref_util::from_hex(jice_ref_vector::field(line, "key"));
  c.sci = hex_bits(jice_ref_vector::field(line, "sci"));
  c.send_sci = (jice_ref_vector::field(line, "send_sci") == "1");
  m = jice_ref_vector::field(line, "mode");
  f = jice_ref_vector::field(line, "conf_offset");
  c.conf_offset = f.atoi();
  f = jice_ref_vector::field(line, "aad_len");
  c.aad_len = f.atoi();
  c.pn = 32'(hex_bits(jice_ref_vector::field(line, "pn")));
  c.frame = jice_ref_util::from_hex(jice_ref_vector::field(line, "frame"));
  c.prot = jice_ref_util::from_hex(jice_ref_vector::field(line, "protected"));
  f = jice_ref_vector::field(line, "pad");
  c.pad = f.atoi();
  case (m)
    "INL_INTEGRITY": c.mode = jice_ref_inline::ModeIntegrity;
    "INL_CONF": c.mode = jice_ref_inline::ModeConf;
    "INL_CONF_OFS": c.mode = jice_ref_inline::ModeConfOfs;
    default: return 1'b0;
  endcase
  if (e != "pass" && e != "fail") return 1'b0;
  if (c.key.size() != 16 && c.key.size() != 32) return 1'b0;
  if (c.prot.size() != c.frame.size() + 16 + c.pad || c.frame.size() < c.aad_len) return 1'b0;
  return c.name != "" && (c.source == "scapy" || c.source == "aesgcm");
endfunction

// One case in both directions
function automatic void run_case(jice_ref_inline m, bit [7:0] ctx, macsec_case_t c, bit zero_pn,
                                 inout int unsigned n_scapy, inout int unsigned n_aesgcm);
  jice_ref_bytes_t ing;
  jice_ref_bytes_t egress;
  jice_ref_bytes_t unpadded;
  flags_t f;
  bit [32:0] rx_before;
  unpadded = c.prot;
  repeat (c.pad) void'(unpadded.pop_back());
  m.install(ctx, jice_ref_util::key_size_of_len(c.key.size()), jice_ref_util::key_field(c.key),
            c.sci);
  if (c.expect_pass) begin
    ing = c.frame;
    if (zero_pn) for (int i = 16; i < 20; i++) ing[i] = 8'h00;
    m.set_tx_next_pn(ctx, {1'b0, c.pn});
    f = m.frame(make_sb(ctx, 1'b0, c.mode, c.aad_len, c.conf_offset, $urandom()), ing, egress);
    check_flags(f, '0, {c.name, " protect"});
    check_bytes(egress, unpadded, {c.name, " protect"});
    check(m.tx_next_pn[ctx] == {1'b0, c.pn} + 33'd1, {c.name, " transmit next PN"});
    m.set_rx_next_pn(ctx, {1'b0, c.pn});
    f = m.frame(make_sb(ctx, 1'b1, c.mode, c.aad_len, c.conf_offset, c.pn), c.prot, egress);
    check_flags(f, '0, {c.name, " validate"});
    check_bytes(egress, c.frame, {c.name, " validate"});
    check(m.rx_next_pn[ctx] == {1'b0, c.pn} + 33'd1, {c.name, " receive next PN"});
    f = m.frame(make_sb(ctx, 1'b1, c.mode, c.aad_len, c.conf_offset, c.pn), c.prot, egress);
    check_flags(f, flag(ReplayFail), {c.name, " replayed"});
    check(m.rx_next_pn[ctx] == {1'b0, c.pn} + 33'd1, {c.name, " replay keeps the state"});
  end else begin
    rx_before = {1'b0, c.pn};
    m.set_rx_next_pn(ctx, rx_before);
    f = m.frame(make_sb(ctx, 1'b1, c.mode, c.aad_len, c.conf_offset, c.pn), c.prot, egress);
    check_flags(f, flag(IcvFail), {c.name, " forged"});
    check_bytes(egress, c.frame, {c.name, " forged: decrypted bytes"});
    check(m.rx_next_pn[ctx] == rx_before, {c.name, " forged frame keeps the state"});
  end
  if (c.source == "scapy") n_scapy++;
  else n_aesgcm++;
endfunction

task automatic t_vectors(string path);
  jice_ref_cfg cfg;
  jice_ref_inline m;
  macsec_case_t c;
  int fd;
  string line;
  int unsigned n;
  int unsigned bad;
  int unsigned n_fail;
  int unsigned n_scapy;
  int unsigned n_aesgcm;
  int unsigned n_residue[16];
  int unsigned n_mode[3];
  int unsigned n_key[2];
  int unsigned max_len;
  cfg = new();
  m = new(cfg);
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("MACsec vector file %s opens", path));
  if (fd == 0) return;
  n = 0;
  bad = 0;
  n_fail = 0;
  n_scapy = 0;
  n_aesgcm = 0;
  max_len = 0;
  foreach (n_residue[i]) n_residue[i] = 0;
  foreach (n_mode[i]) n_mode[i] = 0;
  foreach (n_key[i]) n_key[i] = 0;
  while ($fgets(
    line, fd
  ) > 0) begin
    if (line.len() < 2) continue;
    if (!parse_case(line, c)) begin
      bad++;
      continue;
    end
    run_case(m, 8'(n % cfg.num_contexts), c, n[0], n_scapy, n_aesgcm);
    n++;
    if (!c.expect_pass) n_fail++;
    n_residue[(c.frame.size()-c.aad_len)%16]++;
    n_mode[c.mode]++;
    n_key[c.key.size()/32]++;
    if (c.prot.size() > max_len) max_len = c.prot.size();
  end
  $fclose(fd);
  check(bad == 0, $sformatf("MACsec vector file: %0d lines do not parse", bad));
  check(
    n >= 300 && n_fail >= 32 && n_scapy >= 200 && n_aesgcm >= 50, $sformatf(
    "MACsec vector file: %0d cases, %0d forged, %0d scapy, %0d aesgcm", n, n_fail, n_scapy, n_aesgcm
    ));
  foreach (n_residue[i]) begin
    check(n_residue[i] > 0, $sformatf("MACsec vectors: user data of length %0d mod 16", i));
  end
  check(n_mode[0] > 0 && n_mode[1] > 0 && n_mode[2] > 0 && n_key[0] > 0 && n_key[1] > 0,
        "MACsec vectors: every mode and both key sizes");
  check(max_len >= 9216, "MACsec vectors: a jumbo frame");
  $display("macsec: %0d cases (%0d forged; %0d scapy, %0d aesgcm; longest %0d bytes) from %s", n,
           n_fail, n_scapy, n_aesgcm, max_len, path);
endtask
