// top_flush: the last queue is stopped and flushed again and again while every other queue runs
// random traffic (register map, "Access details": FLUSH with ENABLE = 0).
//
// Each round posts a batch of jobs of mixed lengths to the flushed queue (some with a read or
// write error injected), rings its doorbell, waits a random time and flushes it: Q_STATUS.FLUSHED
// must rise, Q_STATUS.BUSY must be clear and Q_CONS and Q_CPL must equal PROD; the jobs the
// engine had taken must have their completion records, checked against the reference model,
// and the others must have left no trace (no output, tag or record write, guards intact). The
// queue is enabled again (FLUSHED clears) and must run the next jobs. One round flushes a queue
// with nothing posted. Meanwhile a second thread posts random jobs to the other queues (errors
// on some of them, completion record writes included) and polls only those queues, so every job
// of theirs is checked as it completes. At the end ERR_INFO names one of the error jobs, the
// interrupt bits match the completions and the engine is idle. +flush_rounds=N sets the rounds.
class jice_test_flush extends jice_test_err_base;

  int unsigned n_rounds;
  int unsigned n_ctx;
  int unsigned fq;  // the queue that is flushed
  bit          stop;
  bit          traffic_done;
  int unsigned traffic_jobs;
  int unsigned taken;  // jobs of the flushed queue that completed across a flush

  function new(jice_env env);
    super.new("top_flush", env);
    n_rounds = 10;
    n_ctx    = 6;
    void'($value$plusargs("flush_rounds=%d", n_rounds));
    max_cycles = 400_000 + 150_000 * longint'(n_rounds);
  endfunction

  virtual task body();
    int unsigned dropped_before;
    string       msg;
    fq = SpecNumQueues - 1;
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(40, 75);
    install_keys(n_ctx);
    stop           = 1'b0;
    traffic_done   = 1'b0;
    traffic_jobs   = 0;
    taken          = 0;
    dropped_before = env.sb.dropped;
    fork
      traffic();
    join_none
    for (int unsigned r = 0; r < n_rounds; r++) flush_round(r);
    stop = 1'b1;
    wait (traffic_done);
    env.sw.wait_all();
    check_err_info_any("flush with traffic");
    env.sw.check_irq();
    msg = $sformatf(
      "top_flush: %0d rounds, %0d jobs taken and %0d dropped by the flushes",
      n_rounds,
      taken,
      env.sb.dropped - dropped_before
    );
    jice_env_report::info($sformatf("%s, %0d jobs on the other queues", msg, traffic_jobs));
    if (taken == 0 || env.sb.dropped == dropped_before) begin
      jice_env_report::error("the flushes never caught both taken and dropped jobs");
    end
    jice_env_report::info(env.slv.stall_report());
    check_engine_idle("top_flush");
  endtask

  // One round on the flushed queue: a batch, a random wait, the flush, then two jobs that must
  // run after the queue is enabled again
  task flush_round(int unsigned r);
    int unsigned n;
    int unsigned dropped_at;
    int unsigned weight;
    n      = (r == 1) ? 0 : $urandom_range(12, 3);
    weight = $urandom_range(4, 1);
    jice_env_report::info($sformatf("flush round %0d: %0d jobs on queue %0d", r, n, fq));
    for (int unsigned i = 0; i < n && env.sw.space(fq) != 0; i++) begin
      jice_job j;
      j   = rand_job(1, n_ctx, ($urandom_range(2) == 0) ? 6000 : 600);
      j.q = fq;
      j.build(env.mem, env.alloc);
      if ($urandom_range(4) == 0) post_flushed_err(j);
      else env.sw.post(j);
    end
    env.sw.doorbell(fq);
    repeat ($urandom_range(3000)) @(posedge env.rst_vif.clk);
    dropped_at = env.sb.dropped;
    env.sw.flush_queue(fq, weight);
    taken += n - (env.sb.dropped - dropped_at);
    for (int unsigned i = 0; i < 2; i++) begin
      jice_job j;
      j   = rand_job(1, n_ctx, 400);
      j.q = fq;
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    drain_queue(fq);
  endtask

  // An error job on the flushed queue: any phase but the completion record write, whose stale
  // slot would read as a job the flush dropped
  task post_flushed_err(jice_job j);
    jice_err_phase_e p;
    jice_status_e    st;
    bit              ok;
    int unsigned     pos;
    bit [1:0]        resp;
    int unsigned     list_sel;
    ok = 1'b0;
    while (!ok) begin
      p  = jice_err_phase_e'($urandom_range(8, 1));
      ok = phase_applies(j, p);
    end
    pos      = $urandom_range(2);
    resp     = $urandom_range(1) ? jice_ref_spec::AxiRespSlv : jice_ref_spec::AxiRespDec;
    list_sel = $urandom_range(2);
    void'(inject(j, p, pos, resp, list_sel));
    if (phase_intent(p, st)) j.expect_status(st);
    post_err(j, p);
  endtask

  // Random jobs on every queue but the flushed one, polled only there
  task traffic();
    while (!stop) begin
      jice_job         j;
      jice_err_phase_e p;
      jice_status_e    st;
      j = rand_job(fq, n_ctx, 2500);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      p = ERR_NONE;
      if ($urandom_range(99) < 15) p = rand_error(j);
      if (p != ERR_NONE) begin
        if (phase_intent(p, st)) j.expect_status(st);
        post_err(j, p);
      end else begin
        env.sw.post(j);
      end
      traffic_jobs++;
      if ($urandom_range(2) == 0) env.sw.doorbell(j.q);
      if ($urandom_range(5) == 0) begin
        for (int unsigned q = 0; q < fq; q++) begin
          int unsigned got;
          env.sw.doorbell(q);
          env.sw.poll(q, got);
        end
      end
    end
    for (int unsigned q = 0; q < fq; q++) drain_queue(q);
    traffic_done = 1'b1;
  endtask

  // Ring and poll one queue until every job posted to it has completed
  task drain_queue(int unsigned q);
    int unsigned idle;
    idle = 0;
    env.sw.doorbell(q);
    while (env.sw.qs[q].cpl_seen != env.sw.qs[q].prod) begin
      int unsigned got;
      env.sw.poll(q, got);
      if (got == 0) begin
        repeat (env.sw.poll_gap) @(env.apb_vif.cb);
        idle += env.sw.poll_gap + 8;
        if (idle > env.sw.wait_timeout) begin
          jice_env_report::error($sformatf("queue %0d: jobs did not complete", q));
          env.sw.report_queues();
          return;
        end
      end else begin
        idle = 0;
      end
    end
  endtask

endclass : jice_test_flush
