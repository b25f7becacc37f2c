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
// completions and the engine is idle. Progress watchdog: a queue (other than the flushed one)
// with rung jobs outstanding must see its next completion record in memory within
// StallCycles core cycles (found by its PHASE bit, without a register read); the longest wait
// of any queue and the longest gap without a write burst while the formatter holds a job are
// printed. +jobs=N sets the random jobs, +flush_rounds=N the rounds.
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
  // Longest message of the test
  localparam int unsigned MaxMsgBytes = 4096;
  // Bound of a queue's wait for its next completion: results leave in job order, so a job waits
  // for the jobs ahead of it in the engine (at most MaxJobs); their CMAC messages chain side by
  // side, so the wait is about the longest of them chained alone (one block per AES latency, at
  // most 57 cycles with the cycle of re-issue: 257 x 57 = 14,649 cycles for 4 KiB) plus the
  // reads of the jobs ahead (32 x 4 KiB at 0.7 beats per cycle: about 11,700 cycles). Three
  // times the longest chain covers both with margin; messages chained one after another (each
  // job's wait the sum of the chains ahead of it) exceed it.
  localparam int unsigned StallCycles = 3 * (MaxMsgBytes / 16 + 1) * 57;
  longint unsigned gap_max;  // longest gap without a write burst while a job was held
  longint unsigned gap_max_end;  // cycle at which it ended
  longint unsigned wait_max;  // longest wait of a queue for its next completion
  int unsigned     wait_max_q;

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
    gap_max     = 0;
    gap_max_end = 0;
    wait_max    = 0;
    wait_max_q  = 0;
    fork
      rotate_keys();
      flush_rounds();
      progress_watch();
    join_none
    for (int unsigned i = 0; i < n_jobs; i++) begin
      jice_job         j;
      jice_err_phase_e p;
      jice_status_e    st;
      // verify jobs take their expected MAC from the key as posted; a rotation may change it
      j = any_job((fq == 0) ? 1 : fq, MaxMsgBytes);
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
    jice_env_report::info($sformatf(
                          {
                            "top_cmac_random: longest wait of a queue for its next completion: ",
                            "%0d cycles (queue %0d, limit %0d); longest gap without a write ",
                            "burst while a job was held: %0d cycles (ending at cycle %0d)"
                          },
                          wait_max,
                          wait_max_q,
                          StallCycles,
                          gap_max,
                          gap_max_end
                          ));
    check_engine_idle("top_cmac_random");
  endtask

  // Progress watchdog (see the header), checked every WatchStep cycles
  localparam int unsigned WatchStep = 64;
  task progress_watch();
    bit              [15:0] seen    [SpecNumQueues];  // records found in memory per queue
    longint unsigned        waited  [SpecNumQueues];
    bit                     reported[SpecNumQueues];
    longint unsigned        last_wr;
    longint unsigned        since;
    if (!jice_test_idle_probe::present) begin
      jice_env_report::error("top_cmac_random: the idle probe is not in the build: no watchdog");
      return;
    end
    foreach (seen[q]) begin
      seen[q]     = env.sw.qs[q].cpl_seen;
      waited[q]   = 0;
      reported[q] = 1'b0;
    end
    last_wr = env.slv.wr_bursts;
    since   = 0;
    while (!(done && rot_stopped && flush_done)) begin
      repeat (WatchStep) @(posedge env.rst_vif.clk);
      // no write burst while the formatter holds a job (information)
      if (env.slv.wr_bursts != last_wr || jice_test_idle_probe::fmt_idle) begin
        last_wr = env.slv.wr_bursts;
        since   = 0;
      end else begin
        since += WatchStep;
        if (since > gap_max) begin
          gap_max     = since;
          gap_max_end = env.slv.now;
        end
      end
      for (int unsigned q = 0; q < fq; q++) begin
        bit progress;
        progress = 1'b0;
        // the software may have taken records the scan has not (a failed record write)
        if (16'(env.sw.qs[q].cpl_seen - seen[q]) != 0 &&
            16'(env.sw.qs[q].cpl_seen - seen[q]) <= 16'(env.sw.qs[q].rung - seen[q])) begin
          seen[q]  = env.sw.qs[q].cpl_seen;
          progress = 1'b1;
        end
        // the newest record with its new PHASE: the records before it are written too, or their
        // write failed (ST_WR_ERR: the slot keeps its stale content)
        for (bit [15:0] k = seen[q]; k != env.sw.qs[q].rung; k++) begin
          longint unsigned slot;
          jice_ref_bytes_t rec;
          bit              ph;  // the slot's PHASE bit
          slot = longint'(k) & ((64'd1 << env.sw.qs[q].ring_log2) - 1);
          rec  = env.mem.read_bytes(env.sw.qs[q].cbase + slot * CplBytes, CplBytes);
          ph   = rec[jice_ref_spec::CplPhaseBit/8][jice_ref_spec::CplPhaseBit%8];
          if (ph == env.sw.phase_of(q, k)) begin
            seen[q]  = k + 1'b1;
            progress = 1'b1;
          end
        end
        if (progress || seen[q] == env.sw.qs[q].rung) begin
          waited[q] = 0;
          continue;
        end
        waited[q] += WatchStep;
        if (waited[q] > wait_max) begin
          wait_max   = waited[q];
          wait_max_q = q;
        end
        if (waited[q] >= StallCycles && !reported[q]) begin
          reported[q] = 1'b1;
          jice_env_report::error($sformatf(
                                 {
                                   "top_cmac_random: queue %0d has waited %0d cycles for its ",
                                   "next completion (record %0d, doorbell %0d; busy:%s)"
                                 },
                                 q,
                                 waited[q],
                                 seen[q],
                                 env.sw.qs[q].rung,
                                 jice_test_idle_probe::busy_units()
                                 ));
        end
      end
    end
  endtask

  // New keys with random modes on contexts in use, every few thousand cycles; the wait ends as
  // soon as the jobs are done, so the end of the test does not wait out the gap
  task rotate_keys();
    while (!done) begin
      for (int unsigned k = $urandom_range(6000, 1500); k != 0 && !done; k--) begin
        @(posedge env.rst_vif.clk);
      end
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
