// top_random: a few hundred random jobs on a fixed seed across every queue, key size, IV length
// 1..64, AAD and text of 0..9 KiB (mostly short), every tag length, compact and gather, with
// random backpressure on every AXI4 channel and random memory latency. A second thread rotates
// keys: it installs a new key on a context while jobs of other queues (and of that context) run;
// the scoreboard accepts for each job only an outcome computed entirely with one key state.
class jice_test_random extends jice_test_base;

  int unsigned n_jobs;
  int unsigned n_ctx;
  int unsigned rotations;  // key installs done under traffic
  bit          done;  // every job completed: the rotation thread stops
  bit          rot_stopped;

  function new(jice_env env);
    super.new("top_random", env);
    n_jobs     = 300;
    // contexts of this configuration only (body-controller has 16)
    n_ctx      = (SpecNumContexts < 24) ? SpecNumContexts : 24;
    rotations  = 0;
    void'($value$plusargs("jobs=%d", n_jobs));
    max_cycles = 10_000 * longint'(n_jobs);
  endfunction

  virtual task body();
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(60, 70);
    env.apb.idle_pct = 10;
    install_keys(n_ctx);
    done        = 1'b0;
    rot_stopped = 1'b0;
    fork
      rotate_keys();
    join_none
    for (int unsigned i = 0; i < n_jobs; i++) begin
      jice_job j;
      j = rand_job(SpecNumQueues, n_ctx);
      // a few contexts past NumContexts on purpose, where the CTX field can hold them
      if (SpecNumContexts < 256 && $urandom_range(99) < 3) begin
        j.ctx = 8'($urandom_range(255, SpecNumContexts));
        j.expect_status(ST_MALFORMED, MAL_CTX);
      end
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
      if ($urandom_range(3) == 0) env.sw.doorbell(j.q);
      if ($urandom_range(7) == 0) begin
        foreach (env.sw.qs[q]) begin
          int unsigned n;
          env.sw.doorbell(q);
          env.sw.poll(q, n);
        end
      end
    end
    env.sw.wait_all();
    done = 1'b1;
    wait (rot_stopped);
    env.sw.check_irq();
    jice_env_report::info(
      $sformatf(
      "top_random: %0d jobs (%0d with an IV solved for the %s", n_jobs, wrap_ivs, "counter wrap)"));
    jice_env_report::info($sformatf("top_random: %0d key installs under traffic", rotations));
  endtask

  // Install new keys (random sizes) on contexts in use, every few thousand cycles; the wait ends
  // as soon as every job has completed, so the end of the test does not wait out the gap
  task rotate_keys();
    while (!done) begin
      jice_key_size_e ks;
      bit [7:0]       c;
      for (int unsigned k = $urandom_range(6000, 1500); k != 0 && !done; k--) begin
        @(posedge env.rst_vif.clk);
      end
      if (done) break;
      c  = 8'($urandom_range(n_ctx - 1));
      ks = jice_env::rand_key_size();
      env.install(c, ks, jice_env::rand_key(ks));
      rotations++;
    end
    rot_stopped = 1'b1;
  endtask

endclass : jice_test_random
