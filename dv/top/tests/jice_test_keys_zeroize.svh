// top_keys_zeroize: a zeroize leaves no copy of the erased key or H anywhere in the engine.
// Contexts of every built key size carry look-aside jobs (with 96-bit and hashed IVs, so the
// IV hash uses H) and inline frames, and installs run meanwhile (the lent AES slot and the lent
// multiply carry their keys and powers). Then:
//   1. The scan sees: during that traffic the registers are scanned now and then with every
//      key installed so far as patterns, and every group of scanners (common cells, context
//      store, formatter, AES key windows, GHASH powers, GHASH multiplier, inline port) must have
//      found key material at least once; every round must scan exactly the registers and words
//      that the scanners registered, and every group must have registered some.
//   2. Zeroize one context while jobs and frames of the live context run; after the response no
//      scanned register may hold the erased key, a word of its key schedule (every 128-bit run
//      of consecutive schedule words) or one of its H powers, whole or as a 64-bit half, in
//      block, byte-reversed, bit-reversed or bit-reversed-in-byte order.
//   3. Zeroize all with the engine idle; then no scanned register may hold any of the keys
//      installed in the test, their schedules or their H powers.
// The registers scanned are listed in jice_key_scan_bind.sv and in the test plan. The patterns
// come from the reference model (AES key schedule, H = E(K, 0^128) and its powers), never from
// the design. A unit that does not clear its registers on the key purge fails the test.
class jice_test_keys_zeroize extends jice_test_keys_base;

  localparam bit [7:0] CtxErased = 8'd1;  // zeroized alone (look-aside and inline)
  localparam bit [7:0] CtxLive = 8'd2;  // runs during that zeroize
  localparam bit [7:0] CtxOther = 8'd3;  // look-aside only
  localparam int unsigned ScanWaitCycles = 100;  // bound on the cycles a round may take

  typedef struct {
    jice_key_size_e size;
    bit [255:0]     key;
  } key_rec_t;

  key_rec_t used[$];  // every key installed in the test
  int unsigned live_hits[string];  // hits of each scanner group in the scans during traffic
  string live_example[string];  // the first of those hits of each group
  int unsigned live_rounds;
  bit traffic_done;

  string groups[$];  // the scanner groups that must each see key material during traffic

  function new(jice_env env);
    super.new("top_keys_zeroize", env);
    groups = '{
        "common cells",
        "context store",
        "formatter",
        "AES key windows",
        "GHASH powers",
        "GHASH multiplier",
        "inline port"
    };
    max_cycles = 3_000_000;
  endfunction

  virtual task body();
    int unsigned n;
    if (!jice_key_scan::present) begin
      jice_env_report::error(
        {name, ": the register scan (jice_key_scan_bind) is not in the", " build"});
      return;
    end
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(30, 80);
    env.snk.set_backpressure(85);
    install_rec(CtxErased, first_size());
    install_rec(CtxLive, jice_env::rand_key_size());
    install_rec(CtxOther, last_size());
    check_registered();
    // traffic on every context, installs of a spare context meanwhile (lent slots), and scans
    // with the keys installed now as patterns
    traffic_done = 1'b0;
    live_rounds  = 0;
    fork
      begin
        fork
          traffic('{CtxErased, CtxLive, CtxOther}, 6 * SpecNumQueues);
          repeat (3) begin
            repeat ($urandom_range(2000, 500)) @(posedge env.rst_vif.clk);
            install_rec(8'd5, jice_env::rand_key_size());
          end
        join
        traffic_done = 1'b1;
      end
      live_scans();
    join
    drain();
    // 1. every group of scanners saw key material during traffic, and the idle engine still
    // holds the live key (its key RAM word at least)
    check_live_hits();
    set_patterns(CtxLive);
    scan("with a live context", n);
    if (n == 0) begin
      jice_env_report::error({
                             name,
                             ": the scan found no copy of a live key (not even its",
                             " key RAM word): it cannot see the registers"
                             });
    end
    set_patterns(CtxErased);
    scan("before the zeroize (copies of the key to be erased)", n);
    // 2. zeroize one under traffic of the live context
    fork
      traffic('{CtxLive}, 4 * SpecNumQueues);
      begin
        repeat (300) @(posedge env.rst_vif.clk);
        env.inline_key_op(KL_ZERO_ONE, CtxErased, KEY_128, '0);
        set_patterns(CtxErased);
        scan("after zeroize one", n);
        report_hits(n, "after zeroize one");
      end
    join
    drain();
    // 3. zeroize all, idle
    env.inline_key_op(KL_ZERO_ALL, '0, KEY_128, '0);
    repeat (20) @(posedge env.rst_vif.clk);
    jice_key_scan::clear_patterns();
    foreach (used[i]) add_key(used[i].key, used[i].size, $sformatf("key %0d", i));
    scan("after zeroize all", n);
    report_hits(n, "after zeroize all");
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d registers and words, %0d bits scanned per round",
                          name,
                          jice_key_scan::instances,
                          jice_key_scan::bits
                          ));
  endtask

  static function jice_key_size_e first_size();
    for (int k = 0; k < 3; k++) if (SpecAesKeySizes[k]) return jice_key_size_e'(k);
    return KEY_128;
  endfunction

  static function jice_key_size_e last_size();
    for (int k = 2; k >= 0; k--) if (SpecAesKeySizes[k]) return jice_key_size_e'(k);
    return KEY_256;
  endfunction

  // Install a random key on ctx (both paths) and remember it
  task install_rec(bit [7:0] ctx, jice_key_size_e ks);
    key_rec_t k;
    k.size = ks;
    k.key  = jice_env::rand_key(ks);
    used.push_back(k);
    setup_sa(ctx, ks, '0, 32'd1, jice_policy_all(), k.key);
  endtask

  // Jobs (96-bit and hashed IVs) and frames on the given contexts
  task traffic(bit [7:0] ctxs[$], int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      bit [7:0] c;
      jice_job  j;
      c = ctxs[i % ctxs.size()];
      j = new_job(i % SpecNumQueues, c, 1'b0, (i % 2 == 0) ? 12 : $urandom_range(64, 13),
                  $urandom_range(100), $urandom_range(400, 1), 16, 1'b0, 1'b0);
      if (i % 3 == 1) make_decrypt(j);
      post_job(j, 1'b1);
      if (env.ctx_free(c)) send(good_frame(c, 200));
      repeat ($urandom_range(100)) @(posedge env.rst_vif.clk);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
  endtask

  // Patterns of one key: its halves, every 128-bit run of its schedule, its H powers
  static function void add_key(bit [255:0] key, jice_key_size_e ks, string what);
    jice_ref_aes  aes;
    jice_ref_hpow hp;
    aes = new(key, ks);
    for (int unsigned i = 0; i + 3 < 4 * (aes.nr + 1); i++) begin
      jice_key_scan::add_pattern({aes.w[i], aes.w[i+1], aes.w[i+2], aes.w[i+3]}, $sformatf(
                                 "%s schedule words %0d..%0d", what, i, i + 3));
    end
    if (ks == KEY_256) jice_key_scan::add_pattern(key[127:0], {what, " low half"});
    hp = jice_ref_hpow::from_key(key, ks, SpecGhashLanes);
    foreach (hp.pw[p]) jice_key_scan::add_pattern(hp.pw[p], $sformatf("%s H^%0d", what, p + 1));
  endfunction

  // The patterns of the key last installed on ctx
  function void set_patterns(bit [7:0] ctx);
    jice_key_scan::clear_patterns();
    add_key(key_of[int'(ctx)], ks_of[int'(ctx)], $sformatf("context %0d", ctx));
  endfunction

  // Every group has scanners in the build
  function void check_registered();
    jice_env_report::info($sformatf(
                          "%s: %0d registers and words, %0d bits registered for the scan",
                          name,
                          jice_key_scan::expected_words,
                          jice_key_scan::expected_bits
                          ));
    foreach (groups[g]) begin
      string grp;
      grp = groups[g];
      if (!jice_key_scan::group_words.exists(grp) || jice_key_scan::group_words[grp] == 0) begin
        jice_env_report::error({name, ": no scanner of the group ", groups[g], " in the build"});
      end
    end
    foreach (jice_key_scan::group_words[g]) begin
      jice_env_report::info($sformatf(
                            "  %s: %0d registers and words", g, jice_key_scan::group_words[g]));
    end
  endfunction

  // Scans during traffic, with the keys installed now as patterns, until the traffic ends
  task live_scans();
    while (!traffic_done) begin
      int unsigned n;
      repeat ($urandom_range(900, 300)) @(posedge env.rst_vif.clk);
      jice_key_scan::clear_patterns();
      foreach (key_of[c]) add_key(key_of[c], ks_of[c], $sformatf("context %0d", c));
      scan("during traffic", n, 1'b0);
      live_rounds++;
      foreach (jice_key_scan::group_hits[g]) begin
        if (!live_hits.exists(g)) live_hits[g] = 0;
        live_hits[g] += jice_key_scan::group_hits[g];
      end
      foreach (jice_key_scan::hit_group[i]) begin
        if (!live_example.exists(jice_key_scan::hit_group[i])) begin
          live_example[jice_key_scan::hit_group[i]] = jice_key_scan::hits[i];
        end
      end
    end
  endtask

  // The scan can see: every group found key material in some scan during traffic
  function void check_live_hits();
    jice_env_report::info($sformatf("%s: %0d scans during traffic", name, live_rounds));
    foreach (groups[g]) begin
      int unsigned h;
      h = live_hits.exists(groups[g]) ? live_hits[groups[g]] : 0;
      jice_env_report::info($sformatf("  %s: %0d copies of key material found", groups[g], h));
      if (h != 0) jice_env_report::info({"    first: ", live_example[groups[g]]});
      if (h == 0) begin
        jice_env_report::error({
                               name,
                               ": the scanners of the group ",
                               groups[g],
                               " found no live key or H during traffic: they cannot be trusted",
                               " to see a copy"
                               });
      end
    end
  endfunction

  // One scan round; returns the number of hits (printed unless quiet). The round must scan
  // exactly the registered words and bits (every scanner runs at the next falling edge of the
  // testbench's core clock; the wait is a bound, not a delay).
  task scan(string what, output int unsigned n, input bit verbose = 1'b1);
    int unsigned waited;
    jice_key_scan::start();
    waited = 0;
    while (!jice_key_scan::done() && waited < ScanWaitCycles) begin
      @(posedge env.rst_vif.clk);
      waited++;
    end
    // one cycle more: a scanner that ran twice in a round would show here
    @(posedge env.rst_vif.clk);
    n = jice_key_scan::hits.size();
    if (jice_key_scan::instances != jice_key_scan::expected_words ||
        jice_key_scan::bits != jice_key_scan::expected_bits) begin
      jice_env_report::error($sformatf(
                             "%s: scan %s covered %0d words (%0d bits), %0d (%0d bits) registered",
                             name,
                             what,
                             jice_key_scan::instances,
                             jice_key_scan::bits,
                             jice_key_scan::expected_words,
                             jice_key_scan::expected_bits
                             ));
    end
    if (verbose) begin
      jice_env_report::info(
        $sformatf(
        "%s: scan %s: %0d registers and words, %0d copies", name, what, jice_key_scan::instances, n
        ));
      foreach (jice_key_scan::hits[i]) jice_env_report::info({"  ", jice_key_scan::hits[i]});
    end
  endtask

  function void report_hits(int unsigned n, string what);
    if (n != 0) begin
      jice_env_report::error(
        $sformatf("%s: %0d registers or words hold erased key material %s", name, n, what));
    end
  endfunction

endclass : jice_test_keys_zeroize
