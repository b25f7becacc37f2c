// Extended packet numbering part of the inline model self-test (included into
// tb_jice_ref_inline_selftest), from IEEE Std 802.1AE-2018 (sections 10.6 and 14.6):
// * the IV (SSCI || PN) XOR salt, computed here from its definition, against the model's;
// * transmit: the 64-bit PN written low half into the SecTAG across 2^32, exhaustion past
//   2^64 - 1 (the last PN used, then PN_EXHAUST) and the 32-bit context beside it still
//   exhausted past 2^32 - 1;
// * receive: the upper half recovered from the lowest acceptable PN (same epoch, the epoch
//   above it when the low half is below the lowest's, across 2^32 and at the window's edges),
//   the replay check and update on 64 bits, a recovery past 2^64 - 1 failing the replay check;
// * every case of the XPN vector file (dv/vectors/gen_macsec_xpn.py: scapy's MACsec layer with
//   xpn_en, ssci and salt) in both directions.

// The XPN IV from its definition
function automatic jice_ref_bytes_t xpn_iv(bit [31:0] ssci, bit [95:0] salt, bit [63:0] pn);
  jice_ref_bytes_t iv;
  bit [95:0] v;
  v = {ssci, pn} ^ salt;
  for (int i = 11; i >= 0; i--) iv.push_back(v[8*i+:8]);
  return iv;
endfunction

