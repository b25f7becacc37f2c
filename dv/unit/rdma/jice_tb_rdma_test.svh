// Test of jice_rdma, run in one simulation, phase by phase, each drained before the next:
//   sweep   single-segment streams over every start offset 0..DataBytes-1 with lengths
//           1..2*DataBytes+2, lengths 1..300, starts just below 4 KiB boundaries, 1..5
//           segments per stream (scattered, contiguous, overlapping), long segments up to
//           65535 bytes; random latency, reordering and backpressure
//   errors  SLVERR and DECERR on every beat position 0..15 of 16-beat bursts (aligned and
//           unaligned starts, one and two error beats), then random error beats in random
//           streams mixed with clean streams; every beat position and both responses must
//           have been hit
//   random  random streams under changing latency (1..150), reordering, interleaving and
//           backpressure on AR, R, requests and data, with occasional error beats
//   reset   reset asserted in the middle of traffic, three times, then fresh traffic
//   stale   the design alone reset with bursts outstanding (the slave keeps answering them):
//           every beat after the reset is dropped and pulses stale_rsp_o, then fresh traffic
//   bench   fixed latency of 50, 100 and 200 cycles, no backpressure, in-order R, one long
//           aligned stream each; the bus must reach MaxReadBursts outstanding bursts
// Expected words come from jice_tb_rd_stream (byte model). Checks in every cycle: idle_o low
// while bursts are outstanding or requested words are missing, stale_rsp_o only in the stale
// phase, a watchdog on progress.
// Plusargs: +seed=N, +max_cycles=N, +bench_min_pm=N (fail the 50-cycle benchmark below N/1000
// words per cycle; 0 reports only), +bench_long_min_pm=N (the same for 100 and 200 cycles),
// +phases=MASK (bit 0 sweep, 1 errors, 2 random, 3 reset, 4 bench, 5 stale).
class jice_tb_rdma_test;

  localparam int unsigned Db = DataBytes;

  virtual jice_tb_rst_if rst_vif;
  virtual jice_tb_rdma_port_if vif;
  jice_tb_byte_mem mem;
  jice_tb_axi_rd_slave slv;
  jice_tb_rd_sink sink;
  jice_tb_hs_src #(jice_rd_req_t) req;
  jice_tb_addr_alloc alloc;

  int unsigned next_sid = 0;
  longint unsigned max_cycles = 4_000_000;
  int unsigned wd_limit = 20_000;
  longint unsigned last_progress = 0;
  bit in_reset = 1'b0;
  bit shuffle = 1'b0;  // re-draw the knobs every shuffle_period cycles
  int unsigned shuffle_period = 700;
  int unsigned bench_min_pm = 950;
  int unsigned bench_long_min_pm = 0;
  bit [5:0] phases = 6'h3f;
  int unsigned n_streams = 0;
  // reset of the design alone: the slave keeps running and its beats are stale
  bit dut_reset_only = 1'b0;
  bit stale_window = 1'b0;  // stale beats expected
  bit r_xfer = 1'b0;  // an R beat transfers at the coming edge
  int unsigned n_r_live = 0;  // R beats taken by the design out of reset
  int unsigned n_stale = 0;  // stale_rsp_o pulses

  function new(virtual jice_tb_rst_if rst_vif_i, virtual jice_tb_rdma_port_if vif_i,
               virtual jice_tb_axi_rd_if axi_vif_i);
    rst_vif = rst_vif_i;
    vif = vif_i;
    mem = new();
    slv = new(axi_vif_i, mem, SpecMaxReadBursts);
    sink = new(vif_i);
    req = new();
    alloc = new(64'h0000_0010_0000);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("bench_min_pm=%d", bench_min_pm));
    void'($value$plusargs("bench_long_min_pm=%d", bench_long_min_pm));
    void'($value$plusargs("phases=%d", phases));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------------------------
  function void knobs_random();
    int unsigned pick[4];
    slv.lat_min = $urandom_range(12, 1);
    slv.lat_max = slv.lat_min + $urandom_range(140, 0);
    slv.reorder = jice_tb_chance(80);
    slv.interleave = jice_tb_chance(60);
    pick = '{100, 80, 50, 20};
    slv.pct_ar_ready = pick[$urandom_range(3, 0)];
    pick = '{100, 85, 50, 25};
    slv.pct_r_valid = pick[$urandom_range(3, 0)];
    pick = '{100, 90, 40, 8};
    sink.pct_ready = pick[$urandom_range(3, 0)];
    pick = '{100, 100, 60, 25};
    req.pct_valid = pick[$urandom_range(3, 0)];
  endfunction

  function void knobs_fast();
    slv.lat_min = 1;
    slv.lat_max = 4;
    slv.reorder = 1'b1;
    slv.interleave = 1'b1;
    slv.pct_ar_ready = 100;
    slv.pct_r_valid = 100;
    sink.pct_ready = 100;
    req.pct_valid = 100;
  endfunction

  function void checks_per_cycle();
    longint unsigned now;
    now = jice_tb_report::cycle;
    if (vif.stale && !stale_window) begin
      jice_tb_report::fail("stale_rsp_o pulsed with no reset of the design alone before it");
    end
    // after a reset of the design alone the slave's bursts are stale: nothing waits for them
    if (vif.idle && slv.bursts.size() > 0 && !stale_window) begin
      jice_tb_report::fail($sformatf("idle_o high with %0d bursts outstanding", slv.bursts.size()));
    end
    if (vif.idle && sink.exp.size() > 0 && req.empty() && now > req.last_cycle + 2) begin
      jice_tb_report::fail($sformatf(
                           "idle_o high with %0d requested words not delivered", sink.exp.size()));
    end
    if (sink.exp.size() == 0 && req.empty()) last_progress = now;
    if (now - last_progress > wd_limit) begin
      jice_tb_report::fail($sformatf(
                           {
                             "watchdog: no request or word transferred for %0d cycles;",
                             " %0d words expected, next: stream %0d word %0d"
                           },
                           wd_limit,
                           sink.exp.size(),
                           sink.exp[0].sid,
                           sink.exp[0].widx
                           ));
      jice_tb_report::final_report("rdma");
      $finish;
    end
    if (now > max_cycles) begin
      jice_tb_report::fail($sformatf("cycle limit %0d reached", max_cycles));
      jice_tb_report::final_report("rdma");
      $finish;
    end
  endfunction

  task automatic cycle();
    @(negedge rst_vif.clk_i);
    jice_tb_report::cycle++;
    // The beat of the last edge counts when the design was out of reset at that edge (rst_ni
    // changes only between a sample and the following edge)
    if (r_xfer && rst_vif.rst_ni) n_r_live++;
    if (vif.stale && rst_vif.rst_ni) n_stale++;
    if (in_reset) begin
      vif.req_valid = 1'b0;
      vif.data_ready = 1'($urandom());
      if (dut_reset_only) begin
        slv.drive();
        #1;
        r_xfer = slv.vif.r_valid && slv.vif.r_ready;
        slv.sample();
      end else begin
        slv.reset();
        #1;
        r_xfer = 1'b0;
      end
      return;
    end
    if (shuffle && jice_tb_report::cycle % shuffle_period == 0) knobs_random();
    req.drive();
    vif.req_valid = req.valid;
    vif.req = req.item;
    slv.drive();
    sink.drive();
    #1;
    if (req.sample(vif.req_ready)) last_progress = jice_tb_report::cycle;
    r_xfer = slv.vif.r_valid && slv.vif.r_ready;
    slv.sample();
    if (sink.sample()) last_progress = jice_tb_report::cycle;
    checks_per_cycle();
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  // Runs until every request is taken, every word delivered and no burst outstanding, then
  // expects idle_o within 16 cycles
  task automatic drain(string phase);
    int unsigned k;
    while (!(sink.exp.size() == 0 && req.empty() && slv.quiet())) cycle();
    k = 0;
    while (!vif.idle && k < 16) begin
      cycle();
      k++;
    end
    if (!vif.idle)
      jice_tb_report::fail($sformatf("%s: idle_o low 16 cycles after the drain", phase));
  endtask

  // Reset of the design for n cycles; with dut_only the slave keeps its bursts and answers them
  task automatic do_reset(int unsigned n, bit dut_only = 1'b0);
    in_reset = 1'b1;
    dut_reset_only = dut_only;
    rst_vif.rst_ni = 1'b0;
    req.reset();
    sink.reset();
    if (!dut_only) slv.reset();
    run_cycles(n);
    rst_vif.rst_ni = 1'b1;
    in_reset = 1'b0;
    dut_reset_only = 1'b0;
    last_progress = jice_tb_report::cycle;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------------------------
  function jice_tb_rd_stream new_stream();
    jice_tb_rd_stream s;
    s = new(next_sid++);
    return s;
  endfunction

  function void issue(jice_tb_rd_stream s);
    jice_rd_req_t r;
    s.build(mem, slv);
    sink.expect_stream(s);
    foreach (s.addr[i]) begin
      r.addr = AddrWidth'(s.addr[i]);
      r.len = LenWidth'(s.len[i]);
      r.client = s.client;
      r.user = s.user;
      r.qid = '0;
      r.last = (i == s.addr.size() - 1);
      req.push(r);
    end
    n_streams++;
  endfunction

  function int unsigned rand_len();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 70) return $urandom_range(300, 1);
    if (r < 95) return $urandom_range(1500, 301);
    return $urandom_range(5000, 1501);
  endfunction

  // Error beats on 1..3 random beats of the stream's segments (fresh addresses)
  function void add_random_errors(jice_tb_rd_stream s);
    int unsigned     n;
    int unsigned     si;
    longint unsigned a;
    n = $urandom_range(3, 1);
    repeat (n) begin
      si = $urandom_range(s.addr.size() - 1, 0);
      a = s.addr[si] + $urandom_range(s.len[si] - 1, 0);
      slv.set_err(a, jice_tb_chance(50) ? AxiRespSlv : AxiRespDec);
    end
  endfunction

  function jice_tb_rd_stream rand_stream(int unsigned max_segs);
    jice_tb_rd_stream s;
    int unsigned      nseg;
    int unsigned      n;
    int unsigned      mode;
    longint unsigned  a;
    s = new_stream();
    nseg = $urandom_range(max_segs, 1);
    mode = $urandom_range(9, 0);
    for (int unsigned i = 0; i < nseg; i++) begin
      n = rand_len();
      if (i > 0 && mode == 0) begin
        a = s.addr[i-1] + s.len[i-1];  // contiguous with the previous segment
        alloc.jump(a + n);
      end else if (i > 0 && mode == 1) begin
        a = s.addr[0] + $urandom_range(s.len[0] - 1, 0);  // overlaps the first segment
        alloc.jump(a + n);
      end else begin
        a = alloc.take(n, alloc.rand_place());
      end
      s.add(a, n);
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic phase_sweep();
    jice_tb_rd_stream s;
    longint unsigned  a;
    longint unsigned  p;
    jice_tb_report::info("phase sweep");
    knobs_random();
    shuffle = 1'b1;
    // every start offset against lengths around the first beats
    for (int unsigned off = 0; off < Db; off++) begin
      for (int unsigned n = 1; n <= 2 * Db + 2; n++) begin
        s = new_stream();
        a = alloc.take(n + Db, jice_tb_addr_alloc::PLACE_ALIGNED, Db);
        s.add(a + off, n);
        issue(s);
      end
    end
    run_cycles(2000);
    // lengths 1..300 at random offsets
    for (int unsigned n = 1; n <= 300; n++) begin
      s = new_stream();
      s.add(alloc.take(n, jice_tb_addr_alloc::PLACE_ANY), n);
      issue(s);
    end
    // starts just below a 4 KiB boundary
    for (int unsigned k = 1; k <= 2 * Db + 1; k++) begin
      int unsigned lens[6];
      lens = '{1, k, k + 1, k + Db, k + 17 * Db, $urandom_range(300, 1)};
      foreach (lens[i]) begin
        s = new_stream();
        p = alloc.page_up(alloc.cursor + 64);
        alloc.jump(p + lens[i] + 64);
        s.add(p - k, lens[i]);
        issue(s);
      end
    end
    // one to five segments per stream
    for (int unsigned nseg = 1; nseg <= 5; nseg++) begin
      repeat (60) issue(rand_stream(nseg));
    end
    drain("sweep, short streams");
    // long segments, up to the 65535-byte maximum
    for (int unsigned i = 0; i < 8; i++) begin
      s = new_stream();
      repeat ($urandom_range(
        3, 1
      )) begin
        int unsigned n;
        n = $urandom_range(6000, 1000);
        s.add(alloc.take(n, alloc.rand_place()), n);
      end
      issue(s);
    end
    s = new_stream();
    s.add(alloc.take(65535, jice_tb_addr_alloc::PLACE_ANY), 65535);
    issue(s);
    s = new_stream();
    s.add(alloc.take(65535, jice_tb_addr_alloc::PLACE_PAGE_START), 65535);
    s.add(alloc.take(3, jice_tb_addr_alloc::PLACE_ANY), 3);
    issue(s);
    // page-number carries: streams across bit 32 and bit 40 of the address
    alloc.jump(64'h0000_ffff_f800);
    repeat (10) issue(rand_stream(3));
    alloc.jump(64'h00ff_ffff_f800);
    repeat (10) issue(rand_stream(3));
    alloc.jump(64'h0001_0001_0000);
    drain("sweep, long streams");
    shuffle = 1'b0;
  endtask

  task automatic phase_errors();
    jice_tb_rd_stream s;
    longint unsigned  a;
    int unsigned      off;
    jice_tb_report::info("phase errors");
    knobs_random();
    shuffle = 1'b1;
    // one error beat on every beat position of a 16-beat burst, aligned and unaligned
    for (int unsigned p = 0; p < AxiMaxBurstBeats; p++) begin
      for (int unsigned v = 0; v < 4; v++) begin
        s = new_stream();
        a = alloc.take(AxiMaxBurstBeats * Db, jice_tb_addr_alloc::PLACE_PAGE_START);
        off = (v == 0) ? 0 : $urandom_range(Db - 1, 1);
        s.add(a + off, AxiMaxBurstBeats * Db - off - ((v == 3) ? $urandom_range(Db - 1, 1) : 0));
        slv.set_err(a + p * Db, (v % 2 == 0) ? AxiRespSlv : AxiRespDec);
        if (v == 2) slv.set_err(a + ((p + 5) % AxiMaxBurstBeats) * Db, AxiRespSlv);
        if (v >= 2) s.add(alloc.take(40, jice_tb_addr_alloc::PLACE_ANY), 40);
        issue(s);
        issue(rand_stream(3));  // clean stream behind it
      end
    end
    drain("errors, directed");
    // random error beats in random streams
    repeat (400) begin
      s = rand_stream(5);
      if (jice_tb_chance(35)) add_random_errors(s);
      issue(s);
    end
    drain("errors, random");
    for (int unsigned p = 0; p < AxiMaxBurstBeats; p++) begin
      if (slv.err_pos[p] == 0) begin
        jice_tb_report::fail($sformatf("no error response was returned on beat position %0d", p));
      end
    end
    if (slv.n_slverr == 0 || slv.n_decerr == 0) begin
      jice_tb_report::fail("SLVERR and DECERR were not both returned");
    end
    if (sink.n_err_words == 0) jice_tb_report::fail("no word with err was delivered");
    jice_tb_report::info($sformatf(
                         "errors: %0d error beats (%0d SLVERR, %0d DECERR), %0d err words",
                         slv.n_err_beats,
                         slv.n_slverr,
                         slv.n_decerr,
                         sink.n_err_words
                         ));
    shuffle = 1'b0;
  endtask

  task automatic phase_random();
    jice_tb_rd_stream s;
    jice_tb_report::info("phase random");
    knobs_random();
    shuffle = 1'b1;
    repeat (3) begin
      repeat (400) begin
        s = rand_stream(5);
        if (jice_tb_chance(5)) add_random_errors(s);
        issue(s);
      end
      drain("random");
    end
    shuffle = 1'b0;
  endtask

  task automatic phase_reset();
    jice_tb_rd_stream s;
    jice_tb_report::info("phase reset");
    for (int unsigned r = 0; r < 3; r++) begin
      knobs_random();
      shuffle = 1'b1;
      repeat (150) begin
        s = rand_stream(4);
        if (jice_tb_chance(10)) add_random_errors(s);
        issue(s);
      end
      run_cycles($urandom_range(2500, 100));
      jice_tb_report::info(
        $sformatf(
        "reset with %0d words expected, %0d bursts outstanding", sink.exp.size(), slv.bursts.size()
        ));
      do_reset($urandom_range(10, 2));
      repeat (100) issue(rand_stream(5));
      drain("after reset");
    end
    shuffle = 1'b0;
  endtask

  // Reset of the design alone with bursts outstanding: the slave (the interconnect) keeps them
  // and returns their remaining beats after the reset. Each one is dropped and counted
  // (stale_rsp_o), no word leaves, and streams after the beats have drained are correct.
  // Assertions are off during the stale beats, as the design flags each one (RStale_A);
  // $assertoff takes no scope in Verilator, so all are off.
  task automatic phase_stale();
    int unsigned     k;
    int unsigned     due;
    int unsigned     r0;
    int unsigned     s0;
    longint unsigned t0;
    jice_tb_report::info("phase stale");
    for (int unsigned r = 0; r < 3; r++) begin
      knobs_random();
      shuffle = 1'b0;
      slv.lat_min = 30;
      slv.lat_max = 150;
      slv.pct_ar_ready = 100;
      slv.pct_r_valid = 100;
      sink.pct_ready = 100;
      req.pct_valid = 100;
      repeat (150) begin
        jice_tb_rd_stream s;
        s = rand_stream(4);
        if (jice_tb_chance(10)) add_random_errors(s);
        issue(s);
      end
      run_cycles($urandom_range(1500, 200));
      k = 0;
      while (slv.bursts.size() < 4 && k < 20_000) begin
        cycle();
        k++;
      end
      if (slv.bursts.size() < 4) jice_tb_report::fail("stale: fewer than 4 bursts outstanding");
      due = slv.bursts.size();
      $assertoff;
      stale_window = 1'b1;
      r0 = n_r_live;
      s0 = n_stale;
      do_reset($urandom_range(6, 2), 1'b1);
      t0 = jice_tb_report::cycle;
      while (!slv.quiet() && jice_tb_report::cycle - t0 < 5000) cycle();
      run_cycles(4);
      if (!slv.quiet()) jice_tb_report::fail("stale: the slave's beats did not drain");
      if (n_r_live == r0) jice_tb_report::fail("stale: no beat arrived after the reset");
      if (n_stale - s0 != n_r_live - r0) begin
        jice_tb_report::fail(
          $sformatf(
          "stale: %0d beats after the reset, %0d stale pulses", n_r_live - r0, n_stale - s0));
      end
      if (!vif.idle) jice_tb_report::fail("stale: idle_o low after the stale beats");
      jice_tb_report::info(
        $sformatf(
        "stale: %0d bursts outstanding at the reset, %0d beats after it", due, n_r_live - r0));
      stale_window = 1'b0;
      $asserton;
      knobs_random();
      shuffle = 1'b1;
      repeat (100) issue(rand_stream(5));
      drain("after stale beats");
      shuffle = 1'b0;
    end
  endtask

  // One long aligned stream at a fixed read latency, no backpressure: words per cycle from the
  // first to the last word, and the most bursts outstanding (must reach MaxReadBursts)
  task automatic bench_at(int unsigned lat, int unsigned min_pm);
    jice_tb_rd_stream s;
    longint unsigned  a;
    longint unsigned  t0;
    longint unsigned  span;
    int unsigned      w0;
    int unsigned      words;
    real              wpc;
    string            msg;
    slv.lat_min = lat;
    slv.lat_max = lat;
    slv.reorder = 1'b0;
    slv.interleave = 1'b0;
    slv.pct_ar_ready = 100;
    slv.pct_r_valid = 100;
    sink.pct_ready = 100;
    req.pct_valid = 100;
    run_cycles(4);
    slv.max_out = 0;
    s = new_stream();
    a = alloc.take(65536, jice_tb_addr_alloc::PLACE_PAGE_START);
    for (int unsigned i = 0; i < 4; i++) s.add(a + i * 16384, 16384);
    w0 = sink.n_words;
    t0 = jice_tb_report::cycle;
    sink.mark_armed = 1'b1;
    issue(s);
    drain("bench");
    words = sink.n_words - w0;
    // window from the first to the last word of the stream
    span = sink.last_cycle - sink.mark_cycle + 1;
    wpc = real'(words) / real'(span);
    msg = $sformatf("BENCH rdma read_latency=%0d words_per_cycle=%0.3f max_outstanding=%0d", lat,
                    wpc, slv.max_out);
    msg = {msg, $sformatf(" (%s: %0d words in %0d cycles; first word %0d cycles after the request)",
                          ConfigName, words, span, sink.mark_cycle - t0)};
    $display("%s", msg);
    if (min_pm > 0 && wpc < real'(min_pm) / 1000.0) begin
      jice_tb_report::fail($sformatf(
                           "benchmark at read latency %0d: %0.3f words per cycle, below %0.3f",
                           lat,
                           wpc,
                           real'(min_pm) / 1000.0
                           ));
    end
    if (slv.max_out != SpecMaxReadBursts) begin
      jice_tb_report::fail($sformatf(
                           "benchmark at read latency %0d: %0d bursts outstanding, not %0d",
                           lat,
                           slv.max_out,
                           SpecMaxReadBursts
                           ));
    end
  endtask

  task automatic phase_bench();
    jice_tb_report::info("phase bench");
    bench_at(50, bench_min_pm);
    bench_at(100, bench_long_min_pm);
    bench_at(200, bench_long_min_pm);
  endtask

  task automatic run();
    jice_tb_report::info($sformatf(
                         "jice_rdma test: %s, DataBytes %0d, MaxReadBursts %0d, RobBeats %0d",
                         ConfigName,
                         DataBytes,
                         SpecMaxReadBursts,
                         SpecRobBeats
                         ));
    rst_vif.rst_ni = 1'b0;
    vif.req_valid = 1'b0;
    vif.data_ready = 1'b0;
    slv.reset();
    in_reset = 1'b1;
    run_cycles(5);
    rst_vif.rst_ni = 1'b1;
    in_reset = 1'b0;
    run_cycles(3);
    if (!vif.idle) jice_tb_report::fail("idle_o low after reset");
    if (phases[0]) phase_sweep();
    if (phases[1]) phase_errors();
    if (phases[2]) phase_random();
    if (phases[3]) phase_reset();
    if (phases[5]) phase_stale();
    if (phases[4]) phase_bench();
    jice_tb_report::info($sformatf(
                         "%0d streams, %0d words, %0d bursts, %0d beats, max %0d outstanding",
                         n_streams,
                         sink.n_words,
                         slv.n_ar,
                         slv.n_beats,
                         slv.max_out
                         ));
    jice_tb_report::info($sformatf(
                         "%0d beats out of AR order, %0d beats interleaved, %0d stale",
                         slv.n_ooo_beats,
                         slv.n_switch_beats,
                         n_stale
                         ));
    // With one outstanding burst the slave can neither reorder nor interleave
    if (phases[2] && (SpecMaxReadBursts > 1) &&
        (slv.n_ooo_beats == 0 || slv.n_switch_beats == 0)) begin
      jice_tb_report::fail("no out-of-order or no interleaved read data was returned");
    end
    jice_tb_report::final_report("rdma");
  endtask

endclass : jice_tb_rdma_test
