// top_keys_hpow: key installs that land during the H-power computation (zonal-gateway).
//   1. Idle latencies: install of each built key size, zeroize one and zeroize all on an idle
//      engine with the response always taken, against the context store's table (install
//      LA + ceil(log2 q) LM + q + 7, zeroize one 7 cycles, zeroize all NumContexts + 6).
//   2. Jobs of the target context and of another context are posted and rung (long jobs, so
//      that they wait in the rings and in the engine), then the target context is installed
//      again; while the probe of the store shows the H-power state of that install, more jobs
//      of both contexts are posted; after the response, jobs of the target context must use the
//      new key (the scoreboard admits only the new version for jobs posted after the response,
//      only the old one for jobs completed before the request).
//   3. An install is offered while another install computes its H powers, on another context
//      and on the same context: the second request must wait in the port (taken only after the
//      first response), the responses come in request order with their own context, and jobs
//      posted after both responses use the second key of each context.
// The test fails when the probe never showed the H-power state with jobs of the context and of
// another context outstanding, or with the second request waiting in the port.
class jice_test_keys_hpow extends jice_test_keys_base;

  // Idle response cycles of the context store's specification ("Cycles from request to
  // response"): zeroize one 7, zeroize all N + 6
  localparam int unsigned ZeroOneCycles = 7;
  localparam int unsigned ZeroAllExtraCycles = 6;
  // Install: LA + ceil(log2 q) LM + q + 7. LA, the lent AES slot latency, is the AES latency
  // ("AES pipeline", "Latency and throughput"; the lent result leaves with the AES output,
  // "Crypto core"): 4 * Nr of the largest built key size in the unrolled pipeline, 4 * Nr of the
  // installed key's size in an idle iterative unit; LM, the lent multiply latency, is the slot
  // register and the multiplier, L + 2 ("Crypto core", IV hash); q is the GHASH lanes.
  localparam int unsigned InstallExtraCycles = 7;
  localparam int unsigned AesStagesPerRound = 4;
  localparam int unsigned AesMaxRounds = SpecAesKeySizes[2] ? 14 : (SpecAesKeySizes[1] ? 12 : 10);
  localparam int unsigned LentMulCycles = SpecGhashMulStages + 2;
  localparam int unsigned HpowRounds = $clog2(SpecGhashLanes);

  // Rounds Nr of AES-128, -192 and -256 (FIPS 197), by key-size index
  function automatic int unsigned aes_rounds(int k);
    return 10 + 2 * k;
  endfunction

  function automatic int unsigned install_cycles(int k);
    int unsigned lent_aes_cycles;
    lent_aes_cycles = AesStagesPerRound * (SpecAesUnrolled ? AesMaxRounds : aes_rounds(k));
    return lent_aes_cycles + HpowRounds * LentMulCycles + SpecGhashLanes + InstallExtraCycles;
  endfunction

  bit seen_same;  // H-power state with jobs of the installed context outstanding
  bit seen_other;  // H-power state with jobs of other contexts outstanding
  bit seen_queued;  // H-power state with another request waiting in the port

  function new(jice_env env);
    super.new("top_keys_hpow", env);
    max_cycles = 3_000_000;
    seen_same  = 1'b0;
    seen_other = 1'b0;
    seen_queued = 1'b0;
  endfunction

  virtual task body();
    if (!ctx_probe_ok()) return;
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(50, 70);
    env.apb.idle_pct = 5;
    install_keys(8);
    idle_latencies();
    env.slv.set_random(50, 70);
    install_with_jobs(8'd1, 8'd2);
    install_with_jobs(8'd5, 8'd6);
    queued_install(8'd3, 8'd4);
    queued_install(8'd3, 8'd3);
    drain();
    if (!seen_same) begin
      jice_env_report::error(
        {name, ": never saw the H-power state with jobs of the context", " outstanding"});
    end
    if (!seen_other) begin
      jice_env_report::error(
        {name, ": never saw the H-power state with jobs of other", " contexts outstanding"});
    end
    if (!seen_queued) begin
      jice_env_report::error({
                             name,
                             ": never saw a request waiting in the port during the",
                             " H-power state of another install"
                             });
    end
    jice_env_report::info(
      $sformatf(
      "%s: %0d cycles in the H-power state, %0d jobs", name, jice_ctx_probe::hpow_cycles, la_posted
      ));
    check_windows();
  endtask

  // ---------------------------------------------------------------------------------------------
  // 1. Idle latencies (request transfer to response transfer, response always taken)
  // ---------------------------------------------------------------------------------------------
  task idle_op(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e ks, output longint unsigned lat);
    int unsigned     ticket;
    jice_kl_status_e st;
    bit [255:0]      key;
    key = jice_env::rand_key(ks);
    env.key_op_send(op, ctx, ks, key, ticket);
    env.key_op_wait(op, ctx, ks, key, ticket, st);
    lat = env.kl.rsp_cycle[ticket] - env.kl.take_cycle[ticket];
  endtask

  task idle_latencies();
    longint unsigned lat;
    int unsigned     keep;
    keep = env.kl.rsp_ready_pct;
    env.kl.rsp_ready_pct = 100;
    env.slv.set_ideal();
    for (int k = 0; k < 3; k++) begin
      if (SpecAesKeySizes[k]) begin
        // the zeroize of a spare context is not part of the measured install
        idle_install(8'd9, jice_key_size_e'(k), lat);
        jice_env_report::info(
          $sformatf("%s: idle install of %s: %0d cycles", name, jice_key_size_e'(k), lat));
        if (lat != install_cycles(k)) begin
          jice_env_report::error($sformatf(
                                 "%s: idle install of %s took %0d cycles, specified %0d",
                                 name,
                                 jice_key_size_e'(k),
                                 lat,
                                 install_cycles(
                                   k
                                 )
                                 ));
        end
      end
    end
    idle_op(KL_ZERO_ONE, 8'd9, KEY_128, lat);
    jice_env_report::info($sformatf("%s: idle zeroize one: %0d cycles", name, lat));
    if (lat != ZeroOneCycles) begin
      jice_env_report::error(
        $sformatf("%s: idle zeroize one took %0d cycles, specified %0d", name, lat, ZeroOneCycles));
    end
    idle_op(KL_ZERO_ALL, 8'd0, KEY_128, lat);
    jice_env_report::info($sformatf("%s: idle zeroize all: %0d cycles", name, lat));
    if (lat != SpecNumContexts + ZeroAllExtraCycles) begin
      jice_env_report::error($sformatf(
                             "%s: idle zeroize all took %0d cycles, specified %0d",
                             name,
                             lat,
                             SpecNumContexts + ZeroAllExtraCycles
                             ));
    end
    env.kl.rsp_ready_pct = keep;
    install_keys(8);
  endtask

  task idle_install(bit [7:0] ctx, jice_key_size_e ks, output longint unsigned lat);
    idle_op(KL_INSTALL, ctx, ks, lat);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Probe watch: the H-power state of an install of ctx, with what waits meanwhile
  // ---------------------------------------------------------------------------------------------
  // Wait until the store computes the H powers of an operation on ctx (error after limit cycles)
  task wait_hpow(bit [7:0] ctx, output bit ok, input int unsigned limit = 5000);
    ok = 1'b0;
    for (int unsigned n = 0; n < limit; n++) begin
      @(posedge env.rst_vif.clk);
      if (jice_ctx_probe::hpow && jice_ctx_probe::op_ctx == ctx) begin
        ok = 1'b1;
        return;
      end
    end
    jice_env_report::error(
      $sformatf(
      "%s: the store did not enter the H-power state of context %0d in %0d cycles", name, ctx, limit
      ));
  endtask

  // Sample the events of the H-power state of an install of ctx while it lasts
  task watch_hpow(bit [7:0] ctx);
    while (jice_ctx_probe::hpow && jice_ctx_probe::op_ctx == ctx) begin
      if (env.sb.outstanding_ctx(ctx) != 0 && !seen_same) begin
        seen_same = 1'b1;
        env.cov.sample_hpow(0);
      end
      if (env.sb.outstanding() > env.sb.outstanding_ctx(ctx) && !seen_other) begin
        seen_other = 1'b1;
        env.cov.sample_hpow(1);
      end
      if (env.kl_vif.req_valid && !env.kl_vif.req_ready && !seen_queued) begin
        seen_queued = 1'b1;
        env.cov.sample_hpow(2);
      end
      @(posedge env.rst_vif.clk);
    end
  endtask

  // Jobs on ctx (and other) over every queue, rung at once
  task post_batch(bit [7:0] ctx, int unsigned n, int unsigned max_len);
    for (int unsigned i = 0; i < n; i++) begin
      jice_job j;
      j = la_job(i % SpecNumQueues, ctx, max_len);
      post_job(j, 1'b0);
    end
  endtask

  task ring_all();
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // 2. Install of target while its jobs and those of other wait
  // ---------------------------------------------------------------------------------------------
  task install_with_jobs(bit [7:0] target, bit [7:0] other);
    int unsigned     ticket;
    jice_kl_status_e st;
    jice_key_size_e  ks;
    bit [255:0]      key;
    bit              ok;
    // a backlog of long jobs on both contexts, rung before the install
    post_batch(target, 2 * SpecNumQueues, 4096);
    post_batch(other, 2 * SpecNumQueues, 4096);
    ring_all();
    repeat (200) @(posedge env.rst_vif.clk);
    ks  = jice_env::rand_key_size();
    key = jice_env::rand_key(ks);
    env.key_op_send(KL_INSTALL, target, ks, key, ticket);
    wait_hpow(target, ok);
    if (ok) begin
      // more jobs of both contexts while the powers are computed (no simulation time passes)
      post_batch(target, SpecNumQueues, 256);
      post_batch(other, SpecNumQueues, 256);
      fork
        watch_hpow(target);
        ring_all();
      join
    end
    env.key_op_wait(KL_INSTALL, target, ks, key, ticket, st);
    // after the response: the new key only
    post_batch(target, SpecNumQueues, 512);
    ring_all();
    env.sw.wait_all();
  endtask

  // ---------------------------------------------------------------------------------------------
  // 3. An install offered while another computes its H powers
  // ---------------------------------------------------------------------------------------------
  task queued_install(bit [7:0] first, bit [7:0] second);
    int unsigned     t1;
    int unsigned     t2;
    jice_kl_status_e st;
    jice_key_size_e  ks1;
    jice_key_size_e  ks2;
    bit [255:0]      k1;
    bit [255:0]      k2;
    bit              ok;
    post_batch(first, 2 * SpecNumQueues, 2048);
    post_batch(second, SpecNumQueues, 2048);
    ring_all();
    repeat (100) @(posedge env.rst_vif.clk);
    ks1 = jice_env::rand_key_size();
    ks2 = jice_env::rand_key_size();
    k1  = jice_env::rand_key(ks1);
    k2  = jice_env::rand_key(ks2);
    env.key_op_send(KL_INSTALL, first, ks1, k1, t1);
    wait_hpow(first, ok);
    fork
      env.key_op_send(KL_INSTALL, second, ks2, k2, t2);
      if (ok) watch_hpow(first);
    join
    env.key_op_wait(KL_INSTALL, first, ks1, k1, t1, st);
    env.key_op_wait(KL_INSTALL, second, ks2, k2, t2, st);
    if (env.kl.take_cycle[t2] <= env.kl.rsp_cycle[t1]) begin
      jice_env_report::error($sformatf(
                             "%s: the second install (context %0d) was taken in cycle %0d, %s %0d",
                             name,
                             second,
                             env.kl.take_cycle[t2],
                             "before the response of the first in cycle",
                             env.kl.rsp_cycle[t1]
                             ));
    end
    if (env.kl.rsp_cycle[t2] <= env.kl.rsp_cycle[t1]) begin
      jice_env_report::error($sformatf("%s: the responses came out of request order", name));
    end
    // both contexts with their last key only
    post_batch(first, SpecNumQueues, 512);
    post_batch(second, SpecNumQueues, 512);
    ring_all();
    env.sw.wait_all();
  endtask

endclass : jice_test_keys_hpow
