// top_cmac_vectors: every case of the AES-CMAC vector file (default dv/tests/cases/cmac.jsonl,
// +cmac_vectors=PATH for another; the Python cryptography package's CMAC) as look-aside CMAC
// jobs on a context installed CMAC only. Each case generates the MAC of its message (checked
// against the model and, for a "pass" case, against the file's MAC) and verifies the file's MAC:
// "pass" must end with ST_OK, "fail" (forged) with ST_AUTH_FAIL. Cases of a key size the
// configuration does not build are skipped, each with a SKIP line, as are cases whose message is
// longer than +cmac_max_message=N bytes when that is given (top_cmac_vectors at zonal-gateway
// leaves the 65,535-byte cases to top_cmac_vectors_bc: one such case chains 4,097 blocks twice,
// most of the run's cycles on the larger model). The cases run in batches of up to eight, case i
// on context i mod 8 (a batch closes before a context would repeat): the batch's contexts are
// installed while the engine is idle, then the generate and the verify job of every case of the
// batch are posted on queue i mod 2 and the batch is waited for once, so that the messages chain
// side by side. Compact and gather forms alternate, and the generate jobs take aligned and
// unaligned buffers in turn. A case fails on a wrong MAC, and every case of a batch fails when
// the scoreboard or the driver reported an error while the batch ran (the error lines name the
// job). Then directed jobs:
// every CMAC detail code of ST_MALFORMED alone and in the specification's order, the policy
// modes (CMAC on a GCM-only key, GCM on a CMAC-only key, a key with neither), the direction bits
// of the policy for generate and verify, the empty message with an unusable message pointer (it
// is not read), and a GCM job between CMAC jobs on one queue. One line per case, then
// "N passed, N failed".
class jice_test_cmac_vectors extends jice_test_cmac_base;

  function new(jice_env env);
    super.new("top_cmac_vectors", env);
    max_cycles = 20_000_000;
  endfunction

  virtual task body();
    string          path;
    jice_ref_vector vecs[$];
    int             bad;
    int unsigned    passed;
    int unsigned    failed;
    int unsigned    skipped;
    int unsigned    timeout;  // the environment's watchdog, restored after the vectors
    int unsigned    max_message;  // longest message run (bytes): +cmac_max_message, else all
    int unsigned    batch[$];  // indices of the cases of the batch being collected
    bit             ctx_used;  // the next case's context is taken in the batch
    jice_env_report::max_errors = 100000;  // every case runs and reports
    path = "dv/tests/cases/cmac.jsonl";
    void'($value$plusargs("cmac_vectors=%s", path));
    max_message = 32'hFFFF_FFFF;
    void'($value$plusargs("cmac_max_message=%d", max_message));
    jice_ref_vector::load(path, vecs, bad);
    if (bad < 0 || vecs.size() == 0) begin
      jice_env_report::error($sformatf("cannot read CMAC vectors from %s", path));
      return;
    end
    if (bad > 0) jice_env_report::error($sformatf("%0d lines of %s do not parse", bad, path));
    jice_env_report::info($sformatf("%0d CMAC vectors from %s", vecs.size(), path));
    bring_up(2, 4);
    env.slv.set_random(20, 85);
    passed  = 0;
    failed  = 0;
    skipped = 0;
    timeout = env.sw.wait_timeout;
    foreach (vecs[i]) begin
      jice_ref_vector v;
      v = vecs[i];
      if (!SpecAesKeySizes[int'(v.key_size())]) begin
        skipped++;
        $display("VECTOR %s: SKIP (key size %0d bits not built in this configuration)", v.name,
                 8 * v.key.size());
        continue;
      end
      if (v.message.size() > max_message) begin
        skipped++;
        $display("VECTOR %s: SKIP (message %0d bytes, over +cmac_max_message=%0d)", v.name,
                 v.message.size(), max_message);
        continue;
      end
      ctx_used = 1'b0;
      foreach (batch[b]) if (batch[b] % 8 == i % 8) ctx_used = 1'b1;
      if (ctx_used) run_batch(vecs, batch, timeout, passed, failed);
      batch.push_back(i);
      if (batch.size() == 8) run_batch(vecs, batch, timeout, passed, failed);
    end
    if (batch.size() != 0) run_batch(vecs, batch, timeout, passed, failed);
    env.sw.wait_timeout = timeout;
    directed(passed, failed);
    env.sw.check_irq();
    jice_env_report::info($sformatf("top_cmac_vectors: %0d cases skipped", skipped));
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  // The cases of a batch (indices into vecs, contexts all different): install their contexts,
  // post the generate and the verify job of each, wait for all of them, check each MAC and
  // count each case; the batch is emptied
  task run_batch(const ref jice_ref_vector vecs[$], ref int unsigned batch[$],
                 input int unsigned timeout, inout int unsigned passed, inout int unsigned failed);
    jice_job     gen[$];
    int unsigned errs;
    int unsigned blocks;
    errs   = jice_env_report::errors;
    blocks = 0;
    foreach (batch[b]) begin
      jice_ref_vector v;
      v = vecs[batch[b]];
      install_modes(8'(batch[b] % 8), v.key_size(), v.key_field(), jice_ref_spec::UseCmacOnly);
    end
    foreach (batch[b]) begin
      jice_ref_vector v;
      jice_job        g;
      jice_job        k;
      int unsigned    i;
      bit [7:0]       ctx;
      i   = batch[b];
      v   = vecs[i];
      ctx = 8'(i % 8);
      // generate
      g         = cmac_job(i % 2, ctx, 1'b0, 0, v.mac.size(), i[1]);
      g.text    = v.message;
      g.name    = v.name;
      g.aligned = i[2];
      g.expect_status(ST_OK);
      g.build(env.mem, env.alloc);
      env.sw.post(g);
      gen.push_back(g);
      // verify the file's MAC
      k        = cmac_job(i % 2, ctx, 1'b1, 0, v.mac.size(), !i[1]);
      k.text   = v.message;
      k.tag_in = v.mac;
      k.name   = v.name;
      k.expect_status(v.expect_pass ? ST_OK : ST_AUTH_FAIL);
      k.build(env.mem, env.alloc);
      env.sw.post(k);
      blocks += 2 * (v.message.size() / 16 + 1);
    end
    // The watchdog allows the chained messages' own time (CMAC chaining unit document,
    // "Latency": one block per AES latency plus one cycle, at most 57 core cycles at either
    // configuration) as if they chained one after the other, counted as one APB cycle per core
    // cycle, beyond the default wait
    env.sw.wait_timeout = timeout + 57 * blocks;
    env.sw.wait_all();
    env.sw.wait_timeout = timeout;
    foreach (batch[b]) begin
      jice_ref_vector  v;
      jice_ref_bytes_t got;
      string           why;
      v   = vecs[batch[b]];
      why = "";
      got = env.mem.read_bytes(gen[b].tag_addr, v.mac.size());
      if (v.expect_pass && !jice_ref_util::bytes_equal(got, v.mac)) why = {why, " MAC"};
      if (!v.expect_pass && jice_ref_util::bytes_equal(got, v.mac)) why = {why, " forged MAC"};
      if (jice_env_report::errors != errs) why = {why, " (scoreboard, in its batch)"};
      if (why == "") begin
        passed++;
        $display("VECTOR %s: PASS (message %0d, MAC %0d, key %0d, %s)", v.name, v.message.size(),
                 v.mac.size(), 8 * v.key.size(), v.expect_pass ? "pass" : "fail");
      end else begin
        failed++;
        $display("VECTOR %s: FAIL:%s", v.name, why);
        if (jice_env_report::errors == errs) jice_env_report::errors++;
      end
    end
    batch.delete();
  endtask

  // One directed job (built here unless built is set): run it, count it
  task one(jice_job j, jice_status_e st, jice_mal_e det, string what, inout int unsigned passed,
           inout int unsigned failed, input bit built = 1'b0);
    int unsigned errs;
    errs = jice_env_report::errors;
    j.name = what;
    j.expect_status(st, det);
    if (!built) j.build(env.mem, env.alloc);
    env.sw.submit(j);
    env.sw.wait_all();
    if (jice_env_report::errors == errs) begin
      passed++;
      $display("DIRECTED %s: PASS (%s/%s)", what, st.name(), det.name());
    end else begin
      failed++;
      $display("DIRECTED %s: FAIL", what);
    end
  endtask

  task directed(inout int unsigned passed, inout int unsigned failed);
    jice_job        j;
    jice_policy_t   p;
    jice_sa_t       sa;
    jice_key_size_e ks;
    int unsigned    errs;
    ks = KEY_128;
    install_modes(8'd10, ks, jice_env::rand_key(ks), jice_ref_spec::UseCmacOnly);
    install_modes(8'd11, ks, jice_env::rand_key(ks), jice_ref_spec::UseGcmOnly);
    install_modes(8'd12, ks, jice_env::rand_key(ks), jice_ref_spec::UseNone);
    install_modes(8'd13, ks, jice_env::rand_key(ks), jice_ref_spec::UseBoth);
    // each CMAC detail alone
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_CMAC_AAD;
    one(j, ST_MALFORMED, MAL_CMAC_AAD, "cmac-aad-len", passed, failed);
    j = cmac_job(0, 8'd10, 1'b1, 20, 8);
    j.mal = MAL_CMAC_IV;
    j.mal_variant = 11;
    one(j, ST_MALFORMED, MAL_CMAC_IV, "cmac-iv-len-12", passed, failed);
    for (int unsigned v = 0; v < 3; v++) begin
      j = cmac_job(0, 8'd10, v[0], 20, 8);
      j.mal = MAL_MAC_LEN;
      j.mal_variant = (v == 0) ? 0 : (v == 1) ? 1 : 15;  // MAC lengths 0, 17, 31
      one(j, ST_MALFORMED, MAL_MAC_LEN, $sformatf(
          "cmac-mac-len-%0d", (v == 0) ? 0 : (v == 1) ? 17 : 31), passed, failed);
    end
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_CMAC_GMAC;
    one(j, ST_MALFORMED, MAL_CMAC_GMAC, "cmac-gmac", passed, failed);
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_RESERVED;
    one(j, ST_MALFORMED, MAL_RESERVED, "cmac-reserved", passed, failed);
    if (SpecNumContexts < 256) begin
      j = cmac_job(0, 8'd10, 1'b0, 20, 8);
      j.mal = MAL_CTX;
      one(j, ST_MALFORMED, MAL_CTX, "cmac-ctx", passed, failed);
    end
    for (int unsigned v = 0; v < 2; v++) begin
      j = cmac_job(0, 8'd10, 1'b0, 20, 8);
      j.mal = MAL_ADDR;
      j.mal_variant = v;  // the MAC pointer, then the message pointer
      one(j, ST_MALFORMED, MAL_ADDR, $sformatf("cmac-addr-%0d", v), passed, failed);
    end
    j = cmac_job(0, 8'd10, 1'b0, 40, 8, 1'b1);
    j.mal = MAL_LIST;
    one(j, ST_MALFORMED, MAL_LIST, "cmac-list-align", passed, failed);
    // the order: AAD_LEN (8) before IV_LEN (9); a MAC length of 0 (10) after both
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_CMAC_AAD;
    j.build(env.mem, env.alloc);
    j.desc.iv_len  = 7'd12;
    j.desc.tag_len = 5'd0;
    j.desc.gmac    = 1'b1;
    j.mal          = MAL_NONE;
    one(j, ST_MALFORMED, MAL_CMAC_AAD, "cmac-order-aad-iv-len-gmac", passed, failed, 1'b1);
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_CMAC_IV;
    j.build(env.mem, env.alloc);
    j.desc.tag_len = 5'd17;
    j.desc.gmac    = 1'b1;
    one(j, ST_MALFORMED, MAL_CMAC_IV, "cmac-order-iv-len-gmac", passed, failed, 1'b1);
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_MAC_LEN;
    j.build(env.mem, env.alloc);
    j.desc.gmac = 1'b1;
    one(j, ST_MALFORMED, MAL_MAC_LEN, "cmac-order-len-gmac", passed, failed, 1'b1);
    j = cmac_job(0, 8'd10, 1'b0, 20, 8);
    j.mal = MAL_CMAC_AAD;
    j.build(env.mem, env.alloc);
    j.desc.ctx = 8'(SpecNumContexts - 1 + 1);
    if (SpecNumContexts < 256) begin
      one(j, ST_MALFORMED, MAL_CTX, "cmac-order-ctx-before-aad", passed, failed, 1'b1);
    end
    // policy modes
    j = cmac_job(0, 8'd11, 1'b0, 33, 16);
    one(j, ST_POLICY, MAL_NONE, "cmac-on-gcm-only-key", passed, failed);
    j = cmac_job(0, 8'd12, 1'b0, 33, 16);
    one(j, ST_POLICY, MAL_NONE, "cmac-on-key-with-no-mode", passed, failed);
    j = new_job(0, 8'd10, 1'b0, 12, 16, 32);
    one(j, ST_POLICY, MAL_NONE, "gcm-on-cmac-only-key", passed, failed);
    j = new_job(0, 8'd12, 1'b0, 12, 16, 32);
    one(j, ST_POLICY, MAL_NONE, "gcm-on-key-with-no-mode", passed, failed);
    j = new_job(0, 8'd13, 1'b0, 12, 16, 32);
    one(j, ST_OK, MAL_NONE, "gcm-on-key-with-both", passed, failed);
    j = cmac_job(0, 8'd13, 1'b1, 47, 4);
    one(j, ST_OK, MAL_NONE, "cmac-on-key-with-both", passed, failed);
    // direction bits
    sa = jice_sa_default();
    sa.modes = jice_ref_spec::UseCmacOnly;
    p = sa.policy;
    p.allow_decrypt = 1'b0;
    sa.policy = p;
    env.install_sa(8'd14, ks, jice_env::rand_key(ks), sa);
    j = cmac_job(0, 8'd14, 1'b1, 16, 16);
    one(j, ST_POLICY, MAL_NONE, "cmac-verify-without-decrypt", passed, failed);
    j = cmac_job(0, 8'd14, 1'b0, 16, 16);
    one(j, ST_OK, MAL_NONE, "cmac-generate-without-decrypt", passed, failed);
    p = jice_sa_default().policy;
    p.allow_encrypt = 1'b0;
    p.gmac_only = 1'b1;  // does not restrict CMAC jobs
    sa.policy = p;
    env.install_sa(8'd15, ks, jice_env::rand_key(ks), sa);
    j = cmac_job(0, 8'd15, 1'b0, 16, 16);
    one(j, ST_POLICY, MAL_NONE, "cmac-generate-without-encrypt", passed, failed);
    j = cmac_job(0, 8'd15, 1'b1, 100, 16);
    one(j, ST_OK, MAL_NONE, "cmac-verify-on-gmac-only", passed, failed);
    // the empty message reads nothing: an unusable message pointer is ignored
    j = cmac_job(1, 8'd10, 1'b0, 0, 16);
    j.build(env.mem, env.alloc);
    j.desc.text_ptr = {$urandom(), $urandom()};
    one(j, ST_OK, MAL_NONE, "cmac-empty-message-pointer-unused", passed, failed, 1'b1);
    // CMAC, GCM and CMAC on one queue, back to back
    errs = jice_env_report::errors;
    for (int unsigned i = 0; i < 6; i++) begin
      j = (i % 3 == 1) ? new_job(1, 8'd13, 1'b0, 12, 20, 70) :
        cmac_job(1, 8'd13, i[0], 16 * i + 3, 1 + i);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sw.wait_all();
    if (jice_env_report::errors == errs) begin
      passed++;
      $display("DIRECTED cmac-gcm-interleaved: PASS (scoreboard)");
    end else begin
      failed++;
      $display("DIRECTED cmac-gcm-interleaved: FAIL");
    end
  endtask

endclass : jice_test_cmac_vectors
