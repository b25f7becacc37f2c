// AES-CMAC part of the model self-test (included into tb_jice_ref_selftest):
// * NIST SP 800-38B, appendix D.1 to D.3: the subkeys of the AES-128 example and the MACs of the
//   examples for AES-128, -192 and -256 (messages of 0, 16, 40 and 64 bytes), typed in;
// * truncation (the leading bytes) and verification with every MAC length, a flipped bit and
//   the lengths 0 and 17 refused;
// * every case of the CMAC vector file (the cryptography package's CMAC, dv/vectors/gen_cmac.py);
// * the job model's CMAC descriptor: generate and verify, compact and gather forms, every status
//   and every CMAC detail code, the usage policy's CMAC use, and a GCM job refused on a key that
//   serves CMAC only.

// The message of the SP 800-38B examples (the first n bytes of its 64)
function automatic jice_ref_bytes_t sp800_38b_msg(int unsigned n);
  jice_ref_bytes_t m;
  jice_ref_bytes_t s;
  m = hx(
    {
      "6bc1bee22e409f96e93d7e117393172aae2d8a571e03ac9c9eb76fac45af8e51",
      "30c81c46a35ce411e5fbc1191a0a52eff69f2445df4f9b17ad2b417be66c3710"
    }
  );
  for (int unsigned i = 0; i < n; i++) s.push_back(m[i]);
  return s;
endfunction

