// Sections of the context store test, each with its own checks in the agents:
// 1. the reset sweep with context reads and frame starts running (all answered zero);
// 2. idle latencies with ready lent slots: install of every built key size, zeroize one,
//    zeroize all, every refused request (measured and checked against doc/ctx.rst);
// 3. random key-load operations (installs with random SCI, policy, replay window and initial
//    PN, zeroize one, zeroize all, refused requests) under random context reads, frame starts
//    and frame ends on a few contexts, installs queued behind installs whose H powers are
//    being computed, random lent-slot readiness;
// 4. PN: protected frames back to back on one context (consecutive PNs through the
//    read-modify-write pipeline), up to exhaustion and restarted by an install;
// 5. replay: frame ends with chosen PNs against windows 0 and 4;
// 6. install epoch: validated frames that started before an install end after it;
// 7. zeroize one and zeroize all under traffic; then the traffic drains and every counter
//    that shows a case was reached must be nonzero.
// Plusargs: +ops=N (random operations of section 3), +stall_limit=N (cycles without progress),
// +aes_latency=N and +mul_latency=N (lent slots), +no_time_check (response cycles not checked).
class jice_tb_ctx_test;

  virtual jice_tb_ctx_if vif;
  jice_tb_ctx_model      model;
  jice_tb_ctx_fmt        fmt;
  jice_tb_ctx_inl        inl;
  jice_tb_ctx_slots      slots;
  jice_tb_ctx_kl         kl;
  longint                cycle       = 0;
  int unsigned           n_rand_ops  = 300;
  longint                stall_limit = 50000;

  function new(virtual jice_tb_ctx_if vif_i);
    vif   = vif_i;
    model = new();
    fmt   = new(vif, model);
    inl   = new(vif, model);
    slots = new(vif);
    kl    = new(vif, model, fmt, inl, slots);
    void'($value$plusargs("ops=%d", n_rand_ops));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("aes_latency=%d", slots.aes_latency));
    void'($value$plusargs("mul_latency=%d", slots.mul_latency));
    if ($test$plusargs("no_time_check")) kl.check_time = 1'b0;
  endfunction

  // One clock cycle of every agent: sample on the rising edge, drive on the falling edge
  task tick();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni) begin
        kl.sample(cycle);
        slots.sample(cycle);
        fmt.sample(cycle);
        inl.sample(cycle);
      end
      cycle++;
      jice_tb_report::cycle = cycle;
      @(negedge vif.clk_i);
      kl.drive(cycle);
      slots.drive(cycle);
      fmt.drive(cycle);
      inl.drive(cycle);
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  task wait_kl(string what);
    longint t0;
    t0 = cycle;
    while (!kl.idle()) begin
      @(posedge vif.clk_i);
      if (cycle - t0 > stall_limit) begin
        jice_tb_report::fail($sformatf(
                             "%s: key-load operations not done in %0d cycles", what, stall_limit));
        return;
      end
    end
    @(posedge vif.clk_i);
  endtask

  // Key-load operations done and, unless only_inline, the formatter traffic drained too
  task wait_drained(string what, bit only_inline = 1'b0);
    longint t0;
    t0 = cycle;
    while (!kl.idle() || (!only_inline && !fmt.idle()) || !inl.idle()) begin
      @(posedge vif.clk_i);
      if (cycle - t0 > stall_limit) begin
        jice_tb_report::fail($sformatf("%s: traffic not drained in %0d cycles", what, stall_limit));
        return;
      end
    end
    wait_cycles(4);
  endtask

  function jice_policy_t policy_all();
    jice_policy_t p;
    p.queues          = 8'hFF;
    p.gmac_only       = 1'b0;
    p.allow_inline    = 1'b1;
    p.allow_lookaside = 1'b1;
    p.allow_decrypt   = 1'b1;
    p.allow_encrypt   = 1'b1;
    return p;
  endfunction

  function jice_policy_t policy_rand();
    jice_policy_t p;
    p.queues          = 8'($urandom());
    p.gmac_only       = ($urandom_range(99) < 20);
    p.allow_inline    = ($urandom_range(99) < 90);
    p.allow_lookaside = ($urandom_range(99) < 80);
    p.allow_decrypt   = ($urandom_range(99) < 85);
    p.allow_encrypt   = ($urandom_range(99) < 85);
    return p;
  endfunction

  function jice_key_size_e size_rand();
    jice_key_size_e s;
    do s = jice_key_size_e'($urandom_range(2)); while (!KeySizes[s]);
    return s;
  endfunction

  function jice_kl_req_t install_req(int unsigned ctx, jice_key_size_e size, jice_policy_t p,
                                     bit [31:0] window, bit [31:0] next_pn);
    jice_kl_req_t r;
    r               = '0;
    r.op            = KL_INSTALL;
    r.ctx           = 8'(ctx);
    r.key_size      = size;
    r.key           = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                       $urandom(), $urandom()};
    r.sci           = {$urandom(), $urandom()};
    r.replay_window = window;
    r.next_pn       = next_pn;
    r.policy        = p;
    return r;
  endfunction

  function jice_kl_req_t simple_req(jice_kl_op_e op, int unsigned ctx);
    jice_kl_req_t r;
    r     = '0;
    r.op  = op;
    r.ctx = 8'(ctx);
    r.key = '1;  // not stored by a zeroize
    return r;
  endfunction

  function jice_kl_req_t rand_req();
    int unsigned   k;
    jice_kl_req_t  r;
    int unsigned   c;
    bit [31:0]     pn;
    c = fmt.pick_ctx();
    k = $urandom_range(99);
    pn = ($urandom_range(3) == 0) ? 32'hFFFF_FFF0 + $urandom_range(15) : $urandom_range(3);
    if (k < 70) begin
      r = install_req(c, size_rand(), policy_rand(), $urandom_range(8), pn);
    end else if (k < 85) begin
      r = simple_req(KL_ZERO_ONE, c);
    end else if (k < 88) begin
      r = simple_req(KL_ZERO_ALL, 0);
    end else if (k < 92) begin
      r = simple_req(jice_kl_op_e'(2'd3), c);
    end else if (k < 96) begin
      r = install_req(c, size_rand(), policy_rand(), 0, 0);
      r.key_size = jice_key_size_e'(2'd3);
    end else begin
      r = install_req(NumContexts + $urandom_range(255 - NumContexts), size_rand(), policy_rand(),
                      0, 0);
    end
    return r;
  endfunction

  task reset_dut();
    vif.rst_ni <= 1'b0;
    model.reset();
    fmt.reset();
    inl.reset();
    slots.reset();
    wait_cycles(5);
    @(negedge vif.clk_i);
    vif.rst_ni <= 1'b1;
  endtask

  // Section 2: idle latencies
  task idle_latencies();
    jice_kl_req_t r;
    longint       formula;
    slots.ready_pct = 100;
    kl.ready_pct    = 100;
    for (int unsigned s = 0; s < 3; s++) begin
      if (!KeySizes[s]) continue;
      kl.push(install_req(1, jice_key_size_e'(s), policy_all(), 0, 0));
      wait_kl("idle install");
      formula = slots.aes_latency + HpowRounds * slots.mul_latency + GhashLanes + 5;
      $display(
        "%s",
        $sformatf(
          {"INFO: install (key size %0d) idle: %0d cycles from request to response (doc/ctx.rst: ",
           "LA + ceil(log2 q) LM + q + 5 = %0d with LA %0d, LM %0d); %0d products in flight at ",
           "most"}, s, kl.last_latency, formula, slots.aes_latency, slots.mul_latency,
            slots.max_mul_in_flight));
      if (kl.last_latency != formula) begin
        jice_tb_report::fail("idle install latency differs from the formula of doc/ctx.rst");
      end
    end
    if (GhashLanes >= 4 && slots.max_mul_in_flight < 2) begin
      jice_tb_report::fail("H powers: independent products were not in flight together");
    end
    kl.push(simple_req(KL_ZERO_ONE, 1));
    wait_kl("idle zeroize one");
    $display("INFO: zeroize one idle: %0d cycles", kl.last_latency);
    if (kl.last_latency != 4) jice_tb_report::fail("idle zeroize one latency is not 4");
    kl.push(simple_req(KL_ZERO_ALL, 0));
    wait_kl("idle zeroize all");
    $display("INFO: zeroize all idle (%0d contexts): %0d cycles", NumContexts, kl.last_latency);
    if (kl.last_latency != NumContexts + 5) begin
      jice_tb_report::fail("idle zeroize all latency is not NumContexts + 5");
    end
    // Refused requests change nothing: a refused install leaves the context as it was
    kl.push(install_req(2, size_rand(), policy_all(), 0, 0));
    r = simple_req(jice_kl_op_e'(2'd3), 2);
    kl.push(r);
    r          = install_req(2, size_rand(), policy_all(), 0, 0);
    r.key_size = jice_key_size_e'(2'd3);
    kl.push(r);
    for (int unsigned s = 0; s < 3; s++) begin
      if (KeySizes[s]) continue;
      kl.push(install_req(2, jice_key_size_e'(s), policy_all(), 0, 0));
    end
    if (NumContexts < 256) begin
      kl.push(install_req(NumContexts, size_rand(), policy_all(), 0, 0));
      kl.push(simple_req(KL_ZERO_ONE, 255));
    end
    wait_kl("refused requests");
    slots.ready_pct = 60;
    kl.ready_pct    = 70;
  endtask

  // Section 4: PNs back to back, exhaustion, restart
  task pn_sequences(int unsigned c);
    bit [31:0] exp;
    jice_tb_ctx_inl::start_t s;
    kl.push(install_req(c, size_rand(), policy_all(), 0, 32'hFFFF_FFFC));
    wait_kl("PN install");
    inl.pn_log.delete();
    inl.log_ctx      = int'(c);
    inl.ready_pct    = 100;
    s.ctx            = c;
    s.dir            = 1'b0;
    s.t              = -1;
    repeat (7) inl.start_script.push_back(s);
    wait_drained("PN exhaustion", 1'b1);
    if (inl.pn_log.size() != 4) begin
      jice_tb_report::fail($sformatf(
                           "PN exhaustion: %0d frames got a PN, expected 4", inl.pn_log.size()));
    end
    foreach (inl.pn_log[i]) begin
      if (inl.pn_log[i] != 32'hFFFF_FFFC + i) jice_tb_report::fail("PN exhaustion: PN order");
    end
    kl.push(install_req(c, size_rand(), policy_all(), 0, 0));
    wait_kl("PN restart");
    inl.pn_log.delete();
    repeat (12) inl.start_script.push_back(s);
    wait_drained("PN back to back", 1'b1);
    foreach (inl.pn_log[i]) begin
      exp = 32'(i + 1);
      if (inl.pn_log[i] != exp) begin
        jice_tb_report::fail(
          $sformatf("back-to-back PNs: frame %0d got %08h, expected %08h", i, inl.pn_log[i], exp));
      end
    end
    if (inl.pn_log.size() != 12) jice_tb_report::fail("back-to-back PNs: frames missing");
    inl.log_ctx   = -1;
    inl.ready_pct = 80;
  endtask

  // Section 5: replay windows
  task replay_sequences(int unsigned c);
    jice_tb_ctx_inl::start_t      s;
    jice_tb_ctx_inl::end_choice_t e;
    bit [31:0]                    pns0[$];
    bit [31:0]                    pns4[$];
    pns0 = '{100, 100, 99, 105, 103, 106, 0, 32'hFFFF_FFFF, 7};
    pns4 = '{100, 98, 96, 97, 101, 100, 110, 106, 105, 0};
    s.ctx = c;
    s.dir = 1'b1;
    s.t   = -1;
    kl.push(install_req(c, size_rand(), policy_all(), 0, 100));
    wait_kl("replay install window 0");
    foreach (pns0[i]) begin
      e.pn = pns0[i];
      e.ok = (i != 5);
      inl.end_script.push_back(e);
      inl.start_script.push_back(s);
    end
    wait_drained("replay window 0", 1'b1);
    kl.push(install_req(c, size_rand(), policy_all(), 4, 100));
    wait_kl("replay install window 4");
    foreach (pns4[i]) begin
      e.pn = pns4[i];
      e.ok = 1'b1;
      inl.end_script.push_back(e);
      inl.start_script.push_back(s);
    end
    wait_drained("replay window 4", 1'b1);
  endtask

  // Section 6: frames that started with the old key end after an install
  task epoch_sequence(int unsigned c);
    jice_tb_ctx_inl::start_t s;
    int unsigned             stale0;
    kl.push(install_req(c, size_rand(), policy_all(), 8, 50));
    wait_kl("epoch install");
    stale0       = inl.n_stale + inl.n_undecided;
    inl.done_max = 150;
    s.ctx        = c;
    s.dir        = 1'b1;
    s.t          = -1;
    repeat (6) inl.start_script.push_back(s);
    wait_cycles(12);
    kl.push(install_req(c, size_rand(), policy_all(), 8, 50));
    wait_drained("epoch", 1'b1);
    inl.done_max = 80;
    if (inl.n_stale + inl.n_undecided == stale0) begin
      jice_tb_report::fail("install epoch: no frame end came after the install of its context");
    end
  endtask

  task run();
    reset_dut();
    // Section 1: reads during the reset sweep
    fmt.enable = 1'b1;
    inl.enable = 1'b1;
    wait_cycles(NumContexts / 2 + 8);
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("reset sweep");
    // Section 2
    idle_latencies();
    // Section 3
    fmt.hot.delete();
    inl.hot.delete();
    for (int unsigned c = 0; c < ((NumContexts < 6) ? NumContexts : 6); c++) begin
      fmt.hot.push_back(c);
      inl.hot.push_back(c);
    end
    fmt.enable = 1'b1;
    inl.enable = 1'b1;
    for (int unsigned i = 0; i < n_rand_ops; i++) begin
      kl.push(rand_req());
      if ($urandom_range(3) == 0) wait_kl("random operations");
      else wait_cycles($urandom_range(40));
      // three installs in a row: each waits behind the one computing its powers
      if (i % 50 == 7) begin
        repeat (3) kl.push(install_req(fmt.pick_ctx(), size_rand(), policy_rand(), 2, 0));
      end
      if (kl.ops.size() > 8) wait_kl("random operations");
    end
    wait_kl("random operations");
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("random operations");
    // Sections 4 to 6, with formatter traffic on other contexts
    fmt.enable = 1'b1;
    pn_sequences((NumContexts > 7) ? 7 : NumContexts - 1);
    replay_sequences((NumContexts > 8) ? 8 : 0);
    epoch_sequence((NumContexts > 9) ? 9 : 1);
    // Section 7
    inl.enable = 1'b1;
    for (int unsigned c = 0; c < 4; c++) kl.push(install_req(c, size_rand(), policy_all(), 3, 0));
    wait_cycles(300);
    kl.push(simple_req(KL_ZERO_ONE, 0));
    wait_cycles(50);
    kl.push(simple_req(KL_ZERO_ALL, 0));
    wait_cycles(100);
    kl.push(install_req(1, size_rand(), policy_all(), 3, 0));
    wait_cycles(200);
    kl.push(simple_req(KL_ZERO_ALL, 0));
    wait_kl("zeroize under traffic");
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("end");
    report();
  endtask

  task report();
    $display(
      "%s",
      $sformatf(
        {"INFO: %0d key-load operations (%0d refused), %0d context reads (%0d during a key-load ",
         "operation, %0d of them with the new version), %0d lent AES, %0d products (%0d in flight ",
         "at most)"}, kl.n_ops, kl.n_refused, fmt.n_reads, fmt.n_two_ver, fmt.n_new_in_window,
          slots.n_aes, slots.n_mul, slots.max_mul_in_flight));
    $display(
      "%s",
      $sformatf(
        {"INFO: %0d frame starts: %0d protect and %0d validate with crypto work, %0d NO_KEY, %0d ",
         "POLICY_FAIL, %0d PN_EXHAUST"}, inl.n_start, inl.n_protect, inl.n_validate, inl.n_no_key,
          inl.n_policy, inl.n_exhaust));
    $display("%s",
             $sformatf(
               {"INFO: %0d frame ends: %0d replay ok, %0d failed, %0d updates, %0d after a newer ",
                "install, %0d undecided"}, inl.n_end, inl.n_pass, inl.n_fail, inl.n_update,
                 inl.n_stale, inl.n_undecided));
    if (kl.n_refused == 0 || fmt.n_two_ver == 0 || fmt.n_new_in_window == 0 ||
        inl.n_protect == 0 || inl.n_validate == 0 || inl.n_no_key == 0 || inl.n_policy == 0 ||
        inl.n_exhaust == 0 || inl.n_pass == 0 || inl.n_fail == 0 || inl.n_update == 0 ||
        inl.n_stale + inl.n_undecided == 0) begin
      jice_tb_report::fail("a case of the test plan was not reached (see the INFO lines)");
    end
  endtask

endclass : jice_tb_ctx_test