task automatic t_xpn_spec();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frm;
  jice_ref_bytes_t egress;
  jice_ref_bytes_t exp;
  jice_ref_bytes_t iv;
  jice_ref_gcm g;
  jice_ref_bytes_t a;
  jice_ref_bytes_t c;
  jice_ref_bytes_t icv;
  jice_ref_bytes_t empty;
  flags_t f;
  bit [255:0] key;
  bit [95:0] salt;
  bit [31:0] ssci;
  bit [63:0] rec;
  cfg  = new();
  m    = new(cfg);
  key  = rand_key();
  salt = {$urandom(), $urandom(), $urandom()};
  ssci = $urandom();
  m.install(8'd3, KEY_256, key, 64'h0011_2233_4455_6677, jice_ref_inline::PolicyAll, 32'd0,
            64'hffff_fffe, 1'b1, ssci, salt);
  check(m.xpn[3] && m.tx_next_pn[3] == 65'hffff_fffe, "XPN install: 64-bit initial PN");
  // IV of the definition
  iv = m.iv_of(8'd3, 64'h1234_5678_9abc_def0);
  exp = xpn_iv(ssci, salt, 64'h1234_5678_9abc_def0);
  check_bytes(iv, exp, "XPN IV = (SSCI || PN) XOR salt");
  // Transmit across 2^32: PNs ffff_fffe, ffff_ffff, 1_0000_0000 (SecTAG 0), 1_0000_0001
  for (int unsigned k = 0; k < 4; k++) begin
    bit [63:0] pn;
    pn  = 64'hffff_fffe + 64'(k);
    frm = make_frame(20, 40 + k, '0);
    f   = m.frame(make_sb(8'd3, 1'b0, jice_ref_inline::ModeIntegrity, 20), frm, egress);
    check_flags(f, '0, $sformatf("XPN protect PN %h", pn));
    check(m.last_pn == pn, $sformatf("XPN protect uses PN %h", pn));
    for (int i = 0; i < 4; i++) frm[16+i] = pn[31-8*i-:8];
    g = jice_ref_gcm::get(key, KEY_256);
    iv = xpn_iv(ssci, salt, pn);
    g.encrypt(iv, frm, empty, 16, c, icv);
    exp = {frm, icv};
    check_bytes(egress, exp, $sformatf("XPN protect frame, PN %h", pn));
  end
  check(m.tx_next_pn[3] == 65'h1_0000_0002, "XPN transmit PN past 2^32 is not exhausted");
  // Exhaustion at 2^64 - 1: the last PN is used, the next frame is refused
  m.set_tx_next_pn(8'd3, 65'hffff_ffff_ffff_ffff);
  frm = make_frame(20, 30, '0);
  f   = m.frame(make_sb(8'd3, 1'b0, jice_ref_inline::ModeConf, 20), frm, egress);
  check_flags(f, '0, "XPN protect with PN 2^64 - 1");
  check(m.last_pn == 64'hffff_ffff_ffff_ffff, "XPN last PN 2^64 - 1");
  f = m.frame(make_sb(8'd3, 1'b0, jice_ref_inline::ModeConf, 20), frm, egress);
  check_flags(f, flag(PnExhaust), "XPN protect past 2^64 - 1");
  // A 32-bit context is still exhausted past 2^32 - 1
  m.install(8'd4, KEY_128, key, 64'h1, jice_ref_inline::PolicyAll, 32'd0, 64'hffff_ffff);
  f = m.frame(make_sb(8'd4, 1'b0, jice_ref_inline::ModeConf, 20), frm, egress);
  check_flags(f, '0, "32-bit context: PN 2^32 - 1");
  f = m.frame(make_sb(8'd4, 1'b0, jice_ref_inline::ModeConf, 20), frm, egress);
  check_flags(f, flag(PnExhaust), "32-bit context: exhausted past 2^32 - 1");
  check(!m.xpn[4] && m.ssci[4] == '0 && m.salt[4] == '0, "32-bit context: no SSCI or salt");
  // The 32-bit context keeps the low half of a 64-bit initial PN
  m.install(8'd5, KEY_128, key, 64'h1, jice_ref_inline::PolicyAll, 32'd0, 64'h7_0000_0009);
  check(m.tx_next_pn[5] == 65'h9, "32-bit context: initial PN low half");
  // Recovery: lowest acceptable PN 1_ffff_fff0 (next 1_ffff_fff8, window 8)
  m.install(8'd6, KEY_128, key, 64'h1, jice_ref_inline::PolicyAll, 32'd8, 64'h1, 1'b1, ssci, salt);
  m.set_rx_next_pn(8'd6, 65'h1_ffff_fff8);
  check(m.lowest_pn(8'd6) == 65'h1_ffff_fff0, "lowest acceptable PN = next - window");
  rec = m.rx_pn(8'd6, 32'hffff_fff0);
  check(rec == 64'h1_ffff_fff0, $sformatf("recovery at the lowest: %h", rec));
  rec = m.rx_pn(8'd6, 32'hffff_ffff);
  check(rec == 64'h1_ffff_ffff, $sformatf("recovery in the lowest's epoch: %h", rec));
  rec = m.rx_pn(8'd6, 32'hffff_ffef);
  check(rec == 64'h2_ffff_ffef, $sformatf("recovery one below the lowest: next epoch %h", rec));
  rec = m.rx_pn(8'd6, 32'h0000_0000);
  check(rec == 64'h2_0000_0000, $sformatf("recovery across 2^32 boundary: %h", rec));
  rec = m.rx_pn(8'd6, 32'h0000_0005);
  check(rec == 64'h2_0000_0005, $sformatf("recovery past the boundary: %h", rec));
  // Validate: frames under the recovered PNs; the replay state moves on 64 bits
  begin
    bit [63:0] pns[$];
    pns = '{64'h1_ffff_fff4, 64'h2_0000_0002, 64'h2_0000_0001, 64'h1_ffff_fffe};
    foreach (pns[k]) begin
      frm = make_frame(20, 33, '0);
      for (int i = 0; i < 4; i++) frm[16+i] = pns[k][31-8*i-:8];
      iv = xpn_iv(ssci, salt, pns[k]);
      g  = jice_ref_gcm::get(key, KEY_128);
      g.encrypt(iv, frm, empty, 16, c, icv);
      a = {frm, icv};
      f = m.frame(make_sb(8'd6, 1'b1, jice_ref_inline::ModeIntegrity, 20, 0, pns[k][31:0]), a,
                  egress);
      // 1_ffff_fffe comes after 2_0000_0002 moved the lowest to 1_ffff_fffb: still in the window
      check_flags(f, '0, $sformatf("XPN validate PN %h", pns[k]));
      check(m.last_pn == pns[k], $sformatf("XPN validate recovered %h", m.last_pn));
      check_bytes(egress, frm, $sformatf("XPN validate frame %h", pns[k]));
    end
    check(m.rx_next_pn[6] == 65'h2_0000_0003, "XPN receive next PN on 64 bits");
    check(m.lowest_pn(8'd6) == 65'h1_ffff_fffb, "XPN lowest acceptable PN = highest + 1 - window");
    // A frame one below the window: its low half recovers into the next epoch, the ICV fails
    frm = make_frame(20, 33, '0);
    for (int i = 0; i < 4; i++) frm[16+i] = 8'hff;
    frm[19] = 8'hfa;  // 1_ffff_fffa, lowest is 1_ffff_fffb
    iv = xpn_iv(ssci, salt, 64'h1_ffff_fffa);
    g.encrypt(iv, frm, empty, 16, c, icv);
    a = {frm, icv};
    f = m.frame(make_sb(8'd6, 1'b1, jice_ref_inline::ModeIntegrity, 20, 0, 32'hffff_fffa), a,
                egress);
    check_flags(f, flag(IcvFail), "XPN frame just below the window");
    check(m.last_pn == 64'h2_ffff_fffa, "XPN just below the window: next epoch recovered");
    check(m.rx_next_pn[6] == 65'h2_0000_0003, "XPN failed frame keeps the state");
  end
  // A recovery past 2^64 - 1 fails the replay check
  m.set_rx_next_pn(8'd6, 65'hffff_ffff_ffff_fff8);
  rec = m.rx_pn(8'd6, 32'h0000_0001);
  check(rec == 64'h0000_0000_0000_0001, "recovery past 2^64 - 1 wraps below the lowest");
  frm = make_frame(20, 33, '0);
  frm[15] = 8'd17;  // SL of the 53-byte frame validated as it is
  f   = m.frame(make_sb(8'd6, 1'b1, jice_ref_inline::ModeIntegrity, 20, 0, 32'h1), frm, egress);
  check(f[ReplayFail], "XPN recovery past 2^64 - 1: REPLAY_FAIL");
  // PN operations: the sets only raise, the lowest acceptable PN moves the recovery
  m.install(8'd7, KEY_128, key, 64'h1, jice_ref_inline::PolicyAll, 32'd4, 64'h5_0000_0010, 1'b1,
            ssci, salt);
  check(m.lowest_pn(8'd7) == 65'h5_0000_000c, "install: lowest acceptable PN = P - window");
  m.set_tx_pn_op(8'd7, 64'h5_0000_0008);
  check(m.tx_next_pn[7] == 65'h5_0000_0010, "KL_SET_TX_PN never lowers");
  m.set_tx_pn_op(8'd7, 64'h6_0000_0000);
  check(m.tx_next_pn[7] == 65'h6_0000_0000, "KL_SET_TX_PN raises");
  m.set_rx_pn_op(8'd7, 64'h0);
  check(m.lowest_pn(8'd7) == 65'h5_0000_000c, "KL_SET_RX_PN with 0 keeps the state");
  m.set_rx_pn_op(8'd7, 64'h7_ffff_fff0);
  check(m.lowest_pn(8'd7) == 65'h7_ffff_fff0, "KL_SET_RX_PN raises");
  rec = m.rx_pn(8'd7, 32'h3);
  check(rec == 64'h8_0000_0003, "recovery after KL_SET_RX_PN");
  // Zeroize clears the cipher suite, SSCI and salt
  m.zeroize(8'd6);
  check(!m.xpn[6] && m.ssci[6] == '0 && m.salt[6] == '0, "zeroize clears SSCI and salt");
endtask

// One case of the XPN vector file in both directions: protect from the case's PN; validate with
// the lowest acceptable PN at the start of the case's epoch (so every low half recovers into it);
// a forged case flags ICV_FAIL alone and keeps the state
function automatic void run_xpn_case(jice_ref_inline m, bit [7:0] ctx, string line,
                                     inout int unsigned n, inout int unsigned n_fail,
                                     inout int unsigned n_epoch);
  string e;
  string mo;
  string fs;
  bit pass;
  bit [1:0] mode;
  int unsigned ofs;
  int unsigned aad_len;
  bit [63:0] pn;
  bit [31:0] ssci;
  bit [95:0] salt;
  bit [64:0] base;
  jice_ref_bytes_t key;
  jice_ref_bytes_t frm;
  jice_ref_bytes_t prot;
  jice_ref_bytes_t ing;
  jice_ref_bytes_t egress;
  jice_ref_bytes_t sb;
  flags_t f;
  string name;
  name = jice_ref_vector::field(line, "name");
  e    = jice_ref_vector::field(line, "expect");
  pass = (e == "pass");
  mo   = jice_ref_vector::field(line, "mode");
  fs   = jice_ref_vector::field(line, "conf_offset");
  ofs  = fs.atoi();
  fs   = jice_ref_vector::field(line, "aad_len");
  aad_len = fs.atoi();
  key  = jice_ref_util::from_hex(jice_ref_vector::field(line, "key"));
  pn   = hex_bits(jice_ref_vector::field(line, "pn"));
  ssci = 32'(hex_bits(jice_ref_vector::field(line, "ssci")));
  sb   = jice_ref_util::from_hex(jice_ref_vector::field(line, "salt"));
  salt = '0;
  foreach (sb[i]) salt = {salt[87:0], sb[i]};
  frm  = jice_ref_util::from_hex(jice_ref_vector::field(line, "frame"));
  prot = jice_ref_util::from_hex(jice_ref_vector::field(line, "protected"));
  case (mo)
    "INL_INTEGRITY": mode = jice_ref_inline::ModeIntegrity;
    "INL_CONF": mode = jice_ref_inline::ModeConf;
    default: mode = jice_ref_inline::ModeConfOfs;
  endcase
  check(
    jice_ref_vector::field(line, "xpn"
    ) == "1" && sb.size() == 12 && (e == "pass" || e == "fail") && prot.size() == frm.size() + 16,
    $sformatf("XPN case %s parses", name));
  m.install(ctx, jice_ref_util::key_size_of_len(key.size()), jice_ref_util::key_field(key),
            hex_bits(jice_ref_vector::field(line, "sci")), jice_ref_inline::PolicyAll, 32'd0, pn,
            1'b1, ssci, salt);
  base = {1'b0, pn[63:32], 32'h0};
  if (base == '0) base = 65'd1;
  if (pass) begin
    ing = frm;
    for (int i = 16; i < 20; i++) ing[i] = 8'h00;
    f = m.frame(make_sb(ctx, 1'b0, mode, aad_len, ofs, $urandom()), ing, egress);
    check_flags(f, '0, {name, " protect"});
    check_bytes(egress, prot, {name, " protect"});
    m.set_rx_next_pn(ctx, base);
    f = m.frame(make_sb(ctx, 1'b1, mode, aad_len, ofs, pn[31:0]), prot, egress);
    check_flags(f, '0, {name, " validate"});
    check_bytes(egress, frm, {name, " validate"});
    check(m.rx_next_pn[ctx] == {1'b0, pn} + 65'd1, {name, " receive next PN"});
  end else begin
    m.set_rx_next_pn(ctx, base);
    f = m.frame(make_sb(ctx, 1'b1, mode, aad_len, ofs, pn[31:0]), prot, egress);
    check_flags(f, flag(IcvFail), {name, " forged"});
    check_bytes(egress, frm, {name, " forged: decrypted bytes"});
    check(m.rx_next_pn[ctx] == base, {name, " forged frame keeps the state"});
    n_fail++;
    if (name.len() > 13 && name.substr(0, 12) == "forged-epoch-") n_epoch++;
  end
  n++;
endfunction

task automatic t_xpn_vectors(string path);
  jice_ref_cfg cfg;
  jice_ref_inline m;
  int fd;
  string line;
  int unsigned n;
  int unsigned n_fail;
  int unsigned n_epoch;
  cfg = new();
  m = new(cfg);
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("XPN vector file %s opens", path));
  if (fd == 0) return;
  n = 0;
  n_fail = 0;
  n_epoch = 0;
  while ($fgets(
    line, fd
  ) > 0) begin
    if (line.len() < 2) continue;
    run_xpn_case(m, 8'(n % cfg.num_contexts), line, n, n_fail, n_epoch);
  end
  $fclose(fd);
  check(n >= 100 && n_fail >= 16 && n_epoch >= 4, $sformatf(
        "XPN vector file: %0d cases, %0d forged, %0d of the other epoch", n, n_fail, n_epoch));
  $display("macsec xpn: %0d cases (%0d forged) from %s", n, n_fail, path);
endtask
