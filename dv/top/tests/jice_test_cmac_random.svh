// top_cmac_random: random AES-CMAC jobs mixed with random GCM and GMAC jobs on every queue but
// the last, with random backpressure and memory latency: every message form and MAC length,
// generate and verify (some forged), compact and gather, AES-128, -192 and -256 where built, bus
// errors at every phase a job has (one job in eight), and a rotation thread that installs new
// keys with every POLICY mode (GCM only, GCM and CMAC, CMAC only) on contexts in use, so that a
// job may end with ST_POLICY when its key changes mode (the scoreboard admits the outcome of
// each key version a job may read). Meanwhile the last queue is stopped and flushed again and
// again with batches of CMAC and GCM jobs on it (register map, "Access details": FLUSH with
// ENABLE = 0): the jobs it had taken must complete as the model predicts, the others must leave
// no trace, and the queue must run the next jobs. At the end the interrupt bits match the
// completions and the engine is idle. +jobs=N sets the random jobs, +flush_rounds=N the rounds.
class jice_test_cmac_random extends jice_test_cmac_base;

  int unsigned n_jobs;
  int unsigned n_rounds;
  int unsigned n_ctx;
  int unsigned fq;  // the queue that is flushed
  int unsigned n_cmac;
  int unsigned n_gcm;
  int unsigned rotations;
  int unsigned err_count;
  bit          done;
  bit          rot_stopped;
  bit          flush_done;

  function new(jice_env env);
    super.new("top_cmac_random", env);
    n_jobs   = 300;
    n_rounds = 6;
    n_ctx    = (SpecNumContexts < 12) ? SpecNumContexts : 12;
    void'($value$plusargs("jobs=%d", n_jobs));
    void'($value$plusargs("flush_rounds=%d", n_rounds));
    max_cycles = 20_000 * longint'(n_jobs) + 200_000 * longint'(n_rounds);
  endfunction

  // A key of a random built size with a random mode, mostly both
  task install_random(bit [7:0] c);
    jice_key_size_e           ks;
    jice_ref_spec::mode_use_t m;
    int unsigned              pick;
    ks   = jice_env::rand_key_size();
    pick = $urandom_range(9);
    m    = (pick < 6) ? jice_ref_spec::UseBoth :
           (pick < 8) ? jice_ref_spec::UseCmacOnly : jice_ref_spec::UseGcmOnly;
    install_modes(c, ks, jice_env::rand_key(ks), m);
  endtask

  function jice_job any_job(int unsigned nq, int unsigned max_len);
    jice_job j;
    if ($urandom_range(1) == 0) begin
      j = rand_cmac_job(nq, n_ctx, max_len);
      n_cmac++;
    end else begin
      j = rand_job(nq, n_ctx, max_len);
      n_gcm++;
    end
    return j;
  endfunction

  virtual task body();
    fq = SpecNumQueues - 1;
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(60, 70);
    env.apb.idle_pct = 10;
    for (int unsigned c = 0; c < n_ctx; c++) begin
      jice_key_size_e ks;
      ks = jice_env::rand_key_size();
      install_modes(8'(c), ks, jice_env::rand_key(ks), jice_ref_spec::UseBoth);
    end
    n_cmac      = 0;
    n_gcm       = 0;
    rotations   = 0;
    err_count   = 0;
    done        = 1'b0;
    rot_stopped = 1'b0;
    flush_done  = 1'b0;
    fork
      rotate_keys();
      flush_rounds();
    join_none
    for (int unsigned i = 0; i < n_jobs; i++) begin
      jice_job         j;
      jice_err_phase_e p;
      jice_status_e    st;
      // verify jobs take their expected MAC from the key as posted; a rotation may change it
      j = any_job((fq == 0) ? 1 : fq, 4096);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      p = ERR_NONE;
      if ($urandom_range(7) == 0) p = cmac_rand_error(j);
      if (p != ERR_NONE) begin
        err_count++;
        post_err(j, p);
      end else begin
        env.sw.post(j);
      end
      if ($urandom_range(2) == 0) env.sw.doorbell(j.q);
      if ($urandom_range(5) == 0) begin
        for (int unsigned q = 0; q < ((fq == 0) ? 1 : fq); q++) begin
          int unsigned got;
          env.sw.doorbell(q);
          env.sw.poll(q, got);
        end
      end
    end
    for (int unsigned q = 0; q < ((fq == 0) ? 1 : fq); q++) drain(q);
    done = 1'b1;
    wait (rot_stopped && flush_done);
    env.sw.wait_all();
    env.sw.check_irq();
    jice_env_report::info($sformatf(
                          {
                            "top_cmac_random: %0d CMAC and %0d GCM jobs, %0d with bus errors, ",
                            "%0d key installs under traffic, %0d flush rounds"
                          },
                          n_cmac,
                          n_gcm,
                          err_count,
                          rotations,
                          n_rounds
                          ));
    check_engine_idle("top_cmac_random");
  endtask

  // New keys with random modes on contexts in use, every few thousand cycles
  task rotate_keys();
    while (!done) begin
      repeat ($urandom_range(6000, 1500)) @(posedge env.rst_vif.clk);
      if (done) break;
      install_random(8'($urandom_range(n_ctx - 1)));
      rotations++;
    end
    rot_stopped = 1'b1;
  endtask

  // Flush rounds on the last queue (none with a single queue: body-controller has two)
  task flush_rounds();
    if (fq == 0) begin
      flush_done = 1'b1;
      return;
    end
    for (int unsigned r = 0; r < n_rounds; r++) begin
      int unsigned n;
      n = (r == 1) ? 0 : $urandom_range(10, 3);
      for (int unsigned i = 0; i < n && env.sw.space(fq) != 0; i++) begin
        jice_job j;
        j   = any_job(1, ($urandom_range(2) == 0) ? 4000 : 500);
        j.q = fq;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
      end
      env.sw.doorbell(fq);
      repeat ($urandom_range(3000)) @(posedge env.rst_vif.clk);
      env.sw.flush_queue(fq, $urandom_range(4, 1));
      for (int unsigned i = 0; i < 2; i++) begin
        jice_job j;
        j   = any_job(1, 300);
        j.q = fq;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
      end
      drain(fq);
    end
    flush_done = 1'b1;
  endtask

endclass : jice_test_cmac_random
