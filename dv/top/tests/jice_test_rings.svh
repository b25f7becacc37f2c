// top_rings: the queue-state guards of the ring registers, PROD and the flush (register map,
// "Access details"), and the first and last values of the ring ranges, on the first and the
// last queue with the first and the last context:
//   PROD: accepted up to CPL + ring size (the last legal value), refused one beyond with
//   PSLVERR and unchanged, so no stale descriptor runs (CONS ends at PROD); refused when it moves
//   back on a queue that is not idle, accepted moving back on a disabled idle queue;
//   ring registers: refused with PSLVERR on a disabled queue that still has a job in flight or a
//   posted descriptor not completed, accepted once it is idle;
//   flush: while the flush waits for a job in flight, ENABLE = 1 (re-enabling before FLUSHED)
//   and PROD writes are refused and change nothing; the flush then ends with CONS = CPL = the
//   PROD of its start, the taken jobs' records checked, and the queue runs new jobs;
//   slots: the smallest ring (4 entries) filled to the last slot and wrapped, and the largest
//   ring (4,096 entries) from index 65,534: slots 4,094 and 4,095 (the last), then slot 0 with
//   the index wrapping from 65,535 to 0;
//   contexts: after a zeroize all, jobs on the first and the last context end with ST_NO_KEY
//   (the sweep reached the last context), and run again after a new install; a context number
//   one beyond the last is refused (job ST_MALFORMED detail 4, key load KLR_BAD_CTX) where the
//   configuration has fewer than 256 contexts. Every job is checked against the reference model.
class jice_test_rings extends jice_test_base;

  localparam int unsigned WatchApb = 50_000;  // APB accesses of a bounded wait

  int unsigned lastq;
  bit [7:0]    lastc;

  function new(jice_env env);
    super.new("top_rings", env);
    max_cycles = 4_000_000;
  endfunction

  virtual task body();
    lastq = SpecNumQueues - 1;
    lastc = 8'(SpecNumContexts - 1);
    bring_up(SpecNumQueues, 2);
    env.install(8'd0, KEY_128, jice_env::rand_key(KEY_128));
    env.install(lastc, KEY_256, jice_env::rand_key(KEY_256));
    prod_window(0);
    prod_window(lastq);
    ring_busy(lastq);
    flush_guard(lastq);
    flush_guard(0);
    small_ring(0);
    large_ring(lastq);
    contexts(0);
    contexts(lastq);
    env.sw.wait_all();
    env.sw.check_irq();
    jice_env_report::info("top_rings: guards, first and last slots and the index wrap checked");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function bit [11:0] qa(int unsigned q, bit [11:0] off);
    return jice_sw::qreg(q, off);
  endfunction

  task idx_of(int unsigned q, bit [11:0] off, output bit [15:0] idx);
    bit [31:0] v;
    env.apb.read(qa(q, off), v);
    idx = v[15:0];
  endtask

  task expect_idx(int unsigned q, bit [11:0] off, bit [15:0] exp, string what);
    env.apb.read_check(qa(q, off), 32'(exp), 32'hffff, $sformatf("queue %0d %s", q, what));
  endtask

  // Post one job on queue q with the first or the last context (no doorbell)
  task post_job(int unsigned q, int unsigned text_len, bit last_ctx);
    jice_job j;
    j = new_job(q, last_ctx ? lastc : 8'd0, 1'b0, 12, 16, text_len);
    j.expect_status(ST_OK);
    j.build(env.mem, env.alloc);
    env.sw.post(j);
  endtask

  // Wait until queue q has taken a descriptor that has not completed
  task wait_taken(int unsigned q);
    bit [15:0] cons;
    bit [15:0] cpl;
    for (int unsigned i = 0; i < WatchApb; i++) begin
      idx_of(q, jice_sw::QCons, cons);
      idx_of(q, jice_sw::QCpl, cpl);
      if (cons != cpl) return;
    end
    jice_env_report::error($sformatf("queue %0d took no descriptor", q));
  endtask

  task expect_busy(int unsigned q, string what);
    bit [31:0] v;
    env.apb.read(qa(q, jice_sw::QStatus), v);
    if (!v[0] || v[1]) begin
      jice_env_report::error(
        $sformatf("queue %0d %s: Q_STATUS 0x%0h, the test needs BUSY and not FLUSHED", q, what, v));
    end
  endtask

  task enable(int unsigned q);
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // PROD within CPL .. CPL + ring size
  // ---------------------------------------------------------------------------------------------
  task prod_window(int unsigned q);
    bit [15:0]   c;
    int unsigned size;
    jice_env_report::info($sformatf("queue %0d: PROD against the ring size", q));
    size = env.sw.ring_size(q);
    c    = env.sw.qs[q].cpl_seen;
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0);
    // one beyond the ring, and behind CPL: refused, unchanged
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(c + 16'(size) + 16'd1)), 1'b1);
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(c - 16'd1)), 1'b1);
    expect_idx(q, jice_sw::QProd, c, "Q_PROD after refused writes");
    // a full ring: PROD = CPL + size, the last legal value
    for (int unsigned i = 0; i < size; i++) post_job(q, 64 + 16 * i, i[0]);
    env.sw.doorbell(q);
    expect_idx(q, jice_sw::QProd, 16'(c + 16'(size)), "Q_PROD of a full ring");
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(c + 16'(size) + 16'd1)), 1'b1);
    expect_idx(q, jice_sw::QProd, 16'(c + 16'(size)), "Q_PROD after an overrun");
    // posted, not completed: the ring registers are refused
    env.apb.write(qa(q, jice_sw::QDbaseLo), env.sw.qs[q].dbase[31:0], 1'b1);
    repeat (200) @(env.sw.vif.cb);
    expect_idx(q, jice_sw::QCons, c, "Q_CONS of a disabled queue");
    enable(q);
    env.sw.wait_all();
    expect_idx(q, jice_sw::QCons, 16'(c + 16'(size)), "Q_CONS: no stale descriptor ran");
    // moving back on a busy (enabled) queue: refused
    post_job(q, 2000, 1'b1);
    env.sw.doorbell(q);
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(env.sw.qs[q].prod - 16'd1)), 1'b1);
    env.sw.wait_all();
    // moving back on a disabled idle queue: accepted
    c = env.sw.qs[q].prod;
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0);
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(c + 16'd2)));
    env.apb.write(qa(q, jice_sw::QProd), 32'(c));
    expect_idx(q, jice_sw::QProd, c, "Q_PROD moved back on an idle queue");
    enable(q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ring registers of a disabled queue with a job in flight
  // ---------------------------------------------------------------------------------------------
  task ring_busy(int unsigned q);
    bit [31:0] rs;
    jice_env_report::info($sformatf("queue %0d: ring registers while a job is in flight", q));
    env.slv.set_random(60, 15, 0);
    post_job(q, 9000, 1'b0);
    post_job(q, 9000, 1'b1);
    env.sw.doorbell(q);
    wait_taken(q);
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0);
    expect_busy(q, "disabled with a job in flight");
    env.apb.read(qa(q, jice_sw::QRingSize), rs);
    env.apb.write(qa(q, jice_sw::QDbaseLo), env.sw.qs[q].dbase[31:0], 1'b1);
    env.apb.write(qa(q, jice_sw::QCbaseLo), env.sw.qs[q].cbase[31:0], 1'b1);
    env.apb.write(qa(q, jice_sw::QCbaseHi), 32'(env.sw.qs[q].cbase >> 32), 1'b1);
    env.apb.write(qa(q, jice_sw::QRingSize), rs, 1'b1);
    expect_busy(q, "after the refused ring writes");
    enable(q);
    env.sw.wait_all();
    env.slv.set_random(40, 75);
    // idle: accepted
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0);
    env.apb.write(qa(q, jice_sw::QDbaseLo), env.sw.qs[q].dbase[31:0]);
    env.apb.write(qa(q, jice_sw::QRingSize), rs);
    enable(q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Flush: no re-enable and no doorbell before FLUSHED
  // ---------------------------------------------------------------------------------------------
  task flush_guard(int unsigned q);
    bit [15:0] p;
    jice_env_report::info($sformatf("queue %0d: ENABLE and PROD while a flush is pending", q));
    env.slv.set_random(60, 15, 0);
    post_job(q, 9000, 1'b0);
    post_job(q, 9000, 1'b1);
    post_job(q, 600, 1'b0);
    env.sw.doorbell(q);
    wait_taken(q);
    env.sw.flush_start(q);
    p = env.sw.qs[q].rung;
    expect_busy(q, "flushing");
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h1, 1'b1);
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0000_0301, 1'b1);
    env.apb.write(qa(q, jice_sw::QProd), 32'(16'(p + 16'd1)), 1'b1);
    env.apb.read_check(qa(q, jice_sw::QCtrl), 32'h0, 32'hf01, "Q_CTRL after a refused enable");
    expect_idx(q, jice_sw::QProd, p, "Q_PROD during a flush");
    expect_busy(q, "after the refused writes");
    env.slv.set_random(40, 75);
    env.sw.flush_finish(q, 1);
    post_job(q, 64, 1'b1);
    post_job(q, 64, 1'b0);
    env.sw.wait_all();
  endtask

  // ---------------------------------------------------------------------------------------------
  // First and last slots
  // ---------------------------------------------------------------------------------------------
  // Smallest ring: filled to its last slot twice, so every slot is used and the ring wraps
  task small_ring(int unsigned q);
    jice_env_report::info($sformatf("queue %0d: ring of 4 entries, full and wrapped", q));
    env.sw.setup_queue(q, 2);
    for (int unsigned r = 0; r < 3; r++) begin
      for (int unsigned i = 0; i < 4; i++) post_job(q, 48 + 16 * r, i[0]);
      env.sw.wait_all();
    end
  endtask

  // Largest ring: the indices moved to 65,534 by flushes of the disabled queue (PROD at most the
  // ring size ahead each time), then three jobs: slots 4,094 and 4,095, and slot 0 at index 0
  task large_ring(int unsigned q);
    bit [15:0]   cur;
    bit [15:0]   target;
    bit [31:0]   v;
    int unsigned step;
    jice_env_report::info($sformatf("queue %0d: ring of 4,096 entries, last slot, index wrap", q));
    env.sw.setup_queue(q, 12);
    env.apb.write(qa(q, jice_sw::QCtrl), 32'h0);
    cur    = env.sw.qs[q].prod;
    target = 16'hfffe;
    while (cur != target) begin
      step = (16'(target - cur) > 16'd4096) ? 4096 : int'(16'(target - cur));
      cur  = 16'(cur + 16'(step));
      env.apb.write(qa(q, jice_sw::QProd), 32'(cur));
      env.apb.write(qa(q, jice_sw::QCtrl), 32'h2);
      v = '0;
      for (int unsigned i = 0; i < WatchApb && !v[1]; i++) begin
        env.apb.read(qa(q, jice_sw::QStatus), v);
      end
      if (!v[1]) jice_env_report::error($sformatf("queue %0d: flush to %0d did not end", q, cur));
    end
    expect_idx(q, jice_sw::QCons, target, "Q_CONS moved by flushes");
    expect_idx(q, jice_sw::QCpl, target, "Q_CPL moved by flushes");
    env.sw.qs[q].prod     = target;
    env.sw.qs[q].rung     = target;
    env.sw.qs[q].cpl_seen = target;
    env.sw.qs[q].cpl_hw   = target;
    enable(q);
    for (int unsigned i = 0; i < 3; i++) post_job(q, 80 + 16 * i, !i[0]);
    env.sw.wait_all();
    expect_idx(q, jice_sw::QCpl, 16'd1, "Q_CPL after the index wrap");
  endtask

  // ---------------------------------------------------------------------------------------------
  // First and last context across a zeroize all
  // ---------------------------------------------------------------------------------------------
  task one_job(int unsigned q, bit [7:0] ctx, jice_status_e st, jice_mal_e det = MAL_NONE);
    jice_job j;
    j = new_job(q, ctx, 1'b0, 12, 16, 48);
    j.expect_status(st, det);
    j.build(env.mem, env.alloc);
    env.sw.post(j);
    env.sw.wait_all();
  endtask

  task contexts(int unsigned q);
    jice_kl_status_e st;
    jice_env_report::info($sformatf("queue %0d: first and last context, zeroize all", q));
    one_job(q, 8'd0, ST_OK);
    one_job(q, lastc, ST_OK);
    env.key_op(KL_ZERO_ALL, 8'd0, KEY_128, '0, st);
    if (st != KLR_OK) jice_env_report::error($sformatf("zeroize all answered %s", st.name()));
    one_job(q, lastc, ST_NO_KEY);
    one_job(q, 8'd0, ST_NO_KEY);
    env.install(lastc, KEY_128, jice_env::rand_key(KEY_128));
    env.install(8'd0, KEY_256, jice_env::rand_key(KEY_256));
    one_job(q, lastc, ST_OK);
    one_job(q, 8'd0, ST_OK);
    if (SpecNumContexts < 256) begin
      one_job(q, 8'(SpecNumContexts), ST_MALFORMED, MAL_CTX);
      env.key_op(KL_INSTALL, 8'(SpecNumContexts), KEY_128, jice_env::rand_key(KEY_128), st);
      if (st != KLR_BAD_CTX) begin
        jice_env_report::error($sformatf("install beyond the last context answered %s", st.name()));
      end
    end
  endtask

endclass : jice_test_rings
