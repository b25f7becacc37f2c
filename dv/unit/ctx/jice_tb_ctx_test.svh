// Sections of the context store test, each with its own checks in the agents:
// 1. the reset sweep with context reads and frame starts running (all answered zero);
// 2. idle latencies with ready lent slots: install of every built key size, zeroize one,
//    zeroize all, every refused request (measured and checked against doc/ctx.rst);
// 3. random key-load operations (installs of both suites with random SCI or SSCI and salt,
//    policy, replay window and initial PN near 0, 2^32 and 2^64, zeroize one, zeroize all,
//    refused requests) under random context reads, frame starts and frame ends on a few
//    contexts, installs queued behind installs whose H powers are being computed, random
//    lent-slot readiness, threshold events checked throughout;
// 4. PN: protected frames back to back on one context (consecutive PNs through the
//    read-modify-write pipeline), up to exhaustion and restarted by an install; XPN: across
//    2^32 without reuse, up to 2^64 - 1 and exhaustion; install range checks (first and last
//    legal PN and window of each suite, the first illegal one);
// 5. replay: frame ends with chosen PNs against windows 0 and 4; XPN recovery of the upper half
//    across the 2^32 boundary of the lowest acceptable PN, just below and above it, and at the
//    top epoch (no epoch above); PN operations (set, read, range and ECC errors, first and last
//    values) idle and under traffic on other contexts; threshold events of both suites, once
//    per key, several contexts pending at once;
// 6. rekey with frames in flight: validated frames that started before an install of their
//    context end after it and are checked against the replaced state (PNs that pass only there,
//    updates that must not reach the new state);
// 7. per-context drain: an install of one context while long frames of another are open
//    answers at its idle latency; a zeroize all waits for them;
// 8. ECC: one and two flipped bits in every code word of the key word and of the PN word,
//    through the storage array of the RAM mapping built: corrected reads bit-exact and counted,
//    uncorrectable reads answered with ecc_error / CTX_ERR / a failed frame end, counted as
//    such, never written back; single errors in the PN word scrubbed by the next access;
// 9. zeroize one and zeroize all under traffic; then the frame-end bound: frame starts back to
//    back on four contexts with frame ends of validated frames offered at every phase relative
//    to the starts, while PN operations, zeroize one and install of a fifth context run back to
//    back, and at the end a zeroize all with frames open (every frame end's wait and response
//    cycle checked by the inline stand-in; the waits are reported);
// 10. warm reset under traffic: reads and frames on installed contexts and an install computing
//    its powers when reset comes; reads during the new sweep; the sweep ends with one key purge
//    pulse and no old key in the store's holding registers (checked by the key-load agent); the
//    next operation answers after it. Then every counter that shows a case was reached must be
//    nonzero.
// Plusargs: +ops=N (random operations of section 3), +end_ops=N (key-load operations of the
// frame-end bound), +stall_limit=N (cycles without progress), +aes_latency=N and
// +mul_latency=N (lent slots), +no_time_check (response cycles not checked), +max_errors=N
// (errors before the test stops), +end_rsp_ready_pct=N (frame end responses taken at this
// rate; else at the rate of the start responses).
class jice_tb_ctx_test;

  virtual jice_tb_ctx_if        vif;
  jice_tb_ctx_model             model;
  jice_tb_ctx_fmt               fmt;
  jice_tb_ctx_inl               inl;
  jice_tb_ctx_slots             slots;
  jice_tb_ctx_kl                kl;
  longint                       cycle                         = 0;
  int unsigned                  n_rand_ops                    = 300;
  int unsigned                  n_end_ops                     = 300;
  longint                       stall_limit                   = 50000;
  // ECC events seen on the store's outputs
  longint unsigned              n_key_corr                    = 0;
  longint unsigned              n_pn_corr                     = 0;
  longint unsigned              n_uncorr                      = 0;
  // Every uncorrectable event's report: {PN word, code word (8 bits), context (32 bits)}
  bit                    [40:0] ecc_events     [          $];
  longint unsigned              n_ecc_flips                   = 0;
  // ECC write-backs dropped by a key-load write, a sweep or a key purge (probe)
  longint unsigned              n_scrub_drop                  = 0;
  // Key-word code words flipped per context in section 3 (one flip per code word at most)
  int unsigned                  rand_flips     [NumContexts];
  longint unsigned              n_rand_flips                  = 0;
  int unsigned                  event_ready_pct               = 50;
  int unsigned                  max_errors                    = 0;

  function new(virtual jice_tb_ctx_if vif_i);
    vif   = vif_i;
    model = new();
    fmt   = new(vif, model);
    inl   = new(vif, model);
    slots = new(vif);
    kl    = new(vif, model, fmt, inl, slots);
    void'($value$plusargs("ops=%d", n_rand_ops));
    void'($value$plusargs("end_ops=%d", n_end_ops));
    if ($value$plusargs("max_errors=%d", max_errors)) jice_tb_report::max_errors = max_errors;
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
        n_key_corr += vif.ecc_corr[0];
        n_pn_corr += vif.ecc_corr[1];
        n_uncorr += vif.ecc_uncorr;
        if (vif.ecc_uncorr) begin
          ecc_events.push_back({vif.ecc_err.pn_word, 8'(vif.ecc_err.code_word), 32'(vif.ecc_err.ctx)
                               });
        end
        n_scrub_drop += vif.probe_scrub_drop;
        kl.sample(cycle);
        slots.sample(cycle);
        fmt.sample(cycle);
        inl.sample(cycle);
      end
      if (vif.rst_ni && vif.pn_event_valid && vif.pn_event_ready) begin
        if (!model.event_seen(int'(vif.pn_event_ctx))) begin
          jice_tb_report::fail($sformatf(
                               "PN threshold event of context %0d not expected", vif.pn_event_ctx));
        end
      end
      cycle++;
      jice_tb_report::cycle = cycle;
      @(negedge vif.clk_i);
      vif.pn_thresh      <= model.pn_thresh;
      vif.xpn_thresh     <= model.xpn_thresh;
      vif.pn_event_ready <= ($urandom_range(99) < event_ready_pct);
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
    wait_events(what);
  endtask

  // Every expected threshold event of a current version reported (a few cycles per event)
  task wait_events(string what);
    longint t0;
    t0 = cycle;
    while (model.events_missing() != 0) begin
      @(posedge vif.clk_i);
      if (cycle - t0 > 4000) begin
        jice_tb_report::fail(
          $sformatf("%s: %0d PN threshold events not reported", what, model.events_missing()));
        model.events.delete();
        return;
      end
    end
  endtask

  function policy_t policy_all();
    policy_t p;
    p.queues          = 8'hFF;
    p.gmac_only       = 1'b0;
    p.allow_inline    = 1'b1;
    p.allow_lookaside = 1'b1;
    p.allow_decrypt   = 1'b1;
    p.allow_encrypt   = 1'b1;
    return p;
  endfunction

  function policy_t policy_rand();
    policy_t p;
    p.queues          = 8'($urandom());
    p.gmac_only       = ($urandom_range(99) < 20);
    p.allow_inline    = ($urandom_range(99) < 90);
    p.allow_lookaside = ($urandom_range(99) < 80);
    p.allow_decrypt   = ($urandom_range(99) < 85);
    p.allow_encrypt   = ($urandom_range(99) < 85);
    return p;
  endfunction

  function key_size_e size_rand();
    key_size_e s;
    do s = key_size_e'($urandom_range(2)); while (!KeySizes[s]);
    return s;
  endfunction

  function kl_req_t install_req(int unsigned ctx, key_size_e size, policy_t p, bit [31:0] window,
                                bit [31:0] next_pn);
    kl_req_t r;
    r               = '0;
    r.op            = KL_INSTALL;
    r.ctx           = 8'(ctx);
    r.key_size      = size;
    r.key           = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                       $urandom(), $urandom()};
    r.sci           = {$urandom(), $urandom()};
    r.ssci          = $urandom();
    r.salt          = {$urandom(), $urandom(), $urandom()};
    r.replay_window = window;
    r.next_pn       = 64'(next_pn);
    r.policy        = p;
    return r;
  endfunction

  // An install of the XPN suite (GCM-AES-XPN) with a random SSCI and salt
  function kl_req_t xpn_req(int unsigned ctx, key_size_e size, policy_t p, bit [31:0] window,
                            bit [63:0] next_pn);
    kl_req_t r;
    r         = install_req(ctx, size, p, window, 0);
    r.xpn     = 1'b1;
    r.next_pn = next_pn;
    return r;
  endfunction

  // A PN operation
  function kl_req_t pn_req(kl_op_e op, int unsigned ctx, bit [63:0] pn);
    kl_req_t r;
    r         = simple_req(op, ctx);
    r.next_pn = pn;
    return r;
  endfunction

  function kl_req_t simple_req(kl_op_e op, int unsigned ctx);
    kl_req_t r;
    r     = '0;
    r.op  = op;
    r.ctx = 8'(ctx);
    r.key = '1;  // not stored by a zeroize
    return r;
  endfunction

  function kl_req_t rand_req();
    int unsigned   k;
    kl_req_t  r;
    int unsigned   c;
    bit [31:0]     pn;
    c = fmt.pick_ctx();
    k = $urandom_range(99);
    pn = ($urandom_range(3) == 0) ? 32'hFFFF_FFF0 + $urandom_range(15) : $urandom_range(3);
    if (k < 40) begin
      r = install_req(c, size_rand(), policy_rand(), $urandom_range(8), pn);
    end else if (k < 70) begin
      // XPN: PNs near 0, around 2^32 (the SecTAG's 32 bits wrap) and near 2^64
      case ($urandom_range(
        2
      ))
        0:       r = xpn_req(c, size_rand(), policy_rand(), $urandom_range(8), 64'(pn));
        1:       r = xpn_req(c, size_rand(), policy_rand(), $urandom_range(8),
                             64'h1_0000_0000 - 64'($urandom_range(6)));
        default: r = xpn_req(c, size_rand(), policy_rand(), $urandom_range(8),
                             64'hFFFF_FFFF_FFFF_FFF8 + 64'($urandom_range(7)));
      endcase
    end else if (k < 85) begin
      r = simple_req(KL_ZERO_ONE, c);
    end else if (k < 88) begin
      r = simple_req(KL_ZERO_ALL, 0);
    end else if (k < 92) begin
      r = simple_req(kl_op_e'(3'd6 + 3'($urandom_range(1))), c);
    end else if (k < 96) begin
      r = install_req(c, size_rand(), policy_rand(), 0, 0);
      r.key_size = key_size_e'(2'd3);
    end else begin
      r = install_req(NumContexts + $urandom_range(255 - NumContexts), size_rand(), policy_rand(),
                      0, 0);
    end
    return r;
  endfunction

  task reset_dut();
    vif.rst_ni <= 1'b0;
    vif.af_on = 1'b0;
    kl.reset();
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
    kl_req_t r;
    longint       formula;
    slots.ready_pct = 100;
    kl.ready_pct    = 100;
    for (int unsigned s = 0; s < 3; s++) begin
      if (!KeySizes[s]) continue;
      kl.push(install_req(1, key_size_e'(s), policy_all(), 0, 0));
      wait_kl("idle install");
      formula = slots.aes_latency + HpowRounds * slots.mul_latency + GhashLanes + 7;
      $display(
        "%s",
        $sformatf(
          {"INFO: install (key size %0d) idle: %0d cycles from request to response (doc/ctx.rst: ",
           "LA + ceil(log2 q) LM + q + 7 = %0d with LA %0d, LM %0d); %0d products in flight at ",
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
    if (kl.last_latency != 7) jice_tb_report::fail("idle zeroize one latency is not 7");
    kl.push(simple_req(KL_ZERO_ALL, 0));
    wait_kl("idle zeroize all");
    $display("INFO: zeroize all idle (%0d contexts): %0d cycles", NumContexts, kl.last_latency);
    if (kl.last_latency != NumContexts + 6) begin
      jice_tb_report::fail("idle zeroize all latency is not NumContexts + 6");
    end
    // Refused requests change nothing: a refused install leaves the context as it was
    kl.push(install_req(2, size_rand(), policy_all(), 0, 0));
    r = simple_req(kl_op_e'(2'd3), 2);
    kl.push(r);
    r          = install_req(2, size_rand(), policy_all(), 0, 0);
    r.key_size = key_size_e'(2'd3);
    kl.push(r);
    for (int unsigned s = 0; s < 3; s++) begin
      if (KeySizes[s]) continue;
      kl.push(install_req(2, key_size_e'(s), policy_all(), 0, 0));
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
      if (inl.pn_log[i] != 64'hFFFF_FFFC + i) jice_tb_report::fail("PN exhaustion: PN order");
    end
    kl.push(install_req(c, size_rand(), policy_all(), 0, 0));
    wait_kl("PN restart");
    inl.pn_log.delete();
    repeat (12) inl.start_script.push_back(s);
    wait_drained("PN back to back", 1'b1);
    foreach (inl.pn_log[i]) begin
      exp = 32'(i + 1);
      if (inl.pn_log[i][63:32] != 0) jice_tb_report::fail("back-to-back PNs: upper half set");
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

  // Section 6 (continued): the replaced receive state serves the frames that started before
  // the install; their updates never reach the new state
  task rekey_sequence(int unsigned c);
    jice_tb_ctx_inl::start_t      s;
    jice_tb_ctx_inl::end_choice_t e;
    bit [31:0]                    old_pns[$];
    bit [31:0]                    new_pns[$];
    longint unsigned              stale0;
    longint unsigned              pass0;
    s.ctx = c;
    s.dir = 1'b1;
    s.t   = -1;
    // PNs that pass only against the replaced state (new state: next PN 5000, window 0)
    old_pns = '{1000, 1001, 1001, 1003};
    kl.push(install_req(c, size_rand(), policy_all(), 0, 1000));
    wait_kl("rekey install 1");
    inl.done_min = 200;
    inl.done_max = 240;
    stale0       = inl.n_stale + inl.n_undecided;
    pass0        = inl.n_stale_pass;
    foreach (old_pns[i]) begin
      e.pn = old_pns[i];
      e.ok = 1'b1;
      inl.end_script.push_back(e);
      inl.start_script.push_back(s);
    end
    wait_cycles(10);
    kl.push(install_req(c, size_rand(), policy_all(), 0, 5000));
    wait_drained("rekey across install 1", 1'b1);
    if (inl.n_stale + inl.n_undecided != stale0 + old_pns.size() ||
        inl.n_stale_pass != pass0 + 3) begin
      jice_tb_report::fail($sformatf(
                           {
                             "rekey: %0d frame ends after the install (expected %0d), %0d passed ",
                             "against the replaced state (expected 3)"
                           },
                           inl.n_stale + inl.n_undecided - stale0,
                           old_pns.size(),
                           inl.n_stale_pass - pass0
                           ));
    end
    // Updates of the old frames (up to 31) must not move the new state (next PN 10, window 0):
    // then PN 12 passes, PN 9 fails
    old_pns = '{30, 31};
    new_pns = '{12, 9};
    foreach (old_pns[i]) begin
      e.pn = old_pns[i];
      e.ok = 1'b1;
      inl.end_script.push_back(e);
      inl.start_script.push_back(s);
    end
    wait_cycles(10);
    kl.push(install_req(c, size_rand(), policy_all(), 0, 10));
    wait_drained("rekey across install 2", 1'b1);
    inl.done_min = 0;
    inl.done_max = 80;
    foreach (new_pns[i]) begin
      e.pn = new_pns[i];
      e.ok = 1'b1;
      inl.end_script.push_back(e);
      inl.start_script.push_back(s);
    end
    wait_drained("rekey new state", 1'b1);
  endtask

  // Section 7: an install of c does not wait for open frames of another context d; zeroize all
  // waits for every open frame
  task drain_sequence(int unsigned c, int unsigned d);
    jice_tb_ctx_inl::start_t s;
    kl.push(install_req(c, size_rand(), policy_all(), 0, 0));
    kl.push(install_req(d, size_rand(), policy_all(), 0, 0));
    wait_kl("drain installs");
    inl.done_min = 2000;
    inl.done_max = 2100;
    s.ctx        = d;
    s.t          = -1;
    s.dir        = 1'b0;
    inl.start_script.push_back(s);
    s.dir = 1'b1;
    inl.start_script.push_back(s);
    wait_cycles(20);
    kl.push(install_req(c, size_rand(), policy_all(), 0, 0));
    wait_kl("drain install of c");
    if (kl.last_latency > 400) begin
      jice_tb_report::fail($sformatf(
                           "drain: the install of ctx %0d waited %0d cycles for frames of ctx %0d",
                           c,
                           kl.last_latency,
                           d
                           ));
    end
    $display("INFO: install of ctx %0d with frames of ctx %0d open: %0d cycles", c, d,
             kl.last_latency);
    kl.push(simple_req(KL_ZERO_ONE, c));
    wait_kl("drain zeroize one of c");
    if (kl.last_latency > 50) begin
      jice_tb_report::fail("drain: zeroize one waited for frames of another context");
    end
    kl.push(simple_req(KL_ZERO_ALL, 0));
    wait_kl("drain zeroize all");
    $display("INFO: zeroize all with frames open: %0d cycles", kl.last_latency);
    if (kl.last_latency < 1000) begin
      jice_tb_report::fail("drain: zeroize all did not wait for the open frames");
    end
    wait_drained("drain", 1'b1);
    inl.done_min = 0;
    inl.done_max = 80;
  endtask

  // Stored bits of code word i of a word with data_bits data bits and check bits at ecc_lsb
  function automatic void code_word_bits(int unsigned i, int unsigned data_bits,
                                         int unsigned ecc_lsb, ref int unsigned bits[$]);
    bits.delete();
    for (int unsigned j = 64 * i; j < 64 * i + 64 && j < data_bits; j++) bits.push_back(j);
    for (int unsigned k = 0; k < EccCheckBits; k++) bits.push_back(ecc_lsb + EccCheckBits * i + k);
  endfunction

  function automatic void two_bits(ref int unsigned bits[$], output int unsigned b1,
                                   output int unsigned b2);
    b1 = bits[$urandom_range(bits.size()-1)];
    do b2 = bits[$urandom_range(bits.size()-1)]; while (b2 == b1);
  endfunction

  // ECC events since the snapshot against the expected ones
  task ecc_expect(string what, longint unsigned key0, longint unsigned pn0, longint unsigned un0,
                  int unsigned key_exp, int unsigned pn_exp, int unsigned un_exp);
    if (n_key_corr - key0 != key_exp || n_pn_corr - pn0 != pn_exp || n_uncorr - un0 != un_exp) begin
      jice_tb_report::fail($sformatf(
                           {
                             "ECC %s: %0d corrected key reads, %0d corrected PN reads, %0d ",
                             "uncorrectable reads; expected %0d, %0d, %0d"
                           },
                           what,
                           n_key_corr - key0,
                           n_pn_corr - pn0,
                           n_uncorr - un0,
                           key_exp,
                           pn_exp,
                           un_exp
                           ));
    end
  endtask

  // The reports of the uncorrectable events since event u0 name word pn_word, code word cw and
  // context c
  task ecc_where(string what, longint unsigned u0, bit pn_word, int unsigned cw, int unsigned c);
    for (longint unsigned i = u0; i < n_uncorr; i++) begin
      if (ecc_events[i] != {pn_word, 8'(cw), 32'(c)}) begin
        jice_tb_report::fail($sformatf(
                             "ECC %s: event %0d reports PN word %0d, code word %0d, ctx %0d; %s",
                             what,
                             i,
                             ecc_events[i][40],
                             ecc_events[i][39:32],
                             ecc_events[i][31:0],
                             $sformatf(
                               "expected %0d, %0d, %0d", pn_word, cw, c
                             )
                             ));
      end
    end
  endtask

  task ecc_start(int unsigned c, bit dir);
    jice_tb_ctx_inl::start_t s;
    s.ctx = c;
    s.dir = dir;
    s.t   = -1;
    inl.start_script.push_back(s);
  endtask

  // The receive next PN of the current version of c, as a frame-end PN
  function automatic bit [31:0] rx_pn(int unsigned c);
    jice_tb_ctx_version v;
    v = model.current(c);
    return v.rx_lowest[31:0];
  endfunction

  // A validated frame of c whose frame end gives PN pn with ok
  task ecc_frame_end(int unsigned c, bit [31:0] pn, bit ok);
    jice_tb_ctx_inl::end_choice_t e;
    e.pn = pn;
    e.ok = ok;
    inl.end_script.push_back(e);
    ecc_start(c, 1'b1);
  endtask

  // Section 8: every code word of the key word, one and two flipped bits
  task ecc_key_word(int unsigned c);
    int unsigned     bits[$];
    int unsigned     b1;
    int unsigned     b2;
    longint unsigned k0;
    longint unsigned p0;
    longint unsigned u0;
    for (int unsigned i = 0; i < KeyEccWords; i++) begin
      code_word_bits(i, WordUsedBits, KeyEccLsb, bits);
      two_bits(bits, b1, b2);
      // One bit, found by a formatter read: corrected, counted once and written back, so the
      // next formatter read and the next frame start find no error
      k0 = n_key_corr;
      p0 = n_pn_corr;
      u0 = n_uncorr;
      vif.flip(0, c, b1);
      n_ecc_flips++;
      fmt.read_script.push_back(c);
      wait_drained("ECC key single, read");
      ecc_expect($sformatf("key code word %0d, bit %0d, read", i, b1), k0, p0, u0, 1, 0, 0);
      fmt.read_script.push_back(c);
      wait_drained("ECC key single, second read");
      ecc_start(c, 1'b0);
      wait_drained("ECC key single, start after the read");
      ecc_expect($sformatf("key code word %0d, bit %0d, written back after a read", i, b1), k0, p0,
                 u0, 1, 0, 0);
      // One bit, found by a frame start: the same through the inline read
      vif.flip(0, c, b2);
      n_ecc_flips++;
      ecc_start(c, 1'b0);
      wait_drained("ECC key single, start");
      fmt.read_script.push_back(c);
      wait_drained("ECC key single, read after the start");
      ecc_expect($sformatf("key code word %0d, bit %0d, written back after a start", i, b2), k0, p0,
                 u0, 2, 0, 0);
      // Two bits at once: both reads are refused, and the word is never written back (the
      // third read finds the same uncorrectable word)
      k0 = n_key_corr;
      u0 = n_uncorr;
      vif.flip(0, c, b1);
      vif.flip(0, c, b2);
      n_ecc_flips += 2;
      model.key_bad[c] = 1'b1;
      fmt.read_script.push_back(c);
      ecc_start(c, 1'b0);
      wait_drained("ECC key double");
      fmt.read_script.push_back(c);
      wait_drained("ECC key double, again");
      ecc_expect($sformatf("key code word %0d, bits %0d and %0d", i, b1, b2), k0, p0, u0, 0, 0, 3);
      ecc_where($sformatf("key code word %0d", i), u0, 1'b0, i, c);
      // Both bits back: the word reads clean
      vif.flip(0, c, b1);
      vif.flip(0, c, b2);
      model.key_bad[c] = 1'b0;
      k0 = n_key_corr;
      u0 = n_uncorr;
      fmt.read_script.push_back(c);
      wait_drained("ECC key restored");
      ecc_expect($sformatf("key code word %0d restored", i), k0, p0, u0, 0, 0, 0);
    end
  endtask

  // Section 8: every code word of the PN word
  task ecc_pn_word(int unsigned c);
    int unsigned     bits[$];
    int unsigned     b1;
    int unsigned     b2;
    longint unsigned k0;
    longint unsigned p0;
    longint unsigned u0;
    for (int unsigned j = 0; j < PnEccWords; j++) begin
      code_word_bits(j, PnDataBits, PnDataBits, bits);
      two_bits(bits, b1, b2);
      // One bit, read by a protect start (the PN it gives is checked bit-exact), then the next
      // start finds the word rewritten
      k0 = n_key_corr;
      p0 = n_pn_corr;
      u0 = n_uncorr;
      vif.flip(1, c, b1);
      n_ecc_flips++;
      ecc_start(c, 1'b0);
      wait_drained("ECC PN single, start", 1'b1);
      ecc_start(c, 1'b0);
      wait_drained("ECC PN single, next start", 1'b1);
      ecc_expect($sformatf("PN code word %0d, bit %0d, protect", j, b1), k0, p0, u0, 0, 1, 0);
      // One bit, read by a frame end that updates nothing (ok = 0): the corrected word is
      // written back, so the next frame end reads no error
      p0 = n_pn_corr;
      vif.flip(1, c, b1);
      n_ecc_flips++;
      ecc_frame_end(c, rx_pn(c), 1'b0);
      wait_drained("ECC PN single, end", 1'b1);
      ecc_frame_end(c, rx_pn(c), 1'b0);
      wait_drained("ECC PN single, next end", 1'b1);
      ecc_expect($sformatf("PN code word %0d, bit %0d, frame end", j, b1), k0, p0, u0, 0, 1, 0);
      // Two bits: a validated frame in flight finds them at its frame end (fails, updates
      // nothing), a protect start gets CTX_ERR and consumes no PN, the word is never written
      p0 = n_pn_corr;
      inl.done_min = 60;
      inl.done_max = 60;
      ecc_frame_end(c, rx_pn(c), 1'b1);
      wait_cycles(20);
      vif.flip(1, c, b1);
      vif.flip(1, c, b2);
      n_ecc_flips += 2;
      model.pn_bad[c] = 1'b1;
      wait_drained("ECC PN double, end", 1'b1);
      inl.done_min = 0;
      inl.done_max = 80;
      ecc_start(c, 1'b0);
      wait_drained("ECC PN double, start", 1'b1);
      ecc_expect($sformatf("PN code word %0d, bits %0d and %0d", j, b1, b2), k0, p0, u0, 0, 0, 2);
      ecc_where($sformatf("PN code word %0d", j), u0, 1'b1, j, c);
      // Both bits back: the state is the one before the errors (the next PN was not consumed)
      vif.flip(1, c, b1);
      vif.flip(1, c, b2);
      model.pn_bad[c] = 1'b0;
      u0 = n_uncorr;
      ecc_start(c, 1'b0);
      ecc_frame_end(c, rx_pn(c), 1'b1);
      wait_drained("ECC PN restored", 1'b1);
      ecc_expect($sformatf("PN code word %0d restored", j), k0, p0, u0, 0, 0, 0);
    end
  endtask

  task ecc_sequences(int unsigned c);
    kl.push(install_req(c, size_rand(), policy_all(), 4, 100));
    wait_kl("ECC install");
    fmt.enable = 1'b0;
    wait_drained("ECC start");
    inl.ready_pct = 100;
    ecc_key_word(c);
    ecc_pn_word(c);
    inl.ready_pct = 80;
    fmt.enable    = 1'b1;
    // A new install rewrites the word with fresh check bits
    kl.push(install_req(c, size_rand(), policy_all(), 4, 100));
    wait_kl("ECC reinstall");
    $display("%s", $sformatf({"INFO: ECC: %0d bits flipped in %0d key and %0d PN code words: %0d ",
                              "corrected key reads, %0d corrected PN reads, %0d uncorrectable ",
                              "reads"}, n_ecc_flips, KeyEccWords, PnEccWords, n_key_corr,
                               n_pn_corr, n_uncorr));
  endtask

  // The first code word (word index from base) whose address folds of contexts a and b differ
  function automatic int unsigned first_fold_diff(int unsigned base, int unsigned a,
                                                  int unsigned b);
    for (int unsigned w = 0; w < KeyEccWords; w++) begin
      if (ecc_fold(base + w, a) != ecc_fold(base + w, b)) return w;
    end
    return 0;
  endfunction

  // Section 8c: address faults. A read of the first context's row returns the last context's
  // stored word and the other way round, in the key RAM and in the PN RAM (the test hook of the
  // testbench top): each such read must decode as uncorrectable (the address is folded into the
  // check bits), so the formatter's record has ecc_error, a protect start gets CTX_ERR and
  // consumes no PN, a KL_READ_PN answers KLR_ECC_ERR; with the fault removed the words read clean
  task addr_fault_sequences();
    int unsigned     last;
    int unsigned     from;
    int unsigned     to;
    longint unsigned k0;
    longint unsigned p0;
    longint unsigned u0;
    last = NumContexts - 1;
    kl.push(install_req(0, size_rand(), policy_all(), 4, 100));
    kl.push(install_req(last, size_rand(), policy_all(), 4, 7000));
    wait_kl("address fault installs");
    fmt.enable = 1'b0;
    wait_drained("address fault start");
    inl.ready_pct = 100;
    for (int unsigned n = 0; n < 2; n++) begin
      from = (n == 0) ? 0 : last;
      to   = (n == 0) ? last : 0;
      // Key RAM: a formatter read and a protect start of the faulted context
      k0 = n_key_corr;
      p0 = n_pn_corr;
      u0 = n_uncorr;
      vif.af_ram  = 0;
      vif.af_from = from;
      vif.af_to   = to;
      vif.af_on   = 1'b1;
      model.key_bad[from] = 1'b1;
      fmt.read_script.push_back(from);
      wait_drained("address fault, key RAM, read");
      ecc_start(from, 1'b0);
      wait_drained("address fault, key RAM, start");
      // the other context still reads its own row
      fmt.read_script.push_back(to);
      wait_drained("address fault, key RAM, other context");
      ecc_expect($sformatf("key RAM row of ctx %0d read for ctx %0d", to, from), k0, p0, u0, 0, 0,
                 2);
      ecc_where("key RAM address fault", u0, 1'b0, first_fold_diff(0, from, to), from);
      vif.af_on = 1'b0;
      model.key_bad[from] = 1'b0;
      u0 = n_uncorr;
      fmt.read_script.push_back(from);
      ecc_start(from, 1'b0);
      wait_drained("address fault removed, key RAM");
      ecc_expect($sformatf("key RAM of ctx %0d without the fault", from), k0, p0, u0, 0, 0, 0);
      // PN RAM: a protect start and a PN read of the faulted context
      vif.af_ram = 1;
      vif.af_on  = 1'b1;
      model.pn_bad[from] = 1'b1;
      ecc_start(from, 1'b0);
      wait_drained("address fault, PN RAM, start");
      kl.push(pn_req(KL_READ_PN, from, 0));
      wait_kl("address fault, PN RAM, read PN");
      ecc_start(to, 1'b0);
      wait_drained("address fault, PN RAM, other context");
      ecc_expect($sformatf("PN RAM row of ctx %0d read for ctx %0d", to, from), k0, p0, u0, 0, 0,
                 2);
      ecc_where("PN RAM address fault", u0, 1'b1, first_fold_diff(EccPnWordBase, from, to), from);
      vif.af_on = 1'b0;
      model.pn_bad[from] = 1'b0;
      u0 = n_uncorr;
      ecc_start(from, 1'b0);
      wait_drained("address fault removed, PN RAM, start");
      kl.push(pn_req(KL_READ_PN, from, 0));
      wait_kl("address fault removed, PN RAM, read PN");
      wait_drained("address fault removed, PN RAM");
      ecc_expect($sformatf("PN RAM of ctx %0d without the fault", from), k0, p0, u0, 0, 0, 0);
    end
    inl.ready_pct = 80;
    fmt.enable    = 1'b1;
    $display("INFO: address faults between ctx 0 and ctx %0d: every faulted read uncorrectable",
             last);
  endtask

  // A key-load request whose response status must be exp (the agent checks the rest)
  task kl_expect(kl_req_t r, kl_status_e exp, string what);
    if (jice_tb_ctx_kl::expected(r) != exp && !jice_tb_ctx_kl::is_pn_op(r)) begin
      jice_tb_report::fail(
        $sformatf(
        "%s: the test expects status %0d, the agent %0d", what, exp, jice_tb_ctx_kl::expected(r)));
    end
    kl.push(r);
    wait_kl(what);
    if (kl.cur.exp != exp) begin
      jice_tb_report::fail($sformatf(
                           "%s: status %0d expected, the model gives %0d", what, exp, kl.cur.exp));
    end
  endtask

  // PN state of the current version of c against the values of the specification
  function automatic void pn_state(int unsigned c, bit [64:0] tx, bit [64:0] low, string what);
    jice_tb_ctx_version v;
    v = model.current(c);
    if (v.tx_next != tx || v.rx_lowest != low) begin
      jice_tb_report::fail($sformatf(
                           "%s: tx_next %017h lowest %017h, expected %017h %017h",
                           what,
                           v.tx_next,
                           v.rx_lowest,
                           tx,
                           low
                           ));
    end
  endfunction

  // Section 4 (XPN): the PN crosses 2^32 without reuse and ends at 2^64 - 1; install ranges
  task xpn_sequences(int unsigned c);
    jice_tb_ctx_inl::start_t s;
    bit [63:0]               first;
    s.ctx = c;
    s.dir = 1'b0;
    s.t   = -1;
    inl.ready_pct = 100;
    inl.log_ctx   = int'(c);
    // Across the 2^32 boundary: six consecutive 64-bit PNs, the SecTAG's 32 bits wrap to 0
    kl_expect(xpn_req(c, size_rand(), policy_all(), 0, 64'hFFFF_FFFD), KLR_OK, "XPN install 2^32");
    inl.pn_log.delete();
    repeat (6) inl.start_script.push_back(s);
    wait_drained("XPN across 2^32", 1'b1);
    first = 64'hFFFF_FFFD;
    if (inl.pn_log.size() != 6) jice_tb_report::fail("XPN across 2^32: frames missing");
    foreach (inl.pn_log[i]) begin
      if (inl.pn_log[i] != first + 64'(i)) begin
        jice_tb_report::fail(
          $sformatf(
          "XPN across 2^32: frame %0d PN %016h, expected %016h", i, inl.pn_log[i], first + 64'(i)));
      end
    end
    // The last PN 2^64 - 1, then exhausted (2^64)
    kl_expect(xpn_req(c, size_rand(), policy_all(), 0, 64'hFFFF_FFFF_FFFF_FFFE), KLR_OK,
              "XPN install near 2^64");
    inl.pn_log.delete();
    repeat (4) inl.start_script.push_back(s);
    wait_drained("XPN exhaustion", 1'b1);
    if (inl.pn_log.size() != 2 || inl.pn_log[1] != 64'hFFFF_FFFF_FFFF_FFFF) begin
      jice_tb_report::fail($sformatf(
                           "XPN exhaustion: %0d frames got a PN, expected 2", inl.pn_log.size()));
    end
    pn_state(c, PnEnd64, 65'hFFFF_FFFF_FFFF_FFFE, "XPN exhausted");
    // Install ranges: first and last legal value, the first illegal one
    kl_expect(install_req(c, size_rand(), policy_all(), 0, 32'hFFFF_FFFF), KLR_OK,
              "GCM-AES install at 2^32 - 1");
    inl.pn_log.delete();
    repeat (2) inl.start_script.push_back(s);
    wait_drained("GCM-AES last PN", 1'b1);
    if (inl.pn_log.size() != 1 || inl.pn_log[0] != 64'hFFFF_FFFF) begin
      jice_tb_report::fail("GCM-AES: the last PN 2^32 - 1 once, then exhausted");
    end
    pn_state(c, PnEnd32, 65'hFFFF_FFFF, "GCM-AES exhausted");
    begin
      kl_req_t r;
      r         = install_req(c, size_rand(), policy_all(), 0, 0);
      r.next_pn = 64'h1_0000_0000;
      kl_expect(r, KLR_BAD_PN, "GCM-AES install at 2^32");
      pn_state(c, PnEnd32, 65'hFFFF_FFFF, "refused install changes nothing");
    end
    kl_expect(xpn_req(c, size_rand(), policy_all(), XpnMaxWindow, 0), KLR_OK, "XPN window 2^30");
    pn_state(c, 65'd1, 65'd1, "XPN install at PN 0, window 2^30");
    kl_expect(xpn_req(c, size_rand(), policy_all(), XpnMaxWindow + 1, 5), KLR_BAD_WINDOW,
              "XPN window 2^30 + 1");
    kl_expect(install_req(c, size_rand(), policy_all(), 32'hFFFF_FFFF, 32'hFFFF_FFFF), KLR_OK,
              "GCM-AES window 2^32 - 1");
    pn_state(c, 65'hFFFF_FFFF, 65'd1, "GCM-AES install, window 2^32 - 1");
    kl_expect(xpn_req(c, size_rand(), policy_all(), 16, 64'hFFFF_FFFF_FFFF_FFFF), KLR_OK,
              "XPN install at 2^64 - 1");
    pn_state(c, 65'hFFFF_FFFF_FFFF_FFFF, 65'hFFFF_FFFF_FFFF_FFEF, "XPN install at 2^64 - 1");
    inl.log_ctx   = -1;
    inl.ready_pct = 80;
  endtask

  // A validated frame of c with SecTAG PN pn_lo and ok; its recovered PN is logged
  task rx_frame(int unsigned c, bit [31:0] pn_lo, bit ok);
    jice_tb_ctx_inl::start_t      s;
    jice_tb_ctx_inl::end_choice_t e;
    s.ctx = c;
    s.dir = 1'b1;
    s.t   = -1;
    e.pn  = pn_lo;
    e.ok  = ok;
    inl.end_script.push_back(e);
    inl.start_script.push_back(s);
  endtask

  // Section 5 (XPN): recovery of the upper half from the lowest acceptable PN, frames just below
  // and above it, across the 2^32 boundary and at the top epoch
  task recovery_sequences(int unsigned c);
    bit [63:0] exp_pn[$];
    bit        exp_ok[$];
    inl.ready_pct = 100;
    inl.log_ctx   = int'(c);
    // P = 0x1_FFFF_FFF0, window 16: lowest 0x1_FFFF_FFE0
    kl_expect(xpn_req(c, size_rand(), policy_all(), 16, 64'h1_FFFF_FFF0), KLR_OK,
              "recovery install");
    pn_state(c, 65'h1_FFFF_FFF0, 65'h1_FFFF_FFE0, "recovery install");
    inl.rx_log.delete();
    // at the lowest PN: same epoch; one below its low half: the epoch above (forged, ok 0);
    // the wrapped 32 bits 5: the epoch above, valid, lowest becomes 0x2_0000_0006 - 16
    rx_frame(c, 32'hFFFF_FFE0, 1'b1);
    rx_frame(c, 32'hFFFF_FFDF, 1'b0);
    rx_frame(c, 32'h0000_0005, 1'b1);
    wait_drained("recovery across 2^32", 1'b1);
    pn_state(c, 65'h1_FFFF_FFF0, 65'h1_FFFF_FFF6, "recovery across 2^32");
    // just below the new lowest (recovered into the epoch above), at it, just above it
    rx_frame(c, 32'hFFFF_FFF5, 1'b0);
    rx_frame(c, 32'hFFFF_FFF6, 1'b1);
    rx_frame(c, 32'hFFFF_FFF7, 1'b1);
    wait_drained("recovery at the lowest PN", 1'b1);
    exp_pn = '{
      64'h1_FFFF_FFE0,
      64'h2_FFFF_FFDF,
      64'h2_0000_0005,
      64'h2_FFFF_FFF5,
      64'h1_FFFF_FFF6,
      64'h1_FFFF_FFF7
    };
    if (inl.rx_log.size() != exp_pn.size()) begin
      jice_tb_report::fail("recovery: validated frames missing");
    end else begin
      foreach (exp_pn[i]) begin
        if (inl.rx_log[i] != exp_pn[i]) begin
          jice_tb_report::fail(
            $sformatf(
            "recovery: frame %0d recovered %016h, expected %016h", i, inl.rx_log[i], exp_pn[i]));
        end
      end
    end
    // Top epoch: lowest 0xFFFF_FFFF_0000_0010; 32 bits below its low half have no epoch above
    // (the recovered PN is below the lowest and fails), 32 bits above it pass
    kl_expect(pn_req(KL_SET_RX_PN, c, 64'hFFFF_FFFF_0000_0010), KLR_OK, "top epoch set");
    inl.rx_log.delete();
    rx_frame(c, 32'h0000_0005, 1'b1);
    rx_frame(c, 32'h0000_0020, 1'b1);
    rx_frame(c, 32'hFFFF_FFFF, 1'b1);
    wait_drained("recovery at the top epoch", 1'b1);
    exp_pn = '{64'h0000_0000_0000_0005, 64'hFFFF_FFFF_0000_0020, 64'hFFFF_FFFF_FFFF_FFFF};
    foreach (exp_pn[i]) begin
      if (i >= inl.rx_log.size() || inl.rx_log[i] != exp_pn[i]) begin
        jice_tb_report::fail($sformatf("top epoch: frame %0d not recovered to %016h", i, exp_pn[i]
                             ));
      end
    end
    // The frame with PN 2^64 - 1 and window 16 leaves the lowest PN at 2^64 - 16
    pn_state(c, 65'h1_FFFF_FFF0, 65'hFFFF_FFFF_FFFF_FFF0, "top epoch");
    inl.log_ctx   = -1;
    inl.ready_pct = 80;
  endtask

  // Section 5 (PN operations): sets only raise, reads change nothing, range and ECC errors
  task pn_op_sequences(int unsigned c);
    int unsigned bits[$];
    int unsigned b1;
    int unsigned b2;
    jice_tb_ctx_inl::start_t s;
    inl.ready_pct = 100;
    // A zeroized context reads zero
    kl_expect(simple_req(KL_ZERO_ONE, c), KLR_OK, "PN ops zeroize");
    kl_expect(pn_req(KL_READ_PN, c, 0), KLR_OK, "PN read of a zeroized context");
    // GCM-AES, P = 100, window 4: tx 100, lowest 96
    kl_expect(install_req(c, size_rand(), policy_all(), 4, 100), KLR_OK, "PN ops install");
    kl_expect(pn_req(KL_READ_PN, c, 64'hFFFF_FFFF_FFFF_FFFF), KLR_OK, "PN read");
    pn_state(c, 65'd100, 65'd96, "PN read");
    kl_expect(pn_req(KL_SET_TX_PN, c, 50), KLR_OK, "set tx below");
    pn_state(c, 65'd100, 65'd96, "set tx below: unchanged");
    kl_expect(pn_req(KL_SET_TX_PN, c, 0), KLR_OK, "set tx 0");
    kl_expect(pn_req(KL_SET_TX_PN, c, 200), KLR_OK, "set tx 200");
    pn_state(c, 65'd200, 65'd96, "set tx 200");
    s.ctx = c;
    s.dir = 1'b0;
    s.t   = -1;
    inl.pn_log.delete();
    inl.log_ctx = int'(c);
    inl.start_script.push_back(s);
    wait_drained("protect after set", 1'b1);
    if (inl.pn_log.size() != 1 || inl.pn_log[0] != 64'd200) begin
      jice_tb_report::fail("the protect after KL_SET_TX_PN 200 did not take PN 200");
    end
    kl_expect(pn_req(KL_SET_RX_PN, c, 0), KLR_OK, "set rx 0");
    pn_state(c, 65'd201, 65'd96, "set rx 0: unchanged");
    kl_expect(pn_req(KL_SET_RX_PN, c, 150), KLR_OK, "set rx 150");
    rx_frame(c, 149, 1'b1);
    rx_frame(c, 150, 1'b1);
    wait_drained("validate after set rx", 1'b1);
    pn_state(c, 65'd201, 65'd150, "set rx 150 and frames 149, 150 (window 4)");
    kl_expect(pn_req(KL_SET_TX_PN, c, 64'h1_0000_0000), KLR_BAD_PN, "set tx 2^32, 32-bit PNs");
    kl_expect(pn_req(KL_SET_RX_PN, c, 64'h8000_0000_0000_0000), KLR_BAD_PN,
              "set rx 2^63, 32-bit PNs");
    kl_expect(pn_req(KL_SET_TX_PN, c, 64'hFFFF_FFFF), KLR_OK, "set tx 2^32 - 1");
    inl.pn_log.delete();
    repeat (2) inl.start_script.push_back(s);
    wait_drained("protect at 2^32 - 1", 1'b1);
    if (inl.pn_log.size() != 1) jice_tb_report::fail("set tx 2^32 - 1: one frame, then exhausted");
    kl_expect(pn_req(KL_SET_TX_PN, c, 5), KLR_OK, "set tx on an exhausted context");
    pn_state(c, PnEnd32, 65'd150, "exhausted stays exhausted");
    kl_expect(pn_req(KL_SET_RX_PN, c, 64'hFFFF_FFFF), KLR_OK, "set rx 2^32 - 1");
    pn_state(c, PnEnd32, 65'hFFFF_FFFF, "set rx 2^32 - 1");
    // XPN: the whole 64-bit range
    kl_expect(xpn_req(c, size_rand(), policy_all(), 0, 7), KLR_OK, "PN ops XPN install");
    kl_expect(pn_req(KL_SET_TX_PN, c, 64'h100_0000_0000), KLR_OK, "XPN set tx 2^40");
    kl_expect(pn_req(KL_SET_RX_PN, c, 64'hFFFF_FFFF_FFFF_FFFF), KLR_OK, "XPN set rx 2^64 - 1");
    kl_expect(pn_req(KL_READ_PN, c, 0), KLR_OK, "XPN read");
    pn_state(c, 65'h100_0000_0000, 65'hFFFF_FFFF_FFFF_FFFF, "XPN sets");
    kl_expect(pn_req(KL_SET_TX_PN, c, 64'hFFFF_FFFF_FFFF_FFFF), KLR_OK, "XPN set tx 2^64 - 1");
    pn_state(c, 65'hFFFF_FFFF_FFFF_FFFF, 65'hFFFF_FFFF_FFFF_FFFF, "XPN set tx 2^64 - 1");
    // Refused: context out of range, operations 6 and 7
    if (NumContexts < 256) begin
      kl_expect(pn_req(KL_READ_PN, NumContexts, 0), KLR_BAD_CTX, "PN read, context out of range");
    end
    kl_expect(simple_req(kl_op_e'(3'd6), c), KLR_BAD_OP, "op 6");
    kl_expect(simple_req(kl_op_e'(3'd7), c), KLR_BAD_OP, "op 7");
    // An uncorrectable PN word: every PN operation answers KLR_ECC_ERR and writes nothing;
    // a single-bit error is corrected and the state read exactly
    code_word_bits(1, PnDataBits, PnDataBits, bits);
    two_bits(bits, b1, b2);
    vif.flip(1, c, b1);
    kl_expect(pn_req(KL_READ_PN, c, 0), KLR_OK, "PN read, single-bit error");
    vif.flip(1, c, b1);
    vif.flip(1, c, b2);
    model.pn_bad[c] = 1'b1;
    kl_expect(pn_req(KL_SET_TX_PN, c, 9), KLR_ECC_ERR, "set tx, uncorrectable");
    kl_expect(pn_req(KL_READ_PN, c, 0), KLR_ECC_ERR, "read, uncorrectable");
    vif.flip(1, c, b1);
    vif.flip(1, c, b2);
    model.pn_bad[c] = 1'b0;
    kl_expect(pn_req(KL_READ_PN, c, 0), KLR_OK, "read, restored");
    pn_state(c, 65'hFFFF_FFFF_FFFF_FFFF, 65'hFFFF_FFFF_FFFF_FFFF, "restored");
    inl.log_ctx   = -1;
    inl.ready_pct = 80;
  endtask

  // Section 5 (PN operations under traffic): reads and sets of c answer 3 cycles after their R
  // slot (6 to 8 cycles after the request) while frames and reads of other contexts run
  task pn_op_traffic(int unsigned c);
    int unsigned save_hot[$];
    save_hot = inl.hot;
    inl.hot.delete();
    for (int unsigned d = 0; d < NumContexts && inl.hot.size() < 4; d++) begin
      if (d != c) inl.hot.push_back(d);
    end
    for (int unsigned d = 0; d < inl.hot.size(); d++) begin
      kl.push(xpn_req(inl.hot[d], size_rand(), policy_all(), 8, 64'hFFFF_FFF0));
    end
    kl_expect(xpn_req(c, size_rand(), policy_all(), 8, 64'hFFFF_FFF0), KLR_OK, "traffic install");
    inl.enable    = 1'b1;
    inl.start_pct = 60;
    for (int unsigned i = 0; i < 40; i++) begin
      kl_op_e op;
      op = kl_op_e'(3'd3 + 3'($urandom_range(2)));
      kl.push(pn_req(op, c, 64'hFFFF_FFF0 + 64'(i * 3)));
      wait_kl("PN operations under traffic");
    end
    inl.enable    = 1'b0;
    inl.start_pct = 30;
    wait_drained("PN operations under traffic", 1'b1);
    inl.hot = save_hot;
  endtask

  // Threshold events: once per key at the threshold of each suite, installs above it at once,
  // several contexts pending while the register file takes none
  task threshold_sequences(int unsigned c);
    jice_tb_ctx_inl::start_t s;
    longint unsigned         n0;
    inl.ready_pct = 100;
    s.ctx = c;
    s.dir = 1'b0;
    s.t   = -1;
    model.pn_thresh  = 32'h0000_1000;
    model.xpn_thresh = 64'h2_0000_0000;
    wait_cycles(4);
    n0 = model.n_events;
    // 32-bit PNs: 0xFFE and 0xFFF raise nothing, 0x1000 raises the event, 0x1001 nothing more
    kl_expect(install_req(c, size_rand(), policy_all(), 0, 32'h0FFE), KLR_OK, "threshold install");
    repeat (4) inl.start_script.push_back(s);
    wait_drained("threshold, 32-bit PNs", 1'b1);
    if (model.n_events != n0 + 1) jice_tb_report::fail("threshold: one event at PN 0x1000");
    // XPN: below at 2^33 - 1, the event at 2^33
    kl_expect(xpn_req(c, size_rand(), policy_all(), 0, 64'h1_FFFF_FFFF), KLR_OK,
              "threshold XPN install");
    repeat (3) inl.start_script.push_back(s);
    wait_drained("threshold, XPN", 1'b1);
    if (model.n_events != n0 + 2) jice_tb_report::fail("threshold: one event at PN 2^33");
    // A set above the threshold warns at once, a second set does not
    kl_expect(install_req(c, size_rand(), policy_all(), 0, 5), KLR_OK, "threshold reinstall");
    kl_expect(pn_req(KL_SET_TX_PN, c, 32'h2000), KLR_OK, "threshold set");
    kl_expect(pn_req(KL_SET_TX_PN, c, 32'h3000), KLR_OK, "threshold set again");
    wait_drained("threshold, set", 1'b1);
    if (model.n_events != n0 + 3) jice_tb_report::fail("threshold: one event for two sets");
    // Installs above the threshold on several contexts while no event is taken: all pending,
    // then reported one at a time
    event_ready_pct = 0;
    for (int unsigned d = 0; d < NumContexts && d < 8; d++) begin
      kl.push(install_req(d, size_rand(), policy_all(), 0, 32'h8000));
    end
    wait_kl("threshold, installs above it");
    wait_cycles(20);
    event_ready_pct = 30;
    wait_drained("threshold, pending events", 1'b1);
    if (model.n_events < n0 + 3 + ((NumContexts < 8) ? NumContexts : 8)) begin
      jice_tb_report::fail("threshold: an event of a pending context was lost");
    end
    event_ready_pct  = 50;
    model.pn_thresh  = SpecPnThreshReset;
    model.xpn_thresh = SpecXpnThreshReset;
    inl.ready_pct    = 80;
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
    read_rate();
    // Section 3
    fmt.hot.delete();
    inl.hot.delete();
    for (int unsigned c = 0; c < ((NumContexts < 6) ? NumContexts : 6); c++) begin
      fmt.hot.push_back(c);
      inl.hot.push_back(c);
    end
    fmt.enable = 1'b1;
    inl.enable = 1'b1;
    foreach (rand_flips[c]) rand_flips[c] = 0;
    for (int unsigned i = 0; i < n_rand_ops; i++) begin
      rand_flip();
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
    rand_flip_cleanup();
    // Sections 4 to 6, with formatter traffic on other contexts
    fmt.enable = 1'b1;
    pn_sequences((NumContexts > 7) ? 7 : NumContexts - 1);
    replay_sequences((NumContexts > 8) ? 8 : 0);
    xpn_sequences((NumContexts > 13) ? 13 : 5);
    recovery_sequences((NumContexts > 13) ? 13 : 5);
    pn_op_sequences((NumContexts > 14) ? 14 : 6);
    pn_op_traffic((NumContexts > 14) ? 14 : 6);
    threshold_sequences((NumContexts > 15) ? 15 : 7);
    epoch_sequence((NumContexts > 9) ? 9 : 1);
    rekey_sequence((NumContexts > 9) ? 9 : 1);
    drain_sequence((NumContexts > 11) ? 11 : 2, (NumContexts > 12) ? 12 : 3);
    ecc_sequences((NumContexts > 10) ? 10 : 4);
    ecc_scrub_traffic((NumContexts > 10) ? 10 : 4);
    addr_fault_sequences();
    // Section 9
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
    end_bound_sequence();
    // Section 10
    warm_reset();
    report();
  endtask

  // The next key-load operation of the frame-end bound on context c (no frame of c in flight):
  // a PN operation, a zeroize one or an install of either suite
  function kl_req_t end_bound_op(int unsigned c);
    int unsigned k;
    bit [31:0]   v;
    k = $urandom_range(99);
    v = 32'($urandom_range(32'h000F_FFFF));
    if (k < 25) return pn_req(KL_SET_TX_PN, c, 64'(v));
    if (k < 50) return pn_req(KL_SET_RX_PN, c, 64'(v));
    if (k < 75) return pn_req(KL_READ_PN, c, 0);
    if (k < 87) return simple_req(KL_ZERO_ONE, c);
    if (k < 94) return install_req(c, size_rand(), policy_all(), $urandom_range(8), v);
    return xpn_req(c, size_rand(), policy_all(), $urandom_range(8), 64'(v));
  endfunction

  // A frame start of the frame-end bound: protect or validate, the SecTAG PN near the lowest
  // acceptable PN of the context's version
  function jice_tb_ctx_inl::start_t end_bound_start(int unsigned c);
    jice_tb_ctx_inl::start_t s;
    s.ctx = c;
    s.dir = ($urandom_range(99) < 60);
    s.pn  = inl.rand_pn(model.current(c));
    s.ok  = ($urandom_range(99) < 85);
    s.t   = -1;
    return s;
  endfunction

  // Section 9 (continued): the frame-end bound (doc/ctx.rst, "Inline frame start and frame
  // end"). Frame starts on four contexts are offered back to back (every start response and
  // end response taken at once, so the store takes them as fast as it can), with frame results
  // 0 to 12 cycles after the start response, so that the frame ends of the validated frames are
  // first offered at every phase relative to the starts. Key-load operations on a fifth context
  // (PN operations, zeroize one, install) run back to back meanwhile, each request offered in
  // the cycle after the response before it was taken, so that their R slots and W writes meet
  // the starts' W writes and the frame ends. At the end a zeroize all is taken with frames open.
  // The inline stand-in checks every frame end's wait and response cycle; the frame ends of
  // this section are reported by their wait.
  task end_bound_sequence();
    int unsigned     fc[$];
    int unsigned     oc;
    int unsigned     keep_inl;
    int unsigned     keep_kl;
    int unsigned     keep_slots;
    int unsigned     n_ops;
    longint          t0;
    longint unsigned h0  [InlEndWaitMax+2];
    longint unsigned p0  [4];
    longint unsigned b0;
    longint unsigned e0;
    string           hist;
    for (int unsigned c = 0; c < 4; c++) begin
      fc.push_back(c);
      kl.push(install_req(c, size_rand(), policy_all(), $urandom_range(8), $urandom_range(7)));
    end
    oc = 5;
    kl.push(install_req(oc, size_rand(), policy_all(), 0, 0));
    wait_kl("frame-end bound: installs");
    keep_inl        = inl.ready_pct;
    keep_kl         = kl.ready_pct;
    keep_slots      = slots.ready_pct;
    inl.ready_pct   = 100;
    kl.ready_pct    = 100;
    slots.ready_pct = 100;
    inl.done_min    = 0;
    inl.done_max    = 12;
    h0              = inl.end_wait_hist;
    p0              = inl.end_phase_hist;
    b0              = inl.n_end_behind;
    e0              = inl.n_end;
    n_ops           = 0;
    t0              = cycle;
    // Operations back to back, then the zeroize all, while the starts keep coming
    while (n_ops <= n_end_ops || !kl.idle()) begin
      @(posedge vif.clk_i);
      if (kl.ops.size() == 0 && n_ops < n_end_ops) begin
        kl.push(end_bound_op(oc));
        n_ops++;
      end else if (kl.ops.size() == 0 && n_ops == n_end_ops) begin
        kl.push(simple_req(KL_ZERO_ALL, 0));
        n_ops++;
      end
      if (inl.start_script.size() < 2 && inl.start_pend.size() + inl.start_taken.size() +
          inl.frames.size() + inl.end_pend.size() < 16) begin
        inl.start_script.push_back(end_bound_start(fc[$urandom_range(fc.size()-1)]));
      end
      if (cycle - t0 > stall_limit * 4) begin
        jice_tb_report::fail("frame-end bound: key-load operations not done");
        break;
      end
    end
    wait_drained("frame-end bound", 1'b1);
    inl.ready_pct   = keep_inl;
    kl.ready_pct    = keep_kl;
    slots.ready_pct = keep_slots;
    inl.done_max    = 80;
    hist            = "";
    for (int unsigned w = 0; w <= InlEndWaitMax + 1; w++) begin
      hist = {
        hist,
        (w == 0) ? "" : ", ",
        (w > InlEndWaitMax) ? $sformatf(">%0d", InlEndWaitMax) : $sformatf("%0d", w),
        $sformatf(": %0d", inl.end_wait_hist[w] - h0[w])
      };
    end
    $display("INFO: frame-end bound: %0d frame ends in %0d cycles with %0d key-load operations",
             inl.n_end - e0, cycle - t0, n_ops);
    $display("INFO: frame-end bound: frame ends by wait in cycles {%s}", hist);
    $display(
      "%s",
      $sformatf(
        {"INFO: frame-end bound: worst wait of the test %0d (%0d with the cycles of held end ",
         "responses); %0d first offered while the end before was in flight; first offers ",
         "0/1/2/3+ cycles after a start taken: %0d/%0d/%0d/%0d"}, inl.end_wait_worst,
          inl.end_offer_worst, inl.n_end_behind - b0, inl.end_phase_hist[0] - p0[0],
          inl.end_phase_hist[1] - p0[1], inl.end_phase_hist[2] - p0[2],
          inl.end_phase_hist[3] - p0[3]));
    for (int unsigned p = 0; p < 3; p++) begin
      if (inl.end_phase_hist[p] == p0[p]) begin
        jice_tb_report::fail(
          $sformatf("frame-end bound: no frame end first offered %0d cycles after a start", p));
      end
    end
  endtask

  // Section 10: reset while installed keys are read and an install computes its powers
  task warm_reset();
    int unsigned n;
    n = (NumContexts < 4) ? NumContexts : 4;
    fmt.hot.delete();
    inl.hot.delete();
    for (int unsigned c = 0; c < n; c++) begin
      kl.push(install_req(c, size_rand(), policy_all(), 3, 0));
      fmt.hot.push_back(c);
      inl.hot.push_back(c);
    end
    wait_kl("warm reset: installs");
    fmt.enable = 1'b1;
    inl.enable = 1'b1;
    wait_cycles(200);
    kl.push(install_req(n - 1, size_rand(), policy_all(), 3, 0));
    wait_cycles(slots.aes_latency / 2 + 3);
    // The phase only shows something when the RAM output holds an installed key at the reset
    if (is_zero_key_word(vif.probe_ram_out)) begin
      jice_tb_report::fail("warm reset: the key RAM output holds no key before the reset");
    end
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    @(negedge vif.clk_i);
    reset_dut();
    fmt.enable = 1'b1;
    inl.enable = 1'b1;
    wait_cycles(NumContexts / 2 + 8);
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("warm reset sweep");
    if (kl.n_sweeps != 2) begin
      jice_tb_report::fail($sformatf("warm reset: %0d reset sweeps seen, 2 expected", kl.n_sweeps));
    end
    kl.push(install_req(0, size_rand(), policy_all(), 3, 0));
    wait_kl("warm reset: install after the sweep");
    wait_drained("warm reset: end");
  endtask

  // Section 2b: formatter read rate. Reads on a few contexts offered in every cycle with no
  // other port user: one read is taken per cycle while every response is taken at once
  // ("Formatter context reads", "Throughput"); with responses taken at random, no response is
  // lost or reordered (the stand-in checks each against its read) and the rate is reported.
  task read_rate();
    int unsigned     keep_alloc;
    int unsigned     keep_ready;
    int unsigned     keep_hold;
    int unsigned     keep_long;
    longint unsigned n0;
    localparam int unsigned Window = 200;
    keep_alloc = fmt.alloc_pct;
    keep_ready = fmt.ready_pct;
    keep_hold  = fmt.hold_max;
    keep_long  = fmt.long_pct;
    fmt.hot.delete();
    for (int unsigned c = 0; c < ((NumContexts < 4) ? NumContexts : 4); c++) fmt.hot.push_back(c);
    fmt.alloc_pct = 100;
    fmt.ready_pct = 100;
    fmt.hold_max  = 0;
    fmt.long_pct  = 0;
    fmt.enable    = 1'b1;
    wait_cycles(20);
    n0 = fmt.n_reads;
    wait_cycles(Window);
    $display("INFO: formatter read rate: %0d reads in %0d cycles, responses always taken",
             fmt.n_reads - n0, Window);
    if (fmt.n_reads - n0 != Window) begin
      jice_tb_report::fail(
        $sformatf(
        "formatter reads: %0d in %0d cycles, specified one per cycle", fmt.n_reads - n0, Window));
    end
    fmt.ready_pct = 50;
    wait_cycles(20);
    n0 = fmt.n_reads;
    wait_cycles(Window);
    $display(
      "INFO: formatter read rate: %0d reads in %0d cycles, responses taken at random (50 %%)",
      fmt.n_reads - n0, Window);
    fmt.enable = 1'b0;
    wait_drained("read rate");
    fmt.alloc_pct = keep_alloc;
    fmt.ready_pct = keep_ready;
    fmt.hold_max  = keep_hold;
    fmt.long_pct  = keep_long;
  endtask

  // Section 3: a single-bit error in one code word of a random hot context's key word, each
  // code word of a context flipped once at most (no two errors in one code word). Write-backs
  // race with the random installs and zeroizes: a write-back of a replaced word would bring the
  // old version back, which the formatter and inline stand-ins reject.
  task rand_flip();
    int unsigned c;
    int unsigned bits[$];
    if ($urandom_range(3) != 0) return;
    // Not into a zeroize all: the check after it wants a zero RAM output, not a flipped bit
    if (kl.busy && kl.cur.req.op == KL_ZERO_ALL) return;
    foreach (kl.ops[i]) if (kl.ops[i].req.op == KL_ZERO_ALL) return;
    c = fmt.pick_ctx();
    if (rand_flips[c] >= KeyEccWords) return;
    code_word_bits(rand_flips[c], WordUsedBits, KeyEccLsb, bits);
    vif.flip(0, c, bits[$urandom_range(bits.size()-1)]);
    rand_flips[c]++;
    n_rand_flips++;
  endtask

  // After section 3: one read of every context flipped there clears what is left, so that the
  // exact ECC counts of later sections see no old error
  // (one context at a time, so that each read finds the write-back register free)
  task rand_flip_cleanup();
    foreach (rand_flips[c]) begin
      if (rand_flips[c] != 0) begin
        fmt.read_script.push_back(c);
        wait_drained("flip cleanup");
      end
    end
    $display("INFO: section 3: %0d single-bit errors in key words under random operations",
             n_rand_flips);
  endtask

  // Until a corrected key read is seen after the snapshot k0 (error after stall_limit cycles)
  task wait_corrected(longint unsigned k0, string what);
    longint t0;
    t0 = cycle;
    while (n_key_corr == k0) begin
      @(posedge vif.clk_i);
      if (cycle - t0 > stall_limit) begin
        jice_tb_report::fail($sformatf("%s: no corrected read in %0d cycles", what, stall_limit));
        return;
      end
    end
  endtask

  // Section 8b: ECC write-back under traffic. (1) Formatter reads with backpressure and frame
  // starts run on other contexts; a single-bit error of context c is found by one read of c,
  // written back in a free port cycle, and a read of c 40 cycles later finds none: one
  // corrected read per flip. (2) Reads of c in every cycle keep the port busy, so the
  // write-back of a flipped word waits; an install of c then writes the new word and must drop
  // it (a dropped write-back is counted through the probe; reads after the install must return
  // the new version, also after the traffic stops).
  task ecc_scrub_traffic(int unsigned c);
    int unsigned     bits[$];
    longint unsigned k0;
    longint unsigned p0;
    longint unsigned u0;
    longint unsigned d0;
    int unsigned     keep_alloc;
    int unsigned     keep_ready;
    int unsigned     keep_hold;
    int unsigned     keep_long;
    keep_alloc = fmt.alloc_pct;
    keep_ready = fmt.ready_pct;
    keep_hold  = fmt.hold_max;
    keep_long  = fmt.long_pct;
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("write-back under traffic, start");
    fmt.hot.delete();
    inl.hot.delete();
    for (int unsigned o = 0; o < 6; o++) begin
      if (o != c && o < NumContexts) begin
        fmt.hot.push_back(o);
        inl.hot.push_back(o);
      end
    end
    fmt.alloc_pct = 50;
    fmt.ready_pct = 70;
    fmt.hold_max  = 6;
    fmt.long_pct  = 0;
    fmt.enable    = 1'b1;
    inl.enable    = 1'b1;
    for (int unsigned i = 0; i < KeyEccWords; i++) begin
      k0 = n_key_corr;
      p0 = n_pn_corr;
      u0 = n_uncorr;
      code_word_bits(i, WordUsedBits, KeyEccLsb, bits);
      vif.flip(0, c, bits[$urandom_range(bits.size()-1)]);
      n_ecc_flips++;
      fmt.read_script.push_back(c);
      wait_corrected(k0, "write-back under traffic");
      wait_cycles(40);
      fmt.read_script.push_back(c);
      wait_cycles(40);
      ecc_expect($sformatf("code word %0d, written back under traffic", i), k0, p0, u0, 1, 0, 0);
    end
    fmt.enable = 1'b0;
    inl.enable = 1'b0;
    wait_drained("write-back under traffic");
    // (2) a pending write-back dropped by the install of its context
    fmt.hot.delete();
    fmt.hot.push_back(c);
    fmt.alloc_pct = 100;
    fmt.ready_pct = 100;
    fmt.hold_max  = 0;
    d0            = n_scrub_drop;
    fmt.enable    = 1'b1;
    wait_cycles(10);
    code_word_bits(0, WordUsedBits, KeyEccLsb, bits);
    vif.flip(0, c, bits[$urandom_range(bits.size()-1)]);
    n_ecc_flips++;
    wait_cycles(5);
    kl.push(install_req(c, size_rand(), policy_all(), 4, 100));
    wait_kl("write-back dropped by an install");
    wait_cycles(20);
    fmt.enable = 1'b0;
    wait_drained("write-back dropped by an install");
    k0 = n_key_corr;
    p0 = n_pn_corr;
    u0 = n_uncorr;
    fmt.read_script.push_back(c);
    wait_drained("after the dropped write-back");
    ecc_expect("read after the install that dropped a write-back", k0, p0, u0, 0, 0, 0);
    $display("INFO: ECC write-back: %0d dropped", n_scrub_drop - d0);
    if (n_scrub_drop == d0) begin
      jice_tb_report::fail("ECC write-back: the install did not meet a pending write-back");
    end
    // (3) A corrected word read in the cycle before a key-load write to its context (zeroize
    // one of c: request taken in cycle t, write in t + 3) is at the RAM output in the write
    // cycle and must not be kept: reads of c in every cycle, the bit flipped between the reads
    // of cycles t + 1 and t + 2, the traffic stopped so that the port has free cycles after the
    // write. A kept word would be written back over the zero word: the read after the response
    // must return the zeroized version and find no error.
    kl.push(install_req(c, size_rand(), policy_all(), 4, 100));
    wait_kl("write-back before a write, install");
    fmt.enable = 1'b1;
    wait_cycles(10);
    kl.push(simple_req(KL_ZERO_ONE, c));
    do @(negedge vif.clk_i); while (!(kl.busy && cycle == kl.t_req + 1));
    k0 = n_key_corr;
    p0 = n_pn_corr;
    u0 = n_uncorr;
    code_word_bits(1, WordUsedBits, KeyEccLsb, bits);
    vif.flip(0, c, bits[$urandom_range(bits.size()-1)]);
    n_ecc_flips++;
    fmt.enable = 1'b0;
    wait_kl("write-back before a write, zeroize");
    wait_drained("write-back before a write");
    // exactly the read of cycle t + 2 found the flipped bit (later reads find the zero word)
    ecc_expect("the read before the zeroize write", k0, p0, u0, 1, 0, 0);
    k0 = n_key_corr;
    p0 = n_pn_corr;
    u0 = n_uncorr;
    fmt.read_script.push_back(c);
    wait_drained("after the zeroize");
    ecc_expect("read after a zeroize that met a corrected read", k0, p0, u0, 0, 0, 0);
    fmt.alloc_pct = keep_alloc;
    fmt.ready_pct = keep_ready;
    fmt.hold_max  = keep_hold;
    fmt.long_pct  = keep_long;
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
    $display("%s",
             $sformatf(
               {"INFO: %0d ends after a newer install passed against the replaced state, %0d ",
                "failed across a zeroize all, %0d failed on a corrupt PN word; %0d CTX_ERR ",
                "starts, %0d ecc_error records"}, inl.n_stale_pass, inl.n_zero_all_fail,
                 inl.n_ecc_end, inl.n_ctx_err, fmt.n_ecc_record));
    if (kl.n_refused == 0 || fmt.n_two_ver == 0 || fmt.n_new_in_window == 0 ||
        inl.n_protect == 0 || inl.n_validate == 0 || inl.n_no_key == 0 || inl.n_policy == 0 ||
        inl.n_exhaust == 0 || inl.n_pass == 0 || inl.n_fail == 0 || inl.n_update == 0 ||
        inl.n_stale + inl.n_undecided == 0 || inl.n_stale_pass == 0 ||
        inl.n_zero_all_fail == 0 || inl.n_ctx_err == 0 || inl.n_ecc_end == 0 ||
        fmt.n_ecc_record == 0 || n_key_corr == 0 || n_pn_corr == 0 || n_uncorr == 0) begin
      jice_tb_report::fail("a case of the test plan was not reached (see the INFO lines)");
    end
  endtask

endclass : jice_tb_ctx_test
