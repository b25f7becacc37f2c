// Scheduler measurements shared by top_wrr and top_perf, on jobs built by a test's helpers.
//   wrr_shares: every queue's share of jobs under saturation against its WRR weight. Each queue
//     gets (rounds + 4) x weight short jobs (16 bytes of text, no AAD), all posted before the
//     doorbells; the completion records are put in time order and the window of `rounds` full
//     rounds after the first two is counted. A queue must still hold more than PrefetchDepth jobs
//     at the window's end (saturation), else the measurement fails. PERF INFO line per queue:
//     measured share, expected share weight / sum of weights.
//   gather_rate: 64-byte jobs with 16 bytes of AAD in the gather form (one entry per list), a
//     different context on every job, on every queue; with `mixed`, every other job compact.
//     PERF INFO line: cycles per job between completion record writes in steady state.
class jice_sched_probe;

  // One completion: its record write cycle and queue, as one sortable key
  static function longint unsigned cpl_key(longint unsigned cycle, int unsigned q);
    return (cycle << 4) | longint'(q);
  endfunction

  // Ring every doorbell, then poll until every posted job has completed, keeping the record
  // write cycle of every completion with its queue (the scoreboard checks every record)
  static task wait_all_timed(jice_env env, ref longint unsigned keys[$]);
    int unsigned idle;
    idle = 0;
    foreach (env.sw.qs[q]) if (env.sw.qs[q].enabled) env.sw.doorbell(q);
    while (env.sb.outstanding() != 0) begin
      int unsigned got;
      got = 0;
      foreach (env.sw.qs[q]) begin
        if (env.sw.qs[q].enabled && env.sw.qs[q].cpl_seen != env.sw.qs[q].prod) begin
          int unsigned n_old;
          int unsigned n;
          n_old = env.sb.cpl_cycles.size();
          env.sw.poll(q, n);
          got += n;
          for (int unsigned k = n_old; k < env.sb.cpl_cycles.size(); k++) begin
            keys.push_back(cpl_key(env.sb.cpl_cycles[k], q));
          end
        end
      end
      if (got == 0) begin
        repeat (env.sw.poll_gap) @(env.sw.vif.cb);
        idle += env.sw.poll_gap + 8;
        if (idle > env.sw.wait_timeout) begin
          jice_env_report::error($sformatf(
                                 "%0d jobs did not complete within %0d APB cycles",
                                 env.sb.outstanding(),
                                 env.sw.wait_timeout
                                 ));
          env.sw.report_queues();
          return;
        end
      end else begin
        idle = 0;
      end
    end
  endtask

  // Context 0 holds a key (the jobs of the share measurement use it)
  static task key_on(jice_env env, bit [7:0] ctx);
    jice_key_size_e ks;
    if (env.ctxs.installed[ctx]) return;
    ks = SpecAesKeySizes[0] ? KEY_128 : KEY_256;
    env.install(ctx, ks, jice_env::rand_key(ks));
  endtask

  // Shares of queues 0..weights.size()-1 with the given weights; check: a ratio of measured to
  // expected share outside 0.95..1.05 is an error. ok: measured, saturated and (with check)
  // within the bound.
  static task wrr_shares(jice_test_base t, int unsigned weights[$], int unsigned rounds, bit check,
                         output bit ok);
    jice_env         env;
    int unsigned     nq;
    int unsigned     sum_w;
    int unsigned     max_w;
    int unsigned     ring_log2;
    int unsigned     posted   [SpecNumQueues];
    int unsigned     in_win   [SpecNumQueues];
    int unsigned     by_end   [SpecNumQueues];
    longint unsigned keys     [$];
    int unsigned     lo;
    int unsigned     hi;
    env   = t.env;
    nq    = weights.size();
    sum_w = 0;
    max_w = 0;
    ok    = 1'b0;
    foreach (weights[q]) begin
      sum_w += weights[q];
      if (weights[q] > max_w) max_w = weights[q];
    end
    ring_log2 = $clog2((rounds + 4) * max_w + 1);
    if (ring_log2 < 4) ring_log2 = 4;
    key_on(env, 8'd0);
    for (int unsigned q = 0; q < nq; q++) begin
      env.sw.setup_queue(q, ring_log2, weights[q]);
      posted[q] = (rounds + 4) * weights[q];
      in_win[q] = 0;
      by_end[q] = 0;
    end
    for (int unsigned q = 0; q < nq; q++) begin
      for (int unsigned i = 0; i < posted[q]; i++) begin
        jice_job j;
        j         = t.new_job(q, 8'd0, 1'b0, 12, 0, 16, 16);
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
      end
    end
    env.sb.perf_clear();
    wait_all_timed(env, keys);
    keys.sort();
    lo = 2 * sum_w;
    hi = lo + rounds * sum_w;
    if (keys.size() < hi) begin
      jice_env_report::error($sformatf(
                             "WRR shares: %0d completions measured, %0d needed", keys.size(), hi));
      return;
    end
    for (int unsigned k = 0; k < hi; k++) begin
      int unsigned q;
      q = int'(keys[k] & 64'hf);
      by_end[q]++;
      if (k >= lo) in_win[q]++;
    end
    ok = 1'b1;
    for (int unsigned q = 0; q < nq; q++) begin
      real share;
      real expect_share;
      real ratio;
      share        = real'(in_win[q]) / real'(hi - lo);
      expect_share = real'(weights[q]) / real'(sum_w);
      ratio        = share / expect_share;
      $display("PERF wrr_share_q%0d %0.4f %0.4f INFO (weight %0d of %0d, %0d of %0d jobs)", q,
               share, expect_share, weights[q], sum_w, in_win[q], hi - lo);
      if (by_end[q] + SpecPrefetchDepth >= posted[q]) begin
        jice_env_report::error($sformatf(
                               "WRR shares: queue %0d out of jobs in the window (%0d of %0d done)",
                               q,
                               by_end[q],
                               posted[q]
                               ));
        ok = 1'b0;
      end
      if (check && (ratio < 0.95 || ratio > 1.05)) begin
        jice_env_report::error($sformatf(
                               "WRR: queue %0d (weight %0d) share %0.4f, expected %0.4f within 5%%",
                               q,
                               weights[q],
                               share,
                               expect_share
                               ));
        ok = 1'b0;
      end
    end
    jice_env_report::info($sformatf(
                          "WRR shares: window of %0d jobs in cycles %0d..%0d, %0.2f cycles per job",
                          hi - lo,
                          keys[lo] >> 4,
                          keys[hi-1] >> 4,
                          real'((keys[hi-1] >> 4) - (keys[lo] >> 4)) / real'(hi - lo - 1)
                          ));
  endtask

  // Cycles per job of 64-byte gather jobs (16 bytes of AAD, one list entry each) on queues
  // 0..nq-1, per_q jobs per queue, contexts 0..nctx-1 in turn; mixed: every other job compact
  static task gather_rate(jice_test_base t, int unsigned nq, int unsigned per_q, int unsigned nctx,
                          bit mixed, string name);
    jice_env         env;
    longint unsigned c[$];
    int unsigned     n;
    int unsigned     lo;
    int unsigned     hi;
    real             cpj;
    env = t.env;
    for (int unsigned k = 0; k < nctx; k++) key_on(env, 8'(k));
    n = 0;
    for (int unsigned i = 0; i < per_q; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        bit      gather;
        gather = !mixed || (n % 2 == 0);
        j = t.new_job(q, 8'(n % nctx), 1'b0, 12, 16, 64, 16, 1'b0, gather);
        if (gather) begin
          j.aad_segs  = '{16};
          j.text_segs = '{64};
          j.out_segs  = '{64};
        end
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
        n++;
      end
    end
    env.sb.perf_clear();
    env.sw.wait_all();
    c = env.sb.cpl_cycles;
    c.sort();
    if (c.size() < 16) begin
      jice_env_report::error($sformatf("%s: too few completions measured", name));
      return;
    end
    // steady state: leave out the first quarter (doorbells, ramp) and the last tenth
    lo  = c.size() / 4;
    hi  = c.size() - c.size() / 10 - 1;
    cpj = real'(c[hi] - c[lo]) / real'(hi - lo);
    $display(
      "PERF %s %0.3f - INFO (cycles/job; 64-byte text, 16-byte AAD, %s, %0d jobs on %0d queues)",
      name, cpj, mixed ? "gather and compact in turn" : "gather lists of one entry", n, nq);
  endtask

endclass : jice_sched_probe
