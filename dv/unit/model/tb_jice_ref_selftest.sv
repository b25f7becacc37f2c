// Self-test of the reference model jice_ref_pkg: FIPS 197 appendix A and C (key expansion and
// cipher for the three key sizes), the GCM specification's test cases (McGrew and Viega, "The
// Galois/Counter Mode of Operation (GCM)", appendix B: cases 1 to 6 for AES-128, 7 and 8 for
// AES-192, 13 to 16 for AES-256), the table GHASH against the bit-serial product, the q-lane
// GHASH with tail powers against the sequential GHASH, every case of the vector file, and the
// job model (descriptor forms, every status and ST_MALFORMED detail), then AES-CMAC: the NIST
// SP 800-38B examples, every case of the CMAC vector file and the job model's CMAC descriptor.
// +perf_jobs=N runs N random jobs of up to 9 KiB of AAD and text through the job model (to time
// the model).
// Plusargs: +seed=N, +vectors=<path>, +cmac_vectors=<path>, +perf_jobs=N.
module tb_jice_ref_selftest;

  import jice_env_spec_pkg::*;  // the specification's constants (jice_ref_spec), never the RTL's
  import jice_ref_pkg::*;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("MISMATCH: %s", what);
    end
  endfunction

  function automatic jice_ref_bytes_t hx(string s);
    return jice_ref_util::from_hex(s);
  endfunction

  function automatic void check_bytes(jice_ref_bytes_t got, jice_ref_bytes_t exp, string what);
    check(jice_ref_util::bytes_equal(got, exp), $sformatf(
          "%s: got %s expected %s", what, jice_ref_util::to_hex(got), jice_ref_util::to_hex(exp)));
  endfunction

  function automatic jice_ref_bytes_t rand_bytes(int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'($urandom()));
    return b;
  endfunction

  function automatic bit [255:0] rand_key();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // FIPS 197 appendix C (cipher) and appendix A (last word of the key expansion)
  task automatic t_fips197();
    jice_ref_aes a;
    bit [127:0] pt;
    pt = 128'h00112233445566778899aabbccddeeff;
    a = new({128'h000102030405060708090a0b0c0d0e0f, 128'h0}, KEY_128);
    check(a.encrypt(pt) == 128'h69c4e0d86a7b0430d8cdb78070b4c55a, "FIPS 197 C.1");
    a = new({192'h000102030405060708090a0b0c0d0e0f1011121314151617, 64'h0}, KEY_192);
    check(a.encrypt(pt) == 128'hdda97ca4864cdfe06eaf70a0ec0d7191, "FIPS 197 C.2");
    a = new(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f, KEY_256);
    check(a.encrypt(pt) == 128'h8ea2b7ca516745bfeafc49904b496089, "FIPS 197 C.3");
    a = new({128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h0}, KEY_128);
    check(a.w[43] == 32'hb6630ca6, "FIPS 197 A.1 w[43]");
    check(a.encrypt(128'h3243f6a8885a308d313198a2e0370734) == 128'h3925841d02dc09fbdc118597196a0b32,
          "FIPS 197 B");
    a = new({192'h8e73b0f7da0e6452c810f32b809079e562f8ead2522c6b7b, 64'h0}, KEY_192);
    check(a.w[51] == 32'h01002202, "FIPS 197 A.2 w[51]");
    a = new(256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4, KEY_256);
    check(a.w[59] == 32'h706c631e, "FIPS 197 A.3 w[59]");
    // bits below the key size are ignored
    a = new({128'h000102030405060708090a0b0c0d0e0f, 128'hffff}, KEY_128);
    check(jice_ref_gcm::get({128'h000102030405060708090a0b0c0d0e0f, 128'h1234}, KEY_128
          ).aes.encrypt(pt) == 128'h69c4e0d86a7b0430d8cdb78070b4c55a, "AES-128 unused key bits");
  endtask

  // Table GHASH against the bit-serial product; q-lane GHASH against the sequential one
  task automatic t_gf();
    bit [127:0] h;
    bit [127:0] x;
    bit [127:0] y;
    jice_ref_ghash gh;
    jice_ref_hpow hp;
    jice_ref_blocks_t blks;
    for (int k = 0; k < 200; k++) begin
      h  = {$urandom(), $urandom(), $urandom(), $urandom()};
      x  = {$urandom(), $urandom(), $urandom(), $urandom()};
      gh = new(h);
      y  = jice_ref_gf128::mul(x, h);
      check(gh.mul_h(x) == y, $sformatf("table product x %h h %h", x, h));
      check(jice_ref_gf128::mul(h, x) == y, "product commutes");
    end
    // x^0 is the unit, x^1 * x^127 = x^128 = x^7 + x^2 + x + 1
    check(jice_ref_gf128::mul({1'b1, 127'h0}, h) == h, "unit element");
    check(jice_ref_gf128::mul({2'b01, 126'h0}, 128'h1) == {8'he1, 120'h0}, "reduction");
    for (int unsigned q = 1; q <= 8; q++) begin
      h  = {$urandom(), $urandom(), $urandom(), $urandom()};
      gh = new(h);
      hp = new(h, q);
      for (int unsigned i = 0; i < q; i++) begin
        check(hp.pw[i] == jice_ref_gf128::pow(h, i + 1), $sformatf("H^%0d", i + 1));
      end
      for (int unsigned n = 1; n <= 3 * q + 2; n++) begin
        blks.delete();
        for (int unsigned i = 0; i < n; i++) begin
          blks.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
        end
        check(hp.hash_lanes(blks) == gh.hash_blocks(blks), $sformatf(
              "q-lane GHASH q %0d n %0d", q, n));
      end
    end
  endtask

  // One GCM case: encryption gives c and t, decryption accepts t and gives p back
  task automatic gcm_case(string name, string key, string iv, string a, string p, string c,
                          string t);
    jice_ref_bytes_t kb;
    jice_ref_bytes_t ivb;
    jice_ref_bytes_t ab;
    jice_ref_bytes_t pb;
    jice_ref_bytes_t cb;
    jice_ref_bytes_t tb;
    jice_ref_bytes_t p2;
    jice_ref_gcm g;
    kb  = hx(key);
    ivb = hx(iv);
    ab  = hx(a);
    pb  = hx(p);
    g   = jice_ref_gcm::get(jice_ref_util::key_field(kb),
                            jice_ref_util::key_size_of_len(kb.size()));
    g.encrypt(ivb, ab, pb, 16, cb, tb);
    check_bytes(cb, hx(c), {name, " ciphertext"});
    check_bytes(tb, hx(t), {name, " tag"});
    tb = hx(t);
    check(g.decrypt(ivb, ab, cb, tb, p2), {name, " decrypt tag"});
    check_bytes(p2, pb, {name, " decrypt text"});
  endtask

  task automatic t_gcm_spec();
    string k3;
    string p3;
    string p4;
    string a4;
    string iv6;
    jice_ref_gcm g;
    k3 = "feffe9928665731c6d6a8f9467308308";
    p4 = {"d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72",
          "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b39"};
    p3 = {p4, "1aafd255"};
    a4 = "feedfacedeadbeeffeedfacedeadbeefabaddad2";
    iv6 = {"9313225df88406e555909c5aff5269aa6a7a9538534f7da1e4c303d2a318a728",
           "c3c0c95156809539fcf0e2429a6b525416aedbf5a0de6a57a637b39b"};
    g = jice_ref_gcm::get('0, KEY_128);
    check(g.h == 128'h66e94bd4ef8a2c3b884cfa59ca342b2e, "spec case 1 H");
    gcm_case("spec case 1", "00000000000000000000000000000000", "000000000000000000000000", "", "",
             "", "58e2fccefa7e3061367f1d57a4e7455a");
    gcm_case("spec case 2", "00000000000000000000000000000000", "000000000000000000000000", "",
             "00000000000000000000000000000000", "0388dace60b6a392f328c2b971b2fe78",
             "ab6e47d42cec13bdf53a67b21257bddf");
    gcm_case("spec case 3", k3, "cafebabefacedbaddecaf888", "", p3, {
             "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e",
             "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091473f5985"
             }, "4d5c2af327cd64a62cf35abd2ba6fab4");
    gcm_case("spec case 4", k3, "cafebabefacedbaddecaf888", a4, p4, {
             "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e",
             "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091"
             }, "5bc94fbc3221a5db94fae95ae7121a47");
    gcm_case("spec case 5", k3, "cafebabefacedbad", a4, p4, {
             "61353b4c2806934a777ff51fa22a4755699b2a714fcdc6f83766e5f97b6c7423",
             "73806900e49f24b22b097544d4896b424989b5e1ebac0f07c23f4598"
             }, "3612d2e79e3b0785561be14aaca2fccb");
    gcm_case("spec case 6", k3, iv6, a4, p4, {
             "8ce24998625615b603a033aca13fb894be9112a5c3a211a8ba262a3cca7e2ca7",
             "01e4a9a4fba43c90ccdcb281d48c7c6fd62875d2aca417034c34aee5"
             }, "619cc5aefffe0bfa462af43c1699d050");
    gcm_case("spec case 7", "000000000000000000000000000000000000000000000000",
             "000000000000000000000000", "", "", "", "cd33b28ac773f74ba00ed1f312572435");
    gcm_case("spec case 8", "000000000000000000000000000000000000000000000000",
             "000000000000000000000000", "", "00000000000000000000000000000000",
             "98e7247c07f0fe411c267e4384b0f600", "2ff58d80033927ab8ef4d4587514f0fb");
    gcm_case("spec case 13", {"00000000000000000000000000000000", "00000000000000000000000000000000"
             }, "000000000000000000000000", "", "", "", "530f8afbc74536b9a963b4f1c4cb738b");
    gcm_case("spec case 14", {"00000000000000000000000000000000", "00000000000000000000000000000000"
             }, "000000000000000000000000", "", "00000000000000000000000000000000",
             "cea7403d4d606b6e074ec5d3baf39d18", "d0d1c8a799996bf0265b98b5d48ab919");
    gcm_case("spec case 15", {k3, k3}, "cafebabefacedbaddecaf888", "", p3, {
             "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa",
             "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad"
             }, "b094dac5d93471bdec1a502270e3cc6c");
    gcm_case("spec case 16", {k3, k3}, "cafebabefacedbaddecaf888", a4, p4, {
             "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa",
             "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662"
             }, "76fc6ece0f4e1768cddf8853bb2d551b");
  endtask

  // Every case of the vector file against the model
  task automatic t_vectors(string path);
    jice_ref_vector vecs[$];
    int bad;
    int unsigned n_fail;
    jice_ref_gcm g;
    jice_ref_bytes_t c;
    jice_ref_bytes_t t;
    jice_ref_bytes_t p;
    bit ok;
    jice_ref_vector::load(path, vecs, bad);
    check(bad == 0, $sformatf("vector file %s: %0d lines do not parse", path, bad));
    check(vecs.size() >= 100, $sformatf("vector file %s: %0d cases", path, vecs.size()));
    n_fail = 0;
    foreach (vecs[i]) begin
      g = jice_ref_gcm::get(vecs[i].key_field(), vecs[i].key_size());
      g.encrypt(vecs[i].iv, vecs[i].aad, vecs[i].plaintext, vecs[i].tag.size(), c, t);
      check_bytes(c, vecs[i].ciphertext, {vecs[i].name, " ciphertext"});
      if (vecs[i].expect_pass) check_bytes(t, vecs[i].tag, {vecs[i].name, " tag"});
      else n_fail++;
      ok = g.decrypt(vecs[i].iv, vecs[i].aad, vecs[i].ciphertext, vecs[i].tag, p);
      check(ok == vecs[i].expect_pass, {vecs[i].name, " tag check"});
      check_bytes(p, vecs[i].plaintext, {vecs[i].name, " plaintext"});
    end
    check(n_fail > 0, "vector file has fail cases");
    $display("vectors: %0d cases (%0d fail cases) from %s", vecs.size(), n_fail, path);
  endtask

  `include "tb_jice_ref_selftest_engine.svh"
  `include "tb_jice_ref_selftest_cmac.svh"

  initial begin
    int unsigned seed;
    string vec_path;
    string cmac_path;
    int unsigned perf_jobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vec_path)) vec_path = "dv/tests/cases/vectors.jsonl";
    if (!$value$plusargs("cmac_vectors=%s", cmac_path)) cmac_path = "dv/tests/cases/cmac.jsonl";
    if (!$value$plusargs("perf_jobs=%d", perf_jobs)) perf_jobs = 0;
    void'($urandom(seed));
    t_fips197();
    t_gf();
    t_gcm_spec();
    t_vectors(vec_path);
    t_engine();
    t_cmac_spec();
    t_cmac_vectors(cmac_path);
    t_cmac_engine();
    t_perf(perf_jobs);
    $display("model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule : tb_jice_ref_selftest
