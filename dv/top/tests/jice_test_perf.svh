// top_perf: the zonal-gateway performance targets against a memory with a fixed 50-cycle read
// latency and no backpressure. One line per target: PERF <name> <measured> <target> MET|MISSED.
//   (a) AES-256-GCM, 4 KiB text and 32 bytes of AAD per job, 16 jobs back to back across the
//       queues: output W beats per cycle from the first to the last output beat, >= 0.92
//   (b) 64 bytes of text and 16 of AAD per job, a different context (key) on every job, eight
//       queues: cycles per job between completion record writes in steady state, <= 10
//   (c) inline, protected frames with AES-256, each alone in the port, the egress always
//       ready: cycles from the first ingress beat to the first egress beat, <= 72, with the
//       port otherwise idle and again while AES-256 look-aside jobs saturate the crypto core
//   (d) inline: cycles from the egress beat of a protected frame's last payload byte to the
//       egress beat of its last ICV byte, <= 16, idle and under look-aside saturation
// Information lines: the look-aside tag write after the last output beat, the validate
// latency, the ICV after the last ingress beat, and the look-aside share of the core's input
// cycles while the loaded frames ran. At another configuration than zonal-gateway the test
// measures (c) and (d) only and prints them as INFO lines (the targets are zonal-gateway's).
// Scheduler information lines, at every configuration: each queue's WRR share under saturation
// and the cycles per job of 64-byte gather jobs (sched_info).
// A MISSED target fails the test unless the known-issues list (+known_issues=PATH, default
// doc/known-issues.rst) names it: a missed target stands there with its reason. The test also
// fails when a measurement could not be taken or the file cannot be read.
class jice_test_perf extends jice_test_inline_base;

  function new(jice_env env);
    super.new("top_perf", env);
    max_cycles = 1_000_000;
  endfunction

  localparam bit Targets = (ConfigName == "zonal-gateway");

  string known_issues;  // text of the known-issues list

  // A target line; at another configuration an INFO line. A MISSED target must be listed in the
  // known-issues file by its name.
  function void perf_line(string name, real measured, real target, bit higher_better, string unit);
    bit met;
    met = higher_better ? (measured >= target) : (measured <= target);
    if (!Targets) begin
      $display("PERF %s %0.3f %0.3f INFO (%s; %s, the target is zonal-gateway's)", name, measured,
               target, unit, ConfigName);
      return;
    end
    $display("PERF %s %0.3f %0.3f %s (%s)", name, measured, target, jice_env_report::pick(
             met, "MET", "MISSED"), unit);
    if (!met && !listed(name)) begin
      jice_env_report::error($sformatf("target %s MISSED and not listed in the known issues", name
                             ));
    end
  endfunction

  // The known-issues text names the target
  function bit listed(string name);
    int n;
    n = name.len();
    for (int i = 0; i + n <= known_issues.len(); i++) begin
      if (known_issues.substr(i, i + n - 1) == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void read_known_issues();
    string path;
    string line;
    int    fd;
    path = "doc/known-issues.rst";
    void'($value$plusargs("known_issues=%s", path));
    known_issues = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jice_env_report::error($sformatf("cannot read the known-issues list %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) known_issues = {known_issues, line};
    $fclose(fd);
  endfunction

  virtual task body();
    int unsigned nq;
    nq = SpecNumQueues;
    read_known_issues();
    bring_up(nq, 6);
    env.slv.set_ideal(50);
    env.kl.rsp_ready_pct = 100;
    if (Targets) begin
      throughput(nq);
      key_change(nq);
    end
    sched_info(nq);
    inline_latency(nq);
  endtask

  // Scheduler information lines (jice_sched_probe): each queue's WRR share under saturation
  // (weights 5 to 15), and 64-byte gather jobs alone and in turn with compact jobs. The queues
  // are set up as bring_up left them afterwards.
  task sched_info(int unsigned nq);
    int unsigned w[$];
    bit          ok;
    for (int unsigned q = 0; q < nq; q++) w.push_back(5 + (10 * q) / ((nq > 1) ? nq - 1 : 1));
    jice_sched_probe::wrr_shares(this, w, (nq > 2) ? 6 : 20, 1'b0, ok);
    if (!ok) jice_env_report::error("WRR shares not measured");
    for (int unsigned q = 0; q < nq; q++) env.sw.setup_queue(q, 6, 1 + q % 4);
    jice_sched_probe::gather_rate(this, nq, 40, 8, 1'b0, "gather_64b_cycles_per_job");
    jice_sched_probe::gather_rate(this, nq, 40, 8, 1'b1, "gather_compact_64b_cycles_per_job");
  endtask

  // Frames of the latency measurement: every mode over a few lengths, protect or validate
  function void latency_frames(bit [7:0] ctx, bit dir, ref jice_inl_frame fs[$]);
    int unsigned lens[$] = '{64, 65, 100, 127, 200, 511, 1500, 1514};
    bit [31:0]   pn;
    pn = env.inl_model.rx_next_pn[ctx][31:0];
    foreach (lens[i]) begin
      for (int unsigned m = 0; m < 3; m++) begin
        jice_inl_frame f;
        int unsigned   aad;
        aad = (i % 2 == 0) ? 20 : 28;
        if (dir) f = validate_frame(ctx, 2'(m), (m == 2) ? 30 : 0, aad, lens[i] - aad, pn++);
        else f = protect_frame(ctx, 2'(m), (m == 2) ? 30 : 0, aad, lens[i] - aad);
        fs.push_back(f);
      end
    end
  endfunction

  // Send the frames one at a time (each alone in the port, the next after the one before it
  // has left) and take the worst figures
  task measure(bit [7:0] ctx, bit dir, output longint unsigned lat_max, output int icv_max,
               output longint unsigned icv_ingress_max, output int unsigned n);
    jice_inl_frame fs[$];
    latency_frames(ctx, dir, fs);
    env.inl_sb.perf.delete();
    env.inl_sb.keep_perf = 1'b1;
    foreach (fs[i]) begin
      send(fs[i], 0);
      env.wait_frames();
      repeat (8) @(posedge env.rst_vif.clk);
    end
    env.inl_sb.keep_perf = 1'b0;
    lat_max         = 0;
    icv_max         = -1;
    icv_ingress_max = 0;
    n               = env.inl_sb.perf.size();
    foreach (env.inl_sb.perf[i]) begin
      jice_inl_scoreboard::perf_t p;
      p = env.inl_sb.perf[i];
      if (p.first_latency > lat_max) lat_max = p.first_latency;
      if (p.icv_gap > icv_max) icv_max = p.icv_gap;
      if (p.icv_after_ingress > icv_ingress_max) icv_ingress_max = p.icv_after_ingress;
    end
    jice_env_report::info($sformatf(
                          "inline %s latency: %0d frames, first beat worst %0d",
                          jice_env_report::pick(
                            dir, "validate", "protect"
                          ),
                          n,
                          lat_max
                          ));
  endtask

  // (c) and (d): idle, then under look-aside saturation
  task inline_latency(int unsigned nq);
    bit [7:0]        ctx;
    longint unsigned lat;
    int              icv;
    longint unsigned icv_in;
    int unsigned     n;
    longint unsigned la0;
    longint unsigned cyc0;
    real             la_share;
    ctx = 8'(SpecNumContexts - 1);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    setup_sa(ctx, KEY_256, 32'd0, 32'd1);
    measure(ctx, 1'b0, lat, icv, icv_in, n);
    if (n == 0 || icv < 0) begin
      jice_env_report::error("inline latency: no protected frame measured");
      return;
    end
    perf_line("inline_first_beat_latency", real'(lat), 72.0, 1'b0, $sformatf(
              "cycles, AES-256 protect, worst of %0d frames alone in the port", n));
    perf_line("inline_icv_after_last_beat", real'(icv), 16.0, 1'b0,
              "cycles from the egress beat of the last payload byte to the last ICV byte");
    $display("PERF inline_icv_after_last_ingress_beat %0d - INFO (cycles, last ingress beat %s)",
             icv_in, "to the egress beat of the last ICV byte, AES-256 protect");
    measure(ctx, 1'b1, lat, icv, icv_in, n);
    $display("PERF inline_validate_first_beat_latency %0d - INFO (cycles, AES-256, %0d frames)",
             lat, n);
    // look-aside AES-256 jobs of 4 KiB saturate the core meanwhile
    env.install(8'd0, KEY_256, jice_env::rand_key(KEY_256));
    for (int unsigned i = 0; i < 8 * nq; i++) begin
      jice_job j;
      j         = new_job(i % nq, 8'd0, 1'b0, 12, 32, 4096, 16);
      j.aligned = 1'b1;
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    foreach (env.sw.qs[q]) if (q < nq) env.sw.doorbell(q);
    for (int unsigned t = 0; t < 100000 && env.slv.wr_bursts < 8; t++) begin
      @(posedge env.rst_vif.clk);
    end
    la0  = env.probe_vif.la_cycles;
    cyc0 = env.axi_vif.cycle;
    measure(ctx, 1'b0, lat, icv, icv_in, n);
    la_share = real'(env.probe_vif.la_cycles - la0) / real'(env.axi_vif.cycle - cyc0);
    if (env.sb.outstanding() == 0) begin
      jice_env_report::error("look-aside jobs finished before the loaded inline frames");
    end
    perf_line("inline_first_beat_latency_under_lookaside", real'(lat), 72.0, 1'b0, $sformatf(
              "cycles, AES-256 protect, %0d frames, look-aside AES-256 4 KiB jobs", n));
    perf_line("inline_icv_after_last_beat_under_lookaside", real'(icv), 16.0, 1'b0,
              "cycles, under look-aside saturation");
    $display("PERF inline_lookaside_item_share %0.3f - INFO (%s)", la_share,
             "core input cycles with a look-aside item while the loaded frames ran");
    env.sw.wait_all();
    finish_inline(name);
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
    for (int unsigned c = 0; c < SpecNumContexts; c++) begin
      jice_key_size_e ks;
      ks = jice_key_size_e'(c % 3);
      if (!SpecAesKeySizes[c%3]) ks = KEY_128;
      env.install(8'(c), ks, jice_env::rand_key(ks));
    end
    n = 0;
    for (int unsigned i = 0; i < per_q; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        j         = new_job(q, 8'(n % SpecNumContexts), 1'b0, 12, 16, 64, 16);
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
