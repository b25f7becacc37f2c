// top_keys_rotate: random key rotation under traffic. Look-aside jobs of every kind run on every
// queue on a set of contexts while a rotation thread installs new keys (random built sizes, so
// re-installs change the key size), installs twice in a row on one context (the second request
// waits in the port), zeroizes one context and installs it again later, and zeroizes all
// contexts; inline frames (protected and validated) run meanwhile on a second set of contexts,
// which are rotated and zeroized between their frames (every frame has one predicted outcome;
// frames across an install of their own context are not sent). A first round takes each
// operation once under traffic, then the operations come at random. The scoreboard admits for
// each job only the key versions its context read can have returned (programming model: a
// job whose output or completion was written before a request uses the old version, a job
// posted after a response the new one, a job in between one or the other, never a mix) and
// checks every job completely; the test fails when no job landed between a request and its
// response with outcomes that differ, when no job met a zeroized context, when no job was
// decided by each side of the rule (written before a request, posted after an install's
// response, posted after a zeroize's response), or when an operation
// (install of each built size, zeroize one, zeroize all) was never answered with jobs
// outstanding (cg_keyload). +jobs=N (default 300), +frames=N (default 150).
class jice_test_keys_rotate extends jice_test_keys_base;

  int unsigned n_jobs;
  int unsigned n_frames_max;
  bit          rot_done;
  int unsigned zero_ones;
  int unsigned zero_alls;
  int unsigned doubles;
  // Longest wait of a zeroize one for a job that ends ST_NO_KEY on the zeroized state
  localparam int unsigned ZeroWaitCycles = 40_000;

  function new(jice_env env);
    super.new("top_keys_rotate", env);
    n_jobs       = 300;
    n_frames_max = 150;
    void'($value$plusargs("jobs=%d", n_jobs));
    void'($value$plusargs("frames=%d", n_frames_max));
    max_cycles   = 12_000 * longint'(n_jobs) + 2_000_000;
    zero_ones    = 0;
    zero_alls    = 0;
    doubles      = 0;
  endfunction

  virtual task body();
    int unsigned n_la;
    n_la = (SpecNumContexts >= 64) ? 8 : 6;
    ctx_range(la_ctx, 0, n_la);
    ctx_range(inl_ctx, n_la, 4);
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(40, 70);
    env.apb.idle_pct = 10;
    env.snk.set_backpressure(80);
    install_keys(n_la);
    foreach (inl_ctx[i]) new_sa(inl_ctx[i]);
    rot_done = 1'b0;
    fork
      begin
        la_traffic(n_jobs, 150);
        la_stop = 1'b1;
      end
      begin
        wait (rot_done);
        frames_stop = 1'b1;
      end
      frame_traffic(n_frames_max);
      rotate();
    join
    drain();
    finish_inline(name);
    env.sw.check_irq();
    jice_env_report::info($sformatf(
                          {
                            "%s: %0d jobs, %0d frames, %0d key operations (%0d zeroize one, ",
                            "%0d zeroize all, %0d installs queued behind an install)"
                          },
                          name,
                          la_posted,
                          frames_queued,
                          key_ops_done,
                          zero_ones,
                          zero_alls,
                          doubles
                          ));
    check_windows();
    // each side of the ordering rule decided some job: written before a request (old version
    // only), posted after an install's response (new key only), posted after a zeroize's
    // response (ST_NO_KEY only)
    if (env.sb.cut_by_request == 0 || env.sb.new_after_install == 0 ||
        env.sb.no_key_after_zeroize == 0) begin
      jice_env_report::error($sformatf(
                             {
                               "%s: the ordering rule decided %0d jobs written before a request, ",
                               "%0d posted after an install and %0d after a zeroize (each must ",
                               "be nonzero)"
                             },
                             name,
                             env.sb.cut_by_request,
                             env.sb.new_after_install,
                             env.sb.no_key_after_zeroize
                             ));
    end
    // every key-load operation answered at least once while jobs were outstanding
    if (env.cov.cg_keyload.get_inst_coverage() < 100.0) begin
      jice_env_report::error($sformatf(
                             "%s: key-load operations under traffic cover %0.1f%%",
                             name,
                             env.cov.cg_keyload.get_inst_coverage()
                             ));
    end
    if (!env.sb.status_count.exists(int'(jice_ref_spec::ST_NO_KEY))) begin
      jice_env_report::error({name, ": no job ended with ST_NO_KEY: no job met a zeroized context"
                             });
    end
  endtask

  // A look-aside context at random
  function bit [7:0] any_la_ctx();
    return la_ctx[$urandom_range(la_ctx.size()-1)];
  endfunction

  // Install a random key of a built size on ctx
  task install_rand(bit [7:0] ctx);
    jice_key_size_e ks;
    ks = jice_env::rand_key_size();
    env.install(ctx, ks, jice_env::rand_key(ks));
    key_ops_done++;
  endtask

  // Two installs on ctx: the second is offered while the first is being served
  task double_install(bit [7:0] ctx);
    fork
      install_rand(ctx);
      begin
        repeat ($urandom_range(30, 2)) @(posedge env.rst_vif.clk);
        install_rand(ctx);
      end
    join
    doubles++;
  endtask

  task zero_one_la(bit [7:0] ctx);
    jice_kl_status_e st;
    int unsigned     n0;
    env.key_op(KL_ZERO_ONE, ctx, KEY_128, '0, st);
    key_ops_done++;
    zero_ones++;
    // jobs of the context end with ST_NO_KEY until the next install: one posted at once, the
    // random traffic adds more. The install waits until a job posted after the response has
    // ended ST_NO_KEY on the zeroized state (at most ZeroWaitCycles more): behind the queues'
    // backlog at body-controller the job posted at once can otherwise read its context only
    // after the next install, and no job is decided by the zeroize side of the rule
    n0 = env.sb.no_key_after_zeroize;
    post_job(la_job($urandom_range(SpecNumQueues - 1), ctx, la_max_len), 1'b1);
    repeat ($urandom_range(2500, 300)) @(posedge env.rst_vif.clk);
    // (the traffic thread polls the completions meanwhile; the job's queue was rung)
    for (int unsigned t = 0; t < ZeroWaitCycles && env.sb.no_key_after_zeroize == n0; t++) begin
      @(posedge env.rst_vif.clk);
    end
    install_rand(ctx);
  endtask

  task zero_all();
    env.inline_key_op(KL_ZERO_ALL, '0, KEY_128, '0);
    key_ops_done++;
    zero_alls++;
    repeat ($urandom_range(1500, 200)) @(posedge env.rst_vif.clk);
    foreach (la_ctx[i]) install_rand(la_ctx[i]);
    foreach (inl_ctx[i]) new_sa(inl_ctx[i]);
  endtask

  task rotate_inline();
    bit [7:0] c;
    c = inl_ctx[$urandom_range(inl_ctx.size()-1)];
    if ($urandom_range(3) == 0) begin
      zeroize_sa(c);
      key_ops_done++;
      repeat ($urandom_range(800, 100)) @(posedge env.rst_vif.clk);
    end
    new_sa(c);
  endtask

  // Each operation once under traffic, then at random until the jobs are posted
  task rotate();
    repeat (3000) @(posedge env.rst_vif.clk);
    foreach (la_ctx[i]) begin
      if (i < 3) begin
        // one install of each built size, in turn
        jice_key_size_e ks;
        ks = jice_key_size_e'(i);
        if (SpecAesKeySizes[i]) begin
          env.install(la_ctx[i], ks, jice_env::rand_key(ks));
          key_ops_done++;
        end
        repeat ($urandom_range(1500, 400)) @(posedge env.rst_vif.clk);
      end
    end
    zero_one_la(any_la_ctx());
    double_install(any_la_ctx());
    zero_all();
    rotate_inline();
    while (!la_stop) begin
      int unsigned p;
      repeat ($urandom_range(3000, 300)) @(posedge env.rst_vif.clk);
      if (la_stop) break;
      p = $urandom_range(99);
      if (p < 40) install_rand(any_la_ctx());
      else if (p < 52) double_install(any_la_ctx());
      else if (p < 67) zero_one_la(any_la_ctx());
      else if (p < 72) zero_all();
      else rotate_inline();
    end
    rot_done = 1'b1;
  endtask

endclass : jice_test_keys_rotate