task automatic t_cmac_spec();
  jice_ref_cmac c;
  jice_ref_bytes_t m;
  jice_ref_bytes_t t;
  string keys[3];
  string macs[3][4];
  int unsigned lens[4];
  jice_ref_bytes_t kb;
  keys = '{
      "2b7e151628aed2a6abf7158809cf4f3c",
      "8e73b0f7da0e6452c810f32b809079e562f8ead2522c6b7b",
      "603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4"
  };
  macs = '{
      '{
          "bb1d6929e95937287fa37d129b756746",
          "070a16b46b4d4144f79bdd9dd04a287c",
          "dfa66747de9ae63030ca32611497c827",
          "51f0bebf7e3b9d92fc49741779363cfe"
      },
      '{
          "d17ddf46adaacde531cac483de7a9367",
          "9e99a7bf31e710900662f65e617c5184",
          "8a1de5be2eb31aad089a82e6ee908b0e",
          "a1d5df0eed790f794d77589659f39a11"
      },
      '{
          "028962f61b7bf89efc6b551f4667d983",
          "28a7023f452e8f82bd4bf28d8c37c35c",
          "aaf3d8f1de5640c232f5b169b9c911e6",
          "e1992190549f6ed5696a2c056c315410"
      }
  };
  lens = '{0, 16, 40, 64};
  // Subkeys of the AES-128 example (D.1)
  kb = hx(keys[0]);
  c  = new(jice_ref_util::key_field(kb), KEY_128);
  check(c.l == 128'h7df76b0c1ab899b33e42f047b91b546f, "SP 800-38B D.1 L");
  check(c.k1 == 128'hfbeed618357133667c85e08f7236a8de, "SP 800-38B D.1 K1");
  check(c.k2 == 128'hf7ddac306ae266ccf90bc11ee46d513b, "SP 800-38B D.1 K2");
  // L is the GCM hash subkey H of the same key
  check(c.l == jice_ref_gcm::get(jice_ref_util::key_field(kb), KEY_128).h, "L = H");
  foreach (keys[k]) begin
    kb = hx(keys[k]);
    c  = jice_ref_cmac::get(jice_ref_util::key_field(kb),
                            jice_ref_util::key_size_of_len(kb.size()));
    foreach (lens[i]) begin
      m = sp800_38b_msg(lens[i]);
      t = c.gen_mac(m, 16);
      check_bytes(t, hx(macs[k][i]), $sformatf("SP 800-38B D.%0d Mlen %0d", k + 1, 8 * lens[i]));
    end
  end
  // Truncation and verification with every MAC length
  kb = hx(keys[2]);
  c  = jice_ref_cmac::get(jice_ref_util::key_field(kb), KEY_256);
  m  = sp800_38b_msg(40);
  for (int unsigned n = 1; n <= 16; n++) begin
    jice_ref_bytes_t full;
    full = hx(macs[2][2]);
    t = c.gen_mac(m, n);
    check(t.size() == n && t[n-1] == full[n-1], $sformatf("MAC truncated to %0d bytes", n));
    check(c.check_mac(m, t), $sformatf("verify a %0d-byte MAC", n));
    begin
      int unsigned pos;
      pos = $urandom_range(n - 1);
      t[pos] ^= 8'(1 << $urandom_range(7));
    end
    check(!c.check_mac(m, t), $sformatf("verify a forged %0d-byte MAC", n));
  end
  t.delete();
  check(!c.check_mac(m, t), "verify an empty MAC");
  t = hx({macs[2][2], "00"});
  check(!c.check_mac(m, t), "verify a 17-byte MAC");
  // Doubling with and without the carry
  check(jice_ref_cmac::dbl({1'b1, 127'h0}) == 128'h87, "doubling with carry: R128");
  check(jice_ref_cmac::dbl(128'h1) == 128'h2, "doubling without carry");
endtask

// Every case of the CMAC vector file against the model
task automatic t_cmac_vectors(string path);
  jice_ref_vector vecs[$];
  int bad;
  int unsigned n_fail;
  int unsigned n_len[17];
  int unsigned n_key[3];
  int unsigned max_len;
  jice_ref_cmac c;
  jice_ref_bytes_t t;
  bit ok;
  jice_ref_vector::load(path, vecs, bad);
  check(bad == 0, $sformatf("CMAC vector file %s: %0d lines do not parse", path, bad));
  n_fail = 0;
  max_len = 0;
  foreach (n_len[i]) n_len[i] = 0;
  foreach (n_key[i]) n_key[i] = 0;
  foreach (vecs[i]) begin
    check(vecs[i].mac.size() >= 1 && vecs[i].mac.size() <= 16, {vecs[i].name, " MAC length"});
    c = jice_ref_cmac::get(vecs[i].key_field(), vecs[i].key_size());
    ok = c.check_mac(vecs[i].message, vecs[i].mac);
    check(ok == vecs[i].expect_pass, {vecs[i].name, " verify"});
    if (vecs[i].expect_pass) begin
      t = c.gen_mac(vecs[i].message, vecs[i].mac.size());
      check_bytes(t, vecs[i].mac, {vecs[i].name, " MAC"});
    end else begin
      n_fail++;
    end
    begin
      int unsigned ml;
      int unsigned ks;
      ml = vecs[i].mac.size();
      ks = int'(vecs[i].key_size());
      if (ml <= 16) n_len[ml] += 1;
      n_key[ks] += 1;
    end
    if (vecs[i].message.size() > max_len) max_len = vecs[i].message.size();
  end
  check(vecs.size() >= 200 && n_fail >= 20, $sformatf(
        "CMAC vector file: %0d cases, %0d forged", vecs.size(), n_fail));
  for (int unsigned n = 1; n <= 16; n++) check(n_len[n] > 0, $sformatf("CMAC MAC length %0d", n));
  foreach (n_key[i]) check(n_key[i] > 0, $sformatf("CMAC key size code %0d", i));
  check(max_len == 65535, "CMAC vectors: the longest message");
  $display("cmac vectors: %0d cases (%0d forged, longest %0d bytes) from %s", vecs.size(), n_fail,
           max_len, path);
endtask

// A fresh memory with the message in place and a compact CMAC descriptor
function automatic jice_ref_desc cmac_desc(jice_ref_mem mem, jice_ref_bytes_t msg, bit dir,
                                           int unsigned mac_len);
  jice_ref_desc d;
  d = new();
  d.ctx      = 8'd3;
  d.cmac     = 1'b1;
  d.dir      = dir;
  d.tag_len  = 5'(mac_len);
  d.iv_len   = '0;
  d.aad_len  = '0;
  d.text_len = 16'(msg.size());
  d.cookie   = 32'hcafe_0001;
  d.text_ptr = TextA;
  d.tag_ptr  = TagA;
  mem.write_bytes(TextA, msg);
  return d;
endfunction

task automatic t_cmac_engine();
  jice_ref_cfg cfg;
  jice_ref_mem mem;
  jice_ref_ctx_table ctxs;
  jice_ref_engine eng;
  jice_ref_desc d;
  jice_ref_result r;
  jice_ref_cmac c;
  jice_ref_bytes_t msg;
  jice_ref_bytes_t t;
  jice_ref_bytes_t b;
  bit [255:0] key;
  longint unsigned pa[$];
  int unsigned pl[$];
  jice_ref_spec::policy_t p;

  cfg = new();
  cfg.num_contexts = 16;
  cfg.key_sizes = 3'b101;
  mem  = new();
  ctxs = new(cfg);
  eng  = new(cfg, mem, ctxs);
  key  = rand_key();
  check(ctxs.request(
        2'(KL_INSTALL), 8'd3, 2'(KEY_256), key, jice_ref_spec::PolicyAll, jice_ref_spec::UseBoth
        ) == KLR_OK, "CMAC install");
  c = jice_ref_cmac::get(key, KEY_256);

  // Generate, compact, every message length class
  foreach (pl[i]) pl.delete();
  for (int unsigned n = 0; n <= 48; n += (n < 20) ? 1 : 7) begin
    msg = rand_bytes(n);
    mem = new();
    eng.mem = mem;
    d = cmac_desc(mem, msg, 1'b0, 1 + n % 16);
    r = run(eng, d);
    expect_status(r, ST_OK, MAL_NONE, $sformatf("CMAC generate %0d bytes", n));
    t = c.gen_mac(msg, 1 + n % 16);
    check_bytes(r.tag_bytes, t, $sformatf("CMAC generate %0d bytes: MAC", n));
    check(r.tag_write && r.tag_addr == TagA && r.out_addr.size() == 0,
          "CMAC generate writes the MAC only");
    check(r.cookie == 32'hcafe_0001, "CMAC cookie");
  end
  // Verify: match and mismatch
  msg = rand_bytes(33);
  d = cmac_desc(mem, msg, 1'b1, 4);
  t = c.gen_mac(msg, 4);
  mem.write_bytes(TagA, t);
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "CMAC verify");
  check(!r.tag_write, "CMAC verify writes no MAC");
  t[2] ^= 8'h10;
  mem.write_bytes(TagA, t);
  r = run(eng, d);
  expect_status(r, ST_AUTH_FAIL, MAL_NONE, "CMAC verify mismatch");
  check(!r.tag_write, "CMAC verify mismatch writes no MAC");
  // Gather form: the message from three segments
  msg = rand_bytes(70);
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.gather = 1'b1;
  split(mem, ListA, TextA, 70, 3, 1'b1, pa, pl);
  d.text_ptr = ListA;
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "CMAC gather");
  t = c.gen_mac(msg, 16);
  check_bytes(r.tag_bytes, t, "CMAC gather MAC");
  // Malformed: each detail alone, then the order of two
  msg = rand_bytes(20);
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.aad_len = 16'd1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CMAC_AAD, "CMAC with AAD_LEN");
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.iv_len = 7'd12;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CMAC_IV, "CMAC with IV_LEN");
  d = cmac_desc(mem, msg, 1'b0, 0);
  expect_status(run(eng, d), ST_MALFORMED, MAL_MAC_LEN, "CMAC MAC length 0");
  d = cmac_desc(mem, msg, 1'b0, 17);
  expect_status(run(eng, d), ST_MALFORMED, MAL_MAC_LEN, "CMAC MAC length 17");
  d = cmac_desc(mem, msg, 1'b1, 31);
  expect_status(run(eng, d), ST_MALFORMED, MAL_MAC_LEN, "CMAC MAC length 31");
  for (int unsigned n = 1; n <= 16; n++) begin
    d = cmac_desc(mem, msg, 1'b0, n);
    expect_status(run(eng, d), ST_OK, MAL_NONE, $sformatf("CMAC MAC length %0d", n));
  end
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.gmac = 1'b1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CMAC_GMAC, "CMAC with GMAC");
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.w0_rsv = 64'h1 << 13;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "CMAC reserved bit 13");
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.ctx = 8'd16;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CTX, "CMAC context number");
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.tag_ptr = 64'h1 << cfg.addr_width;
  expect_status(run(eng, d), ST_MALFORMED, MAL_ADDR, "CMAC MAC pointer");
  d = cmac_desc(mem, msg, 1'b0, 8);
  d.gather = 1'b1;
  d.text_ptr = ListA + 8;
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "CMAC message list alignment");
  d = cmac_desc(mem, msg, 1'b0, 0);
  d.aad_len = 16'd4;
  d.iv_len = 7'd4;
  d.gmac = 1'b1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CMAC_AAD, "CMAC detail order: AAD first");
  d.aad_len = 0;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CMAC_IV, "CMAC detail order: IV second");
  d.iv_len = 0;
  expect_status(run(eng, d), ST_MALFORMED, MAL_MAC_LEN, "CMAC detail order: MAC length third");
  // An empty message never reads the text pointer
  msg.delete();
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.text_ptr = 64'h1 << cfg.addr_width;
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "CMAC empty message, text pointer unused");
  t = c.gen_mac(msg, 16);
  check_bytes(r.tag_bytes, t, "CMAC empty message MAC");
  // Bus errors: message, expected MAC, MAC write
  msg = rand_bytes(40);
  d = cmac_desc(mem, msg, 1'b0, 16);
  mem.add_rd_err(TextA + 39, 1);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "CMAC message read error");
  mem = new();
  eng.mem = mem;
  d = cmac_desc(mem, msg, 1'b1, 16);
  mem.add_rd_err(TagA, 1);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "CMAC expected MAC read error");
  mem = new();
  eng.mem = mem;
  d = cmac_desc(mem, msg, 1'b0, 16);
  mem.add_wr_err(TagA + 15, 1);
  r = run(eng, d);
  expect_status(r, ST_WR_ERR, MAL_NONE, "CMAC MAC write error");
  mem = new();
  eng.mem = mem;
  // Key and policy
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.ctx = 8'd5;
  expect_status(run(eng, d), ST_NO_KEY, MAL_NONE, "CMAC without a key");
  ctxs.ctx_err[3] = 1'b1;
  d = cmac_desc(mem, msg, 1'b0, 16);
  expect_status(run(eng, d), ST_CTX_ERR, MAL_NONE, "CMAC context error");
  ctxs.ctx_err[3] = 1'b0;
  check(ctxs.request(2'(KL_INSTALL), 8'd6, 2'(KEY_128), key) == KLR_OK, "GCM-only install");
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.ctx = 8'd6;
  expect_status(run(eng, d), ST_POLICY, MAL_NONE, "CMAC on a GCM-only key");
  check(ctxs.request(
        2'(KL_INSTALL), 8'd7, 2'(KEY_128), key, jice_ref_spec::PolicyAll, jice_ref_spec::UseCmacOnly
        ) == KLR_OK, "CMAC-only install");
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.ctx = 8'd7;
  expect_status(run(eng, d), ST_OK, MAL_NONE, "CMAC on a CMAC-only key");
  b = rand_bytes(12);
  d = base_desc(mem, b, rand_bytes(5), rand_bytes(9));
  d.ctx = 8'd7;
  expect_status(run(eng, d), ST_POLICY, MAL_NONE, "GCM on a CMAC-only key");
  p = jice_ref_spec::PolicyAll;
  p.allow_decrypt = 1'b0;
  check(ctxs.request(2'(KL_INSTALL), 8'd8, 2'(KEY_128), key, p, jice_ref_spec::UseBoth) == KLR_OK,
        "install without decryption");
  d = cmac_desc(mem, msg, 1'b1, 16);
  d.ctx = 8'd8;
  expect_status(run(eng, d), ST_POLICY, MAL_NONE, "CMAC verify without decryption");
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.ctx = 8'd8;
  expect_status(run(eng, d), ST_OK, MAL_NONE, "CMAC generate without decryption");
  p = jice_ref_spec::PolicyAll;
  p.queues = 8'hdf;  // not queue 5
  check(ctxs.request(2'(KL_INSTALL), 8'd9, 2'(KEY_128), key, p, jice_ref_spec::UseBoth) == KLR_OK,
        "install without queue 5");
  d = cmac_desc(mem, msg, 1'b0, 16);
  d.ctx = 8'd9;
  expect_status(run(eng, d), ST_POLICY, MAL_NONE, "CMAC from a queue the policy denies");
  check(ctxs.request(2'(KL_ZERO_ONE), 8'd3, 2'(KEY_128), key) == KLR_OK, "zeroize");
  check(ctxs.mode_use[3] == jice_ref_spec::UseGcmOnly, "zeroize clears the CMAC use");
endtask
