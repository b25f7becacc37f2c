// top_directed: the directed cases of the test plan, one job at a time unless noted.
//   registers: identification, unmapped and read-only accesses, ring registers while enabled,
//     illegal ring size, partial strobes, the reserved coalescing register (PSLVERR and values)
//   key-load port: bad operation and bad key size responses
//   every key size x encrypt/decrypt x tag length, and GMAC for every key size
//   empty jobs (no AAD, no text) in both directions, GMAC with and without AAD
//   every residue of the AAD and text block counts modulo q, with partial last blocks of every
//   byte count 1..16
//   IV lengths 1, 8, 12, 13, 16, 17 and 64
//   low 32-bit counter wrap: IVs whose J0 ends in 0xfffffffe and 0xffffffff (the model solves
//   the GHASH of the IV for its last block)
//   forged tags (ST_AUTH_FAIL), every malformed detail (ST_MALFORMED, with ERR_INFO),
//   jobs on contexts without a key (ST_NO_KEY, also after zeroize one and zeroize all)
//   gather and scatter lists of one to eight unaligned segments
class jice_test_directed extends jice_test_base;

  int unsigned n_jobs;

  function new(jice_env env);
    super.new("top_directed", env);
    max_cycles = 1_000_000;
    n_jobs     = 0;
  endfunction

  virtual task body();
    bring_up(2, 5);
    registers();
    key_port();
    install_keys(8);
    key_size_matrix();
    empty_and_gmac();
    residues();
    iv_lengths();
    counter_wrap();
    forged_tags();
    malformed();
    no_key();
    gather_lists();
    flush();
    env.sw.check_irq();
    jice_env_report::info($sformatf("top_directed: %0d jobs", n_jobs));
  endtask

  task run_checked(jice_job j);
    n_jobs++;
    run_one(j);
  endtask

  // ---------------------------------------------------------------------------------------------
  task registers();
    bit [31:0] v;
    jice_env_report::info("registers");
    // unmapped addresses read and write with PSLVERR
    env.apb.read(12'h00c, v, 1'b1);
    env.apb.write(12'h00c, 32'h1, 1'b1);
    env.apb.read(12'hffc, v, 1'b1);
    env.apb.read(12'h001, v, 1'b1);
    env.apb.write(12'h012, 32'h1, 1'b1);
    env.apb.read(jice_sw::qreg(0, jice_sw::QProd) + 12'h2, v, 1'b1);
    env.apb.write(12'h2fc, 32'h1, 1'b1);
    // read-only registers refuse writes and keep their value
    env.apb.write(jice_sw::RegId, 32'h0, 1'b1);
    env.apb.read_check(jice_sw::RegId, jice_sw::IdValue, '1, "ID after a write");
    env.apb.write(jice_sw::RegVersion, 32'h0, 1'b1);
    env.apb.write(jice_sw::qreg(0, jice_sw::QCons), 32'h5, 1'b1);
    env.apb.write(jice_sw::qreg(0, jice_sw::QCpl), 32'h5, 1'b1);
    // partial strobes
    env.apb.write(jice_sw::RegIrqEnable, 32'h3ff, 1'b1, 4'h3);
    env.apb.read_check(jice_sw::RegIrqEnable, 32'h0, 32'h3ff, "IRQ_ENABLE after a partial write");
    // ring registers of an enabled queue refuse writes
    env.apb.write(jice_sw::qreg(0, jice_sw::QRingSize), 32'h6, 1'b1);
    env.apb.write(jice_sw::qreg(0, jice_sw::QDbaseLo), 32'h0, 1'b1);
    env.apb.write(jice_sw::qreg(0, jice_sw::QCbaseHi), 32'h0, 1'b1);
    env.apb.read_check(jice_sw::qreg(0, jice_sw::QRingSize), 32'h5, 32'hf, "Q_RING_SIZE kept");
    // illegal ring sizes on a disabled queue
    env.apb.write(jice_sw::qreg(1, jice_sw::QCtrl), 32'h0);
    env.apb.write(jice_sw::qreg(1, jice_sw::QRingSize), 32'h1, 1'b1);
    env.apb.write(jice_sw::qreg(1, jice_sw::QRingSize), 32'hd, 1'b1);
    env.apb.read_check(jice_sw::qreg(1, jice_sw::QRingSize), 32'h5, 32'hf, "Q_RING_SIZE kept");
    env.apb.write(jice_sw::qreg(1, jice_sw::QCtrl), 32'h1 | (32'h2 << 8));
    // low bits of the ring bases read zero
    env.apb.read(jice_sw::qreg(0, jice_sw::QDbaseLo), v);
    if (v[5:0] != 0) jice_env_report::error($sformatf("Q_DBASE_LO[5:0] reads %0h", v[5:0]));
    // no global coalescing register (coalescing is per queue): 0x040 is unmapped
    env.apb.write(12'h040, 32'hffff_ffff, 1'b1);
    env.apb.read(12'h040, v, 1'b1);
    // status: idle, no key load
    env.apb.read_check(jice_sw::RegStatus, 32'h1, 32'h3, "STATUS");
    // queues of this configuration only
    if (SpecNumQueues < 8) begin
      env.apb.read(jice_sw::qreg(SpecNumQueues, jice_sw::QCtrl), v, 1'b1);
    end
    env.sw.set_irq_enable('0);
  endtask

  task key_port();
    jice_kl_status_e st;
    jice_env_report::info("key-load port responses");
    env.key_op(jice_kl_op_e'(3'd6), 8'd1, KEY_128, '0, st);
    env.key_op(jice_kl_op_e'(3'd7), 8'd1, KEY_128, '0, st);
    if (SpecAesKeySizes != 3'b111) begin
      env.key_op(KL_INSTALL, 8'd1, !SpecAesKeySizes[1] ? KEY_192 : KEY_256, '1, st);
    end
    env.key_op(KL_INSTALL, 8'd1, jice_key_size_e'(2'd3), '1, st);
    if (SpecNumContexts < 256) begin
      env.key_op(KL_INSTALL, 8'(SpecNumContexts), KEY_128, '1, st);
      env.key_op(KL_ZERO_ONE, 8'(SpecNumContexts), KEY_128, '1, st);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  task key_size_matrix();
    int unsigned tags[$] = '{4, 8, 12, 13, 14, 15, 16};
    jice_env_report::info("key size x direction x tag length");
    for (int unsigned ks = 0; ks < 3; ks++) begin
      bit [7:0] c;
      if (!SpecAesKeySizes[ks]) continue;
      c = 8'(SpecNumContexts - 4 + ks);
      env.install(c, jice_key_size_e'(ks), jice_env::rand_key(jice_key_size_e'(ks)));
      foreach (tags[t]) begin
        for (int unsigned d = 0; d < 3; d++) begin
          jice_job j;
          j = new_job(n_jobs % 2, c, 1'b0, 12, $urandom_range(40), $urandom_range(80), tags[t],
                      d == 2);
          if (d == 2) j.text.delete();
          if (d == 1) make_decrypt(j);
          j.expect_status(ST_OK);
          run_checked(j);
        end
      end
    end
  endtask

  task empty_and_gmac();
    int unsigned gmac_aad[$] = '{0, 1, 15, 16, 17, 64, 65, 300};
    jice_job     j;
    jice_env_report::info("empty jobs and GMAC");
    for (int unsigned d = 0; d < 2; d++) begin
      j = new_job(0, 8'd1, 1'b0, 12, 0, 0);
      if (d == 1) make_decrypt(j);
      j.expect_status(ST_OK);
      run_checked(j);
      j = new_job(1, 8'd2, 1'b0, 7, 0, 0, 12);
      if (d == 1) make_decrypt(j);
      j.expect_status(ST_OK);
      run_checked(j);
    end
    foreach (gmac_aad[i]) begin
      j = new_job(i % 2, 8'(i % 8), 1'b0, (i % 3 == 0) ? 12 : 20, gmac_aad[i], 0, 16, 1'b1);
      j.gather = (i % 2 == 1);
      j.expect_status(ST_OK);
      run_checked(j);
    end
  endtask

  // Every residue of the block counts modulo q with partial last blocks of 1..16 bytes
  task residues();
    int unsigned q;
    q = SpecGhashLanes;
    jice_env_report::info($sformatf("block counts modulo q = %0d, partial blocks", q));
    for (int unsigned part = 1; part <= 16; part++) begin
      for (int unsigned r = 0; r < q; r++) begin
        jice_job     j;
        int unsigned ablk;
        int unsigned tblk;
        int unsigned tpart;
        ablk  = (r == 0) ? q : r;
        tblk  = ((r + part) % q == 0) ? q : (r + part) % q;
        tblk  = tblk + q * (part % 2);
        tpart = 17 - part;
        j = new_job((part + r) % 2, 8'((part + r) % 8), 1'b0, 12, 16 * (ablk - 1) + part,
                    16 * (tblk - 1) + tpart, 16);
        if ((part + r) % 3 == 1) make_decrypt(j);
        j.expect_status(ST_OK);
        run_checked(j);
      end
    end
  endtask

  task iv_lengths();
    int unsigned lens[$] = '{1, 8, 12, 13, 16, 17, 64};
    jice_env_report::info("IV lengths");
    foreach (lens[i]) begin
      for (int unsigned d = 0; d < 2; d++) begin
        jice_job j;
        j = new_job(i % 2, 8'(i % 8), 1'b0, lens[i], 20, 50, 16);
        if (d == 1) make_decrypt(j);
        j.expect_status(ST_OK);
        run_checked(j);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Counter wrap: J0 = sum of X_i * H^(n+2-i) + L * H for an IV of n whole blocks X_1..X_n and
  // its length block L, so X_n = (J0 + the rest) * H^-2 gives any wanted J0.
  // ---------------------------------------------------------------------------------------------
  static function bit [127:0] gf_pow(bit [127:0] a, int unsigned e);
    bit [127:0] r;
    r = {1'b1, 127'b0};  // the field element 1 (x^0 at bit 127)
    for (int unsigned i = 0; i < e; i++) r = jice_ref_gf128::mul(r, a);
    return r;
  endfunction

  static function bit [127:0] gf_inv(bit [127:0] a);
    // a^(2^128 - 2) by square and multiply
    bit [127:0] r;
    bit [127:0] sq;
    r  = {1'b1, 127'b0};
    sq = a;
    for (int unsigned i = 0; i < 128; i++) begin
      if (i != 0) r = jice_ref_gf128::mul(r, sq);
      sq = jice_ref_gf128::mul(sq, sq);
    end
    return r;
  endfunction

  function jice_ref_bytes_t iv_for_j0(bit [7:0] ctx, int unsigned nblk, bit [127:0] j0);
    jice_ref_gcm     g;
    jice_ref_bytes_t iv;
    bit [127:0]      acc;
    bit [127:0]      x;
    bit [127:0]      len_blk;
    g       = jice_ref_gcm::get(env.ctxs.key[ctx], env.ctxs.key_size[ctx]);
    iv      = jice_job::rand_bytes(16 * (nblk - 1));
    len_blk = {64'h0, 64'(16 * nblk) * 64'd8};
    acc     = jice_ref_gf128::mul(len_blk, g.h);
    for (int unsigned i = 0; i + 1 < nblk; i++) begin
      acc ^= jice_ref_gf128::mul(jice_ref_util::block_at(iv, 16 * i), gf_pow(g.h, nblk + 1 - i));
    end
    x = jice_ref_gf128::mul(j0 ^ acc, gf_inv(jice_ref_gf128::mul(g.h, g.h)));
    for (int unsigned i = 0; i < 16; i++) iv.push_back(x[127-8*i-:8]);
    if (g.j0(iv) != j0)
      jice_env_report::error("counter wrap: the IV solved for J0 does not give it");
    return iv;
  endfunction

  task counter_wrap();
    bit [31:0] lows[$] = '{32'hffff_fffe, 32'hffff_ffff, 32'hffff_fffc};
    jice_env_report::info("low 32-bit counter wrap");
    foreach (lows[i]) begin
      for (int unsigned n = 1; n <= 4; n += 3) begin
        jice_job    j;
        bit [127:0] j0;
        j0 = {$urandom(), $urandom(), $urandom(), lows[i]};
        j  = new_job(i % 2, 8'd3, 1'b0, 12, 24, 16 * 6 + 5, 16);
        j.iv = iv_for_j0(8'd3, n, j0);
        if (n == 4) make_decrypt(j);
        j.expect_status(ST_OK);
        run_checked(j);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  task forged_tags();
    int unsigned tags[$] = '{4, 8, 13, 16};
    jice_env_report::info("forged tags");
    foreach (tags[t]) begin
      jice_job j;
      j = new_job(t % 2, 8'(t), 1'b0, (t == 2) ? 30 : 12, 10 * t, 33 * t, tags[t]);
      make_decrypt(j, 1'b1);
      j.irq = 1'b1;
      j.expect_status(ST_AUTH_FAIL);
      run_checked(j);
    end
    env.sw.check_irq();
  endtask

  // One malformed job, then ERR_INFO and the interrupt status; ERR is cleared after it
  task mal_job(jice_job j, jice_mal_e det);
    j.expect_status(ST_MALFORMED, det);
    run_checked(j);
    env.sw.check_err_info(ST_MALFORMED, det, j.q, 16'(j.idx));
    env.sw.check_irq();
  endtask

  task malformed();
    jice_job j;
    jice_env_report::info("malformed descriptors");
    for (int unsigned v = 0; v < 3; v++) begin
      j             = new_job(0, 8'd1, 1'b0, (v == 2) ? 40 : 12, 16, 32);
      j.mal         = MAL_RESERVED;
      j.mal_variant = v;
      mal_job(j, MAL_RESERVED);
    end
    for (int unsigned v = 0; v < 4; v++) begin
      j             = new_job(1, 8'd1, 1'b0, (v % 2 == 1) ? 40 : 12, 16, 32);
      j.mal         = MAL_IV_LEN;
      j.mal_variant = v;
      mal_job(j, MAL_IV_LEN);
    end
    for (int unsigned v = 0; v < 13; v += 2) begin
      j             = new_job(0, 8'd1, 1'b0, 12, 16, 32);
      j.mal         = MAL_TAG_LEN;
      j.mal_variant = v;
      mal_job(j, MAL_TAG_LEN);
    end
    if (SpecNumContexts < 256) begin
      j     = new_job(0, 8'd1, 1'b0, 12, 16, 32);
      j.mal = MAL_CTX;
      mal_job(j, MAL_CTX);
    end
    j     = new_job(1, 8'd1, 1'b0, 12, 16, 32);
    j.mal = MAL_GMAC_TEXT;
    mal_job(j, MAL_GMAC_TEXT);
    for (int unsigned v = 0; v < 5; v++) begin
      j             = new_job(v % 2, 8'd1, 1'b0, (v == 4) ? 33 : 12, 16, 32);
      j.mal         = MAL_ADDR;
      j.mal_variant = v;
      mal_job(j, MAL_ADDR);
    end
    // lists: unaligned list pointer, nine entries, a zero-length entry, sums past and short of
    // the length
    j             = new_job(0, 8'd1, 1'b0, 12, 40, 32, 16, 1'b0, 1'b1);
    j.mal         = MAL_LIST;
    j.mal_variant = 0;
    mal_job(j, MAL_LIST);
    j           = new_job(1, 8'd1, 1'b0, 12, 45, 32, 16, 1'b0, 1'b1);
    j.aad_segs  = '{5, 5, 5, 5, 5, 5, 5, 5, 5};
    mal_job(j, MAL_LIST);
    j           = new_job(0, 8'd1, 1'b0, 12, 40, 32, 16, 1'b0, 1'b1);
    j.text_segs = '{16, 0, 16};
    mal_job(j, MAL_LIST);
    j           = new_job(1, 8'd1, 1'b0, 12, 40, 32, 16, 1'b0, 1'b1);
    j.out_segs  = '{20, 20};
    mal_job(j, MAL_LIST);
    j           = new_job(0, 8'd1, 1'b0, 12, 100, 32, 16, 1'b0, 1'b1);
    j.aad_segs  = '{10, 10, 10, 10, 10, 10, 10, 10};
    mal_job(j, MAL_LIST);
  endtask

  task no_key();
    jice_job         j;
    jice_kl_status_e st;
    jice_env_report::info("contexts without a key");
    j = new_job(0, 8'(SpecNumContexts - 1), 1'b0, 12, 16, 32);
    j.expect_status(ST_NO_KEY);
    run_checked(j);
    env.sw.check_err_info(ST_NO_KEY, MAL_NONE, 0, 16'(j.idx));
    env.sw.check_irq();
    env.key_op(KL_ZERO_ONE, 8'd5, KEY_128, '0, st);
    j = new_job(1, 8'd5, 1'b0, 12, 16, 32);
    j.expect_status(ST_NO_KEY);
    run_checked(j);
    env.sw.check_err_info(ST_NO_KEY, MAL_NONE, 1, 16'(j.idx));
    env.sw.check_irq();
    env.key_op(KL_ZERO_ALL, 8'd0, KEY_128, '0, st);
    for (int unsigned c = 0; c < 3; c++) begin
      j = new_job(c % 2, 8'(c), 1'b1, 12, 16, 32);
      j.tag_in = jice_job::rand_bytes(16);
      j.expect_status(ST_NO_KEY);
      run_checked(j);
    end
    env.sw.check_irq();
    install_keys(8);
    j = new_job(0, 8'd5, 1'b0, 12, 16, 32);
    j.expect_status(ST_OK);
    run_checked(j);
  endtask

  task gather_lists();
    jice_env_report::info("gather and scatter lists");
    for (int unsigned k = 1; k <= 8; k++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        jice_job j;
        j = new_job(
          k % 2,
          8'(k % 8),
          1'b0,
          (k % 3 == 0) ? 20 : 12,
          9 * k + d,
          23 * k + 7,
          (k % 2 == 1) ? 16 : 12,
          1'b0,
          1'b1
        );
        jice_job::split(j.aad.size(), k, j.aad_segs);
        jice_job::split(j.text.size(), k, j.text_segs);
        jice_job::split(j.text.size(), 9 - k, j.out_segs);
        if (d == 1) make_decrypt(j);
        j.expect_status(ST_OK);
        run_checked(j);
      end
    end
    // several jobs in flight on both queues at once
    for (int unsigned i = 0; i < 12; i++) begin
      jice_job j;
      j = new_job(i % 2, 8'(i % 8), 1'b0, 12, $urandom_range(200), $urandom_range(600), 16, 1'b0,
                  1'b1);
      if (i % 3 == 2) make_decrypt(j);
      j.expect_status(ST_OK);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
      n_jobs++;
    end
    env.sw.wait_all();
  endtask

  // Stop and flush queue 1 while queue 0 keeps running: jobs not yet taken are dropped without a
  // trace, jobs taken complete, and the queue runs again after it is enabled
  task flush();
    jice_env_report::info("queue flush while the other queue runs");
    for (int unsigned i = 0; i < 10; i++) begin
      jice_job j;
      j = new_job(i % 2, 8'(i % 8), 1'b0, 12, 64, 1500 + 100 * i, 16);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
      n_jobs++;
    end
    env.sw.doorbell(0);
    env.sw.flush_queue(1, 2);
    env.sw.wait_all();
    for (int unsigned i = 0; i < 3; i++) begin
      jice_job j;
      j = new_job(1, 8'(i), 1'b0, 12, 20, 100);
      j.expect_status(ST_OK);
      run_checked(j);
    end
  endtask

endclass : jice_test_directed
