// top_perf: the zonal-gateway performance targets against a memory with a fixed 50-cycle read
// latency and no backpressure. One line per target: PERF <name> <measured> <target> MET|MISSED.
//   (a) AES-256-GCM, 4 KiB text and 32 bytes of AAD per job, 16 jobs back to back across the
//       queues: output W beats per cycle from the first to the last output beat, >= 0.92
//   (b) 64 bytes of text and 16 of AAD per job, a different context (key) on every job, eight
//       queues: cycles per job between completion record writes in steady state, <= 10
//   (c) inline first ingress beat to first egress beat with AES-256, <= 72: not measurable, the
//       inline port is not built (MISSED)
//   (d) inline ICV within 16 cycles of the last payload beat: not measurable (MISSED); the
//       look-aside analogue, tag write AW after the job's last output W beat, is printed as an
//       information line
// The test passes when (a), (b) and the look-aside line could be measured; a MISSED target is
// reported, not failed.
class jice_test_perf extends jice_test_base;

  function new(jice_env env);
    super.new("top_perf", env);
    max_cycles = 1_000_000;
  endfunction

  static function void perf_line(string name, real measured, real target, bit higher_better,
                                 string unit);
    bit met;
    met = higher_better ? (measured >= target) : (measured <= target);
    $display("PERF %s %0.3f %0.3f %s (%s)", name, measured, target, jice_env_report::pick(
             met, "MET", "MISSED"), unit);
  endfunction

  virtual task body();
    int unsigned nq;
    nq = NumQueues;
    bring_up(nq, 6);
    env.slv.set_ideal(50);
    env.kl.rsp_ready_pct = 100;
    throughput(nq);
    key_change(nq);
    $display("PERF inline_first_beat_latency n/a 72 MISSED (inline port not built)");
    $display("PERF inline_icv_after_last_beat n/a 16 MISSED (inline port not built)");
  endtask

  // (a) and the look-aside tag line
  task throughput(int unsigned nq);
    real beats_per_cycle;
    longint tmax;
    real    tmean;
    env.install(8'd0, KEY_256, jice_env::rand_key(KEY_256));
    for (int unsigned i = 0; i < 16; i++) begin
      jice_job j;
      j         = new_job(i % nq, 8'd0, 1'b0, 12, 32, 4096, 16);
      j.aligned = 1'b1;
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sb.perf_clear();
    env.sw.wait_all();
    if (env.sb.out_beats == 0 || env.sb.out_last <= env.sb.out_first) begin
      jice_env_report::error("throughput: no output beats measured");
      $display("PERF aes256_4k_output_beats_per_cycle n/a 0.92 MISSED (not measured)");
      return;
    end
    beats_per_cycle = real'(env.sb.out_beats) / real'(env.sb.out_last - env.sb.out_first + 1);
    jice_env_report::info($sformatf(
                          "throughput: %0d output beats in cycles %0d..%0d",
                          env.sb.out_beats,
                          env.sb.out_first,
                          env.sb.out_last
                          ));
    perf_line("aes256_4k_output_beats_per_cycle", beats_per_cycle, 0.92, 1'b1, "beats/cycle");
    if (env.sb.tag_after_out.size() == 0) begin
      jice_env_report::error("no tag write measured after output");
      return;
    end
    tmax  = env.sb.tag_after_out[0];
    tmean = 0.0;
    foreach (env.sb.tag_after_out[k]) begin
      if (env.sb.tag_after_out[k] > tmax) tmax = env.sb.tag_after_out[k];
      tmean += real'(env.sb.tag_after_out[k]);
    end
    tmean = tmean / env.sb.tag_after_out.size();
    $display("PERF lookaside_tag_aw_after_last_output_w %0d 16 INFO (%s; mean %0.1f over %0d jobs)",
             tmax, "look-aside, not the inline ICV target", tmean, env.sb.tag_after_out.size());
  endtask

  // (b) key change on every job
  task key_change(int unsigned nq);
    int unsigned     per_q;
    int unsigned     n;
    longint unsigned t[$];
    int unsigned     lo;
    int unsigned     hi;
    real             cpj;
    per_q = 40;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      jice_key_size_e ks;
      ks = jice_key_size_e'(c % 3);
      if (!AesKeySizes[c%3]) ks = KEY_128;
      env.install(8'(c), ks, jice_env::rand_key(ks));
    end
    n = 0;
    for (int unsigned i = 0; i < per_q; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        j         = new_job(q, 8'(n % NumContexts), 1'b0, 12, 16, 64, 16);
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
        n++;
      end
    end
    env.sb.perf_clear();
    env.sw.wait_all();
    t = env.sb.cpl_cycles;
    t.sort();
    if (t.size() < 16) begin
      jice_env_report::error("key change: too few completions measured");
      $display("PERF key_change_cycles_per_job n/a 10 MISSED (not measured)");
      return;
    end
    // steady state: leave out the first quarter (doorbells, ramp) and the last tenth
    lo  = t.size() / 4;
    hi  = t.size() - t.size() / 10 - 1;
    cpj = real'(t[hi] - t[lo]) / real'(hi - lo);
    jice_env_report::info($sformatf(
                          "key change: %0d jobs, completions %0d..%0d, steady %0d..%0d",
                          t.size(),
                          t[0],
                          t[$],
                          t[lo],
                          t[hi]
                          ));
    perf_line("key_change_cycles_per_job", cpj, 10.0, 1'b0, "cycles/job");
  endtask

endclass : jice_test_perf
