// top_vectors: every case of a JSON Lines vector file (default dv/tests/cases/vectors.jsonl,
// +vectors=PATH to choose another) as look-aside jobs. Each case installs its key, encrypts the
// plaintext (checked against the model; for a "pass" case also against the file's ciphertext
// and tag), then decrypts the ciphertext with the
// file's tag: "pass" must give the plaintext and ST_OK, "fail" ST_AUTH_FAIL. A case outside the
// specification's limits (IV of 0 or more than 64 bytes) must end with ST_MALFORMED in both
// directions, whatever its expect. One line per case, then "N passed, N failed".
class jice_test_vectors extends jice_test_base;

  function new(jice_env env);
    super.new("top_vectors", env);
    max_cycles = 2_000_000;
  endfunction

  function jice_job vec_job(jice_ref_vector v, bit [7:0] ctx, bit dir);
    jice_job j;
    j         = new(v.name);
    j.q       = 0;
    j.ctx     = ctx;
    j.dir     = dir;
    j.iv      = v.iv;
    j.aad     = v.aad;
    j.text    = dir ? v.ciphertext : v.plaintext;
    j.tag_in  = v.tag;
    j.tag_len = v.tag.size();
    return j;
  endfunction

  // Bytes of the output segments of a finished job
  function jice_ref_bytes_t output_of(jice_job j);
    jice_ref_bytes_t b;
    foreach (j.out_bufs[s]) b = {b, env.mem.read_bytes(j.out_bufs[s].addr, j.out_bufs[s].len)};
    return b;
  endfunction

  virtual task body();
    string          path;
    jice_ref_vector vecs[$];
    int             bad;
    int unsigned    passed;
    int unsigned    failed;
    jice_env_report::max_errors = 100000;  // every case runs and reports
    path = "dv/tests/cases/vectors.jsonl";
    void'($value$plusargs("vectors=%s", path));
    jice_ref_vector::load(path, vecs, bad);
    if (bad < 0 || vecs.size() == 0) begin
      jice_env_report::error($sformatf("cannot read vectors from %s", path));
      return;
    end
    if (bad > 0) jice_env_report::error($sformatf("%0d lines of %s do not parse", bad, path));
    jice_env_report::info($sformatf("%0d vectors from %s", vecs.size(), path));
    bring_up(1, 4);
    env.slv.set_random(20, 85);
    passed = 0;
    failed = 0;
    foreach (vecs[i]) begin
      jice_ref_vector  v;
      jice_job         e;
      jice_job         d;
      bit [7:0]        ctx;
      bit              legal;
      int unsigned     errs;
      string           why;
      jice_ref_bytes_t got;
      v     = vecs[i];
      ctx   = 8'(i % 32);
      legal = v.iv.size() >= IvMinBytes && v.iv.size() <= IvMaxBytes;
      errs  = jice_env_report::errors;
      why   = "";
      env.install(ctx, v.key_size(), v.key_field());
      // encryption
      e = vec_job(v, ctx, 1'b0);
      if (legal) e.expect_status(ST_OK);
      else e.expect_status(ST_MALFORMED, MAL_IV_LEN);
      run_one(e);
      if (legal && v.expect_pass) begin
        got = output_of(e);
        if (!jice_ref_util::bytes_equal(got, v.ciphertext)) why = {why, " ciphertext"};
        got = env.mem.read_bytes(e.tag_addr, v.tag.size());
        if (!jice_ref_util::bytes_equal(got, v.tag)) why = {why, " tag"};
      end
      // decryption with the file's tag
      d = vec_job(v, ctx, 1'b1);
      if (!legal) d.expect_status(ST_MALFORMED, MAL_IV_LEN);
      else if (v.expect_pass) d.expect_status(ST_OK);
      else d.expect_status(ST_AUTH_FAIL);
      run_one(d);
      if (legal && v.expect_pass) begin
        got = output_of(d);
        if (!jice_ref_util::bytes_equal(got, v.plaintext)) why = {why, " plaintext"};
      end
      if (jice_env_report::errors != errs) why = {why, " (scoreboard)"};
      if (why == "") begin
        string kind;
        kind = !legal ? "malformed" : (v.expect_pass ? "pass" : "fail");
        passed++;
        $display("VECTOR %s: PASS (iv %0d, aad %0d, text %0d, tag %0d, %s)", v.name, v.iv.size(),
                 v.aad.size(), v.plaintext.size(), v.tag.size(), kind);
      end else begin
        failed++;
        $display("VECTOR %s: FAIL:%s", v.name, why);
        if (jice_env_report::errors == errs) jice_env_report::errors++;
      end
    end
    env.sw.check_irq();
    $display("%0d passed, %0d failed", passed, failed);
  endtask

endclass : jice_test_vectors
