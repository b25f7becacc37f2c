// top_perf: the zonal-gateway performance targets against a memory with a fixed 50-cycle read
// latency and no backpressure. One line per target: PERF <name> <measured> <target> MET|MISSED.
//   (a) AES-256-GCM, 4 KiB text and 32 bytes of AAD per job, 16 jobs back to back across the
//       queues: output W beats per cycle from the first to the last output beat, >= 0.92
//   (b) 64 bytes of text and 16 of AAD per job, a different context (key) on every job, eight
//       queues: cycles per job between completion record writes in steady state, <= 10, in
//       three set-ups (queue weights 1 to 4, encryptions; every queue at its reset WEIGHT,
//       encryptions; reset weights with half of the jobs decryptions), each its own line, met
//       only below the target by more than one job period over the window
//   (c) inline, protected frames with AES-256, each alone in the port, the egress always
//       ready: cycles from the first ingress beat to the first egress beat, <= 72, with the
//       port otherwise idle and again while AES-256 look-aside jobs saturate the crypto core
//   (d) inline: cycles from the egress beat of a protected frame's last payload byte to the
//       egress beat of its last ICV byte, <= 16, idle and under look-aside saturation
//   (e) inline streams: frames of one shape queued back to back (the source offers them without
//       a gap, the egress always ready), 64-byte clear frames (DA, SA, SecTAG with SCI, 36
//       bytes of data, no FCS) and 1,514-byte frames, protect and validate, AES-128 and
//       AES-256: cycles per frame in steady state <= 6 (64 bytes: the frame's GHASH blocks) or
//       <= the egress beats of a frame + 1 (1,514 bytes); over every frame of the stream the
//       worst first-beat latency <= 72 and the worst ICV delay <= 16 (protect); the same
//       AES-256 protect streams again under look-aside saturation. Idle egress cycles per
//       frame and the validate latency are INFO lines.
// Information lines (PERF <name> <measured> - INFO), at every configuration: the first-beat
// latency of short frames (SL nonzero: protected, and validated with padding); cycles per job of
// empty jobs, of GMAC-only jobs and of 64-byte jobs with 12-, 13- and 64-byte IVs back to back;
// read beats per cycle of 4 KiB jobs at 100- and 200-cycle read latency and the most read
// bursts outstanding; cycles from a key-load request to its response (install of every built
// key size, zeroize one, zeroize all); the WRR shares and gather-job rates (sched_info); the
// validate latency, the ICV after the last ingress beat and the look-aside share of the core's
// input cycles while the loaded frames ran; a 64-byte protect stream under the look-aside load
// with the look-aside minimum share INL_LA_SHARE.N = 4 (cycles per frame, look-aside share of
// the input cycles, worst first-beat latency); at zonal-gateway also the look-aside tag write after
// the last output beat. At another configuration than zonal-gateway (a) and (b) are not run and
// (c) and (d) are INFO lines (the targets are zonal-gateway's).
// With +perf_next=1 (folders top_perf_next and top_perf_next_bc) the test measures the targets
// of AES-CMAC and extended packet numbering instead, each a PERF line as above:
//   (e) 16-byte CMAC messages with a 4-byte MAC, a different context (key of every built size) on
//       every job, eight queues: cycles per job in steady state, <= 10
//   (f) 64-byte CMAC messages with AES-256 keys, the same traffic: cycles per job, <= 16
//   (g) one 4 KiB CMAC message alone (AES-256): message blocks per AES-256 latency (INFO; the
//       chain allows one block per AES latency)
//   (h) eight 4 KiB CMAC messages on eight queues (AES-256): blocks per AES-256 latency, >= 8
//   (i) inline, protected frames of an XPN context with AES-256, as (c): <= 72, ICV <= 16, and
//       back-to-back protect streams of it as (e) (64 B: 6 cycles/frame, 1,514 B: egress beats
//       + 1, first beat <= 72 and ICV <= 16 over every frame)
// The AES-256 latency of (g) and (h) is the pipeline's 57 cycles (the AES specification,
// "Latency"; LatencyAes256 below), at body-controller too, where the figures are INFO.
// A MISSED target always fails the test (a listed miss is a known failure of the test's folder,
// never a pass). The test also fails when a measurement could not be taken (no job or frame, a
// time-out, a job not completed), when the look-aside load did not hold the core during the loaded
// inline frames, and when more read bursts are outstanding than the configuration allows.
class jice_test_perf extends jice_test_inline_base;

  function new(jice_env env);
    super.new("top_perf", env);
    max_cycles = 1_000_000;
  endfunction

  localparam bit Targets = (ConfigName == "zonal-gateway");
  // Cycles the look-aside load may take to have 8 write bursts out before the loaded frames
  localparam int unsigned LoadStartCycles = 100_000;
  // Least share of the core's input cycles that carry a look-aside item while the loaded frames
  // run: the frames must find the core busy. Measured at zonal-gateway about 0.68 (the frames
  // and the gaps between them take the rest): 0.5 leaves margin while an idle or stalled load
  // fails. At body-controller the iterative AES gives the inline stream nearly every slot, and
  // 0.024 is measured: 0.01 there only proves that look-aside items were in the core at all.
  localparam real MinLookasideShare = Targets ? 0.5 : 0.01;
  // Frame lengths of the back-to-back streams (clear frame bytes: DA, SA, SecTAG with SCI, data)
  localparam int unsigned StreamBytes[2] = '{64, 1514};
  localparam int unsigned StreamAadLen = 28;
  // INL_LA_SHARE.N of the INFO stream with the look-aside minimum share
  localparam int unsigned LaShareInfo = 4;

  // A target line; at another configuration an INFO line. A MISSED target is an error.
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
    if (!met) jice_env_report::error($sformatf("target %s MISSED", name));
  endfunction

  localparam int unsigned LatencyAes256 = 57;  // cycles of one AES-256 block in the pipeline

  virtual task body();
    int unsigned nq;
    int unsigned next;
    nq = SpecNumQueues;
    bring_up(nq, 6);
    env.slv.set_ideal(50);
    env.kl.rsp_ready_pct = 100;
    next = 0;
    void'($value$plusargs("perf_next=%d", next));
    if (next != 0) begin
      cmac_rates(nq);
      inline_xpn_latency();
      return;
    end
    if (Targets) begin
      throughput(nq);
      key_change(nq);
    end
    job_rates(nq);
    read_rates(nq);
    env.slv.set_ideal(50);
    sched_info(nq);
    key_load_cycles();
    inline_latency(nq);
  endtask

  // An information line: a figure the requirements give no target for
  function void info_line(string name, real measured, string what);
    $display("PERF %s %0.3f - INFO (%s; %s)", name, measured, what, ConfigName);
  endfunction

  // Cycles per job in steady state from the start cycles of the completion record writes: the
  // first quarter (doorbells, ramp) and the last tenth are left out. 0 when too few were seen.
  function bit steady_cycles_per_job(longint unsigned cpl[$], output real cpj);
    int unsigned intervals;
    return steady_window(cpl, cpj, intervals);
  endfunction

  // The same, with the job periods that the window spans
  function bit steady_window(longint unsigned cpl[$], output real cpj,
                             output int unsigned intervals);
    longint unsigned t[$];
    int unsigned     lo;
    int unsigned     hi;
    intervals = 0;
    t = cpl;
    t.sort();
    cpj = 0.0;
    if (t.size() < 16) return 1'b0;
    lo  = t.size() / 4;
    hi  = t.size() - t.size() / 10 - 1;
    intervals = hi - lo;
    cpj = real'(t[hi] - t[lo]) / real'(hi - lo);
    jice_env_report::info($sformatf(
                          "%0d completions in cycles %0d..%0d, steady state %0d..%0d",
                          t.size(),
                          t[0],
                          t[$],
                          t[lo],
                          t[hi]
                          ));
    return 1'b1;
  endfunction

  // Post per_q jobs of one shape on each queue (context ctx), ring the doorbells and wait for
  // every completion; 0 (and an error) when not every job completed
  task run_batch(int unsigned nq, int unsigned per_q, bit [7:0] ctx, int unsigned iv_len,
                 int unsigned aad_len, int unsigned text_len, bit gmac, string what, output bit ok);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < per_q; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        j         = new_job(q, ctx, 1'b0, iv_len, aad_len, text_len, 16, gmac);
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
        n++;
      end
    end
    env.sb.perf_clear();
    env.slv.perf_clear();
    env.sw.wait_all();
    ok = (env.sb.outstanding() == 0) && (env.sb.cpl_cycles.size() == n);
    if (!ok) begin
      jice_env_report::error($sformatf(
                             "%s: %0d of %0d jobs completed, %0d outstanding",
                             what,
                             env.sb.cpl_cycles.size(),
                             n,
                             env.sb.outstanding()
                             ));
    end
  endtask

  // Cycles per job of back-to-back jobs of one shape on every queue, one context (no key change)
  task job_rate(string name, int unsigned nq, int unsigned iv_len, int unsigned aad_len,
                int unsigned text_len, bit gmac, string what);
    bit  ok;
    real cpj;
    run_batch(nq, 40, 8'd1, iv_len, aad_len, text_len, gmac, name, ok);
    if (!ok) return;
    if (!steady_cycles_per_job(env.sb.cpl_cycles, cpj)) begin
      jice_env_report::error($sformatf("%s: too few completions measured", name));
      return;
    end
    info_line(name, cpj, $sformatf("cycles/job, %s, AES-256, %0d queues of 40 jobs", what, nq));
  endtask

  // Job rates of the short job shapes: empty jobs (J0 and the length block only), GMAC-only
  // jobs, and 64-byte jobs with a 96-bit IV and with IVs that need GHASH(IV)
  task job_rates(int unsigned nq);
    env.slv.set_ideal(50);
    env.install(8'd1, KEY_256, jice_env::rand_key(KEY_256));
    job_rate("empty_job_cycles_per_job", nq, 12, 0, 0, 1'b0, "no AAD, no text, 12-byte IV");
    job_rate("gmac_64b_aad_cycles_per_job", nq, 12, 64, 0, 1'b1, "GMAC, 64 bytes of AAD");
    job_rate("iv12_64b_cycles_per_job", nq, 12, 16, 64, 1'b0, "64-byte text, 16-byte AAD");
    job_rate("iv13_64b_cycles_per_job", nq, 13, 16, 64, 1'b0,
             "64-byte text, 16-byte AAD, 13-byte IV");
    job_rate("iv64_64b_cycles_per_job", nq, 64, 16, 64, 1'b0,
             "64-byte text, 16-byte AAD, 64-byte IV");
  endtask

  // Read DMA: R beats per cycle from the first to the last R beat of 16 AES-256 jobs of 4 KiB
  // text and 32 bytes of AAD at a fixed read latency, and the most read bursts outstanding;
  // more outstanding bursts than the configuration's MaxReadBursts fail
  task read_rate(int unsigned nq, int unsigned lat);
    bit  ok;
    real rate;
    env.slv.set_ideal(lat);
    run_batch(nq, (16 + nq - 1) / nq, 8'd1, 12, 32, 4096, 1'b0, "read rate", ok);
    if (!ok) return;
    if (env.slv.rd_win_beats == 0 || env.slv.rd_win_last <= env.slv.rd_win_first) begin
      jice_env_report::error($sformatf("read rate at %0d cycles: no read beats measured", lat));
      return;
    end
    rate = real'(env.slv.rd_win_beats) / real'(env.slv.rd_win_last - env.slv.rd_win_first + 1);
    info_line($sformatf("rdma_read_beats_per_cycle_lat%0d", lat), rate, $sformatf(
              "R beats/cycle, %0d beats, 4 KiB AES-256 jobs, %0d-cycle read latency",
              env.slv.rd_win_beats,
              lat
              ));
    info_line($sformatf("rdma_peak_outstanding_reads_lat%0d", lat),
              real'(env.slv.rd_outstanding_peak), $sformatf(
              "read bursts, MaxReadBursts %0d, longest burst %0d beats",
              SpecMaxReadBursts,
              env.slv.rd_burst_beats_max
              ));
    if (env.slv.rd_outstanding_peak > SpecMaxReadBursts) begin
      jice_env_report::error($sformatf(
                             "%0d read bursts outstanding, the configuration allows %0d",
                             env.slv.rd_outstanding_peak,
                             SpecMaxReadBursts
                             ));
    end
    if (env.slv.rd_burst_beats_max > AxiMaxBurstBeats) begin
      jice_env_report::error($sformatf("a read burst of %0d beats", env.slv.rd_burst_beats_max));
    end
  endtask

  task read_rates(int unsigned nq);
    read_rate(nq, 100);
    read_rate(nq, 200);
  endtask

  // One key-load request on an idle engine: cycles from the request transfer to the response
  // transfer (the response side always ready); 0 and an error when it did not answer KLR_OK
  task key_load_op(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e ks, output longint cycles);
    int unsigned     ticket;
    jice_kl_status_e st;
    bit [255:0]      key;
    key = (op == KL_INSTALL) ? jice_env::rand_key(ks) : '0;
    env.key_op_send(op, ctx, ks, key, ticket);
    env.key_op_wait(op, ctx, ks, key, ticket, st);
    cycles = 0;
    if (st != KLR_OK || !env.kl.rsp_cycle.exists(ticket) || !env.kl.take_cycle.exists(ticket)) begin
      jice_env_report::error($sformatf(
                             "key load %s ctx %0d: no KLR_OK response measured", op.name(), ctx));
      return;
    end
    cycles = longint'(env.kl.rsp_cycle[ticket]) - longint'(env.kl.take_cycle[ticket]);
    if (cycles <= 0) begin
      jice_env_report::error(
        $sformatf(
        "key load %s ctx %0d: response %0d cycles after the request", op.name(), ctx, cycles));
    end
  endtask

  // Key-load cycles with no job or frame in flight: install of every built key size, zeroize
  // one, zeroize all (last: it clears the contexts the other measurements installed)
  task key_load_cycles();
    jice_key_size_e sizes[3] = '{KEY_128, KEY_192, KEY_256};
    longint         cycles;
    bit [7:0]       ctx;
    env.sw.wait_all();
    env.wait_frames();
    repeat (100) @(posedge env.rst_vif.clk);
    env.kl.rsp_ready_pct = 100;
    ctx = 8'(SpecNumContexts / 2);
    foreach (sizes[k]) begin
      if (!SpecAesKeySizes[k]) continue;
      key_load_op(KL_INSTALL, ctx, sizes[k], cycles);
      if (cycles > 0) begin
        info_line($sformatf("key_install_aes%0d_cycles", 128 + 64 * k), real'(cycles),
                  "cycles from the install request to KLR_OK, idle engine");
      end
      repeat (20) @(posedge env.rst_vif.clk);
    end
    key_load_op(KL_ZERO_ONE, ctx, KEY_128, cycles);
    if (cycles > 0) info_line("key_zeroize_one_cycles", real'(cycles), "cycles to KLR_OK, idle");
    repeat (20) @(posedge env.rst_vif.clk);
    key_load_op(KL_ZERO_ALL, 8'd0, KEY_128, cycles);
    if (cycles > 0) begin
      info_line("key_zeroize_all_cycles", real'(cycles), $sformatf(
                "cycles to KLR_OK, %0d contexts, idle", SpecNumContexts));
    end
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

  // Short frames (SecTAG SL nonzero, AAD_LEN 20, secure data of 1, 16, 32 and 47 octets, every
  // mode), each alone in the port: protected as they are, validated padded after the ICV to the
  // 60-byte minimum frame (information lines: the protect target line above covers longer frames)
  task short_latency(bit [7:0] ctx);
    int unsigned secure[4] = '{1, 16, 32, 47};
    string       line_name;
    string       line_what;
    for (int d = 0; d < 2; d++) begin
      jice_inl_frame   fs[$];
      longint unsigned lat;
      bit [31:0]       pn;
      pn = env.inl_model.rx_next_pn[ctx][31:0];
      foreach (secure[i]) begin
        for (int unsigned m = 0; m < 3; m++) begin
          jice_inl_frame f;
          if (d == 0) begin
            f = protect_frame(ctx, 2'(m), 0, 20, secure[i]);
          end else begin
            f = validate_frame(ctx, 2'(m), 0, 20, secure[i], pn++);
            while (f.ingress.size() < 60) f.ingress.push_back(8'h00);
          end
          fs.push_back(f);
        end
      end
      env.inl_sb.perf.delete();
      env.inl_sb.keep_perf = 1'b1;
      foreach (fs[i]) begin
        send(fs[i], 0);
        env.wait_frames();
        repeat (8) @(posedge env.rst_vif.clk);
      end
      env.inl_sb.keep_perf = 1'b0;
      lat = 0;
      foreach (env.inl_sb.perf[i]) begin
        if (env.inl_sb.perf[i].first_latency > lat) lat = env.inl_sb.perf[i].first_latency;
      end
      if (env.inl_sb.perf.size() == 0) begin
        jice_env_report::error("inline short frames: no frame measured");
      end
      // (string variables: a conditional of two literals pads the shorter one)
      if (d == 0) begin
        line_name = "inline_short_protect_first_beat_latency";
        line_what = "protect";
      end else begin
        line_name = "inline_short_padded_validate_first_beat_latency";
        line_what = "validate padded to 60 bytes where shorter";
      end
      info_line(line_name, real'(lat), $sformatf(
                "cycles, AES-256, SL 1..47, %s, worst of %0d frames alone in the port",
                line_what,
                env.inl_sb.perf.size()
                ));
    end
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
    int unsigned     t_wait;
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
    short_latency(ctx);
    // (e) back-to-back streams, idle engine, both key sizes
    setup_sa(ctx - 8'd1, KEY_128, 32'd0, 32'd1);
    foreach (StreamBytes[b]) begin
      for (int d = 0; d < 2; d++) begin
        stream_lines(ctx - 8'd1, "aes128", 1'(d), StreamBytes[b], "");
        stream_lines(ctx, "aes256", 1'(d), StreamBytes[b], "");
      end
    end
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
    // The loaded frames start once the look-aside output is streaming (8 write bursts out)
    t_wait = 0;
    while (t_wait < LoadStartCycles && env.slv.wr_bursts < 8) begin
      @(posedge env.rst_vif.clk);
      t_wait++;
    end
    if (env.slv.wr_bursts < 8) begin
      jice_env_report::error($sformatf(
                             "look-aside load: %0d write bursts after %0d cycles, 8 expected",
                             env.slv.wr_bursts,
                             LoadStartCycles
                             ));
      env.sw.wait_all();
      return;
    end
    la0  = env.probe_vif.la_cycles;
    cyc0 = env.axi_vif.cycle;
    measure(ctx, 1'b0, lat, icv, icv_in, n);
    la_share = real'(env.probe_vif.la_cycles - la0) / real'(env.axi_vif.cycle - cyc0);
    if (env.sb.outstanding() == 0) begin
      jice_env_report::error("look-aside jobs finished before the loaded inline frames");
    end
    if (n == 0 || icv < 0) begin
      jice_env_report::error("inline latency under look-aside load: no protected frame measured");
      env.sw.wait_all();
      return;
    end
    if (la_share < MinLookasideShare) begin
      jice_env_report::error($sformatf(
                             "look-aside item share %0.3f during the loaded frames, at least %0.2f",
                             la_share,
                             MinLookasideShare
                             ));
    end
    perf_line("inline_first_beat_latency_under_lookaside", real'(lat), 72.0, 1'b0, $sformatf(
              "cycles, AES-256 protect, %0d frames, look-aside AES-256 4 KiB jobs", n));
    perf_line("inline_icv_after_last_beat_under_lookaside", real'(icv), 16.0, 1'b0,
              "cycles, under look-aside saturation");
    // (e) under the same load: AES-256 protect streams
    foreach (StreamBytes[b]) stream_lines(ctx, "aes256", 1'b0, StreamBytes[b], "_under_lookaside");
    // the same 64-byte stream with the look-aside minimum share set (INFO: no target)
    share_stream(ctx, LaShareInfo);
    if (env.sb.outstanding() == 0) begin
      jice_env_report::error("look-aside jobs finished before the loaded inline streams");
    end
    $display("PERF inline_lookaside_item_share %0.3f - INFO (%s)", la_share,
             "core input cycles with a look-aside item while the loaded frames ran");
    env.sw.wait_all();
    finish_inline(name);
  endtask

  // One back-to-back stream: n frames of bytes clear bytes (INL_CONF, AAD_LEN 28) queued at
  // once, so the source offers each frame's first beat in the cycle after the previous frame's
  // last beat whenever the port takes it. Steady state: the first quarter and the last tenth
  // of the frames are left out. cpf: cycles between the first egress beats of the frames; idle:
  // egress cycles without a beat per frame; lat_max and icv_max over every frame of the stream.
  task stream(bit [7:0] ctx, bit dir, int unsigned bytes, int unsigned n, output real cpf,
              output real idle, output longint unsigned lat_max, output int icv_max,
              output int unsigned beats, output bit ok);
    bit [31:0]   pn;
    int unsigned lo;
    int unsigned hi;
    longint unsigned gap_sum;
    cpf     = 0.0;
    idle    = 0.0;
    lat_max = 0;
    icv_max = -1;
    beats   = 0;
    ok      = 1'b0;
    env.wait_frames();
    repeat (8) @(posedge env.rst_vif.clk);
    pn = env.inl_model.rx_next_pn[ctx][31:0];
    env.inl_sb.perf.delete();
    env.inl_sb.keep_perf = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      if (dir) send(validate_frame(ctx, 2'd1, 0, StreamAadLen, bytes - StreamAadLen, pn++), 0);
      else send(protect_frame(ctx, 2'd1, 0, StreamAadLen, bytes - StreamAadLen), 0);
    end
    env.wait_frames();
    env.inl_sb.keep_perf = 1'b0;
    if (env.inl_sb.perf.size() != n) begin
      jice_env_report::error($sformatf(
                             "inline stream of %0d-byte frames: %0d of %0d frames measured",
                             bytes,
                             env.inl_sb.perf.size(),
                             n
                             ));
      return;
    end
    foreach (env.inl_sb.perf[i]) begin
      jice_inl_scoreboard::perf_t p;
      p = env.inl_sb.perf[i];
      if (p.first_latency > lat_max) lat_max = p.first_latency;
      if (p.icv_gap > icv_max) icv_max = p.icv_gap;
      if (p.out_beats > beats) beats = p.out_beats;
    end
    lo      = n / 4;
    hi      = n - n / 10 - 1;
    gap_sum = 0;
    for (int unsigned i = lo; i < hi; i++) begin
      gap_sum += env.inl_sb.perf[i+1].out_first - env.inl_sb.perf[i].out_first -
                 env.inl_sb.perf[i].out_beats;
    end
    cpf  = real'(env.inl_sb.perf[hi].out_first - env.inl_sb.perf[lo].out_first) / real'(hi - lo);
    idle = real'(gap_sum) / real'(hi - lo);
    ok   = 1'b1;
  endtask

  // INFO lines of a 64-byte AES-256 protect stream under the look-aside load with INL_LA_SHARE.N
  // = n: cycles per frame, the look-aside share of the core's input cycles, worst first-beat
  // latency (a frame whose J0 slot gives its cycle to a look-aside item starts one cycle later)
  task share_stream(bit [7:0] ctx, int unsigned n);
    real             cpf;
    real             idle;
    longint unsigned lat;
    int              icv;
    int unsigned     beats;
    bit              ok;
    longint unsigned la0;
    longint unsigned cyc0;
    real             la_share;
    string           tag;
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'(n));
    la0  = env.probe_vif.la_cycles;
    cyc0 = env.axi_vif.cycle;
    stream(ctx, 1'b0, StreamBytes[0], 48, cpf, idle, lat, icv, beats, ok);
    la_share = real'(env.probe_vif.la_cycles - la0) / real'(env.axi_vif.cycle - cyc0);
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    if (!ok) return;
    tag = $sformatf("inline_protect_64b_aes256_la_share%0d_under_lookaside", n);
    info_line({tag, "_cycles_per_frame"}, cpf, $sformatf(
              "cycles/frame, INL_LA_SHARE.N = %0d, 64-byte frames back to back", n));
    info_line({tag, "_lookaside_item_share"}, la_share,
              "core input cycles with a look-aside item during the stream");
    info_line({tag, "_first_beat_latency_worst"}, real'(lat), "cycles, worst over the stream");
  endtask

  // The lines of one stream: name inline_<dir>_<bytes>b_<key>[suffix]_<figure>
  task stream_lines(bit [7:0] ctx, string key, bit dir, int unsigned bytes, string suffix);
    real             cpf;
    real             idle;
    longint unsigned lat;
    int              icv;
    int unsigned     beats;
    bit              ok;
    string           tag;
    string           what;
    string           dname;
    if (dir) dname = "validate";
    else dname = "protect";
    tag  = $sformatf("inline_%s_%0db_%s%s", dname, bytes, key, suffix);
    what = $sformatf("%s, %0d-byte frames back to back", key, bytes);
    stream(ctx, dir, bytes, (bytes <= 64) ? 48 : 12, cpf, idle, lat, icv, beats, ok);
    if (!ok) return;
    // 64-byte frames: the frame's GHASH blocks (2 AAD, 3 text, LEN); longer frames: the egress
    perf_line({tag, "_cycles_per_frame"}, cpf, (bytes <= 64) ? 6.0 : real'(beats + 1), 1'b0,
              $sformatf("cycles/frame, %s, %0d egress beats a frame", what, beats));
    info_line({tag, "_idle_egress_cycles"}, idle, $sformatf(
              "egress cycles without a beat per %s", $sformatf("frame, %s", what)));
    if (dir) begin
      info_line({tag, "_first_beat_latency_worst"}, real'(lat), $sformatf(
                "cycles, worst over the stream, %s", what));
    end else begin
      perf_line({tag, "_first_beat_latency_worst"}, real'(lat), 72.0, 1'b0, $sformatf(
                "cycles, worst over the stream, %s", what));
      perf_line({tag, "_icv_delay_worst"}, real'(icv), 16.0, 1'b0, $sformatf(
                "cycles from the last payload byte's beat to the last ICV byte's, %s", what));
    end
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
    $display("PERF lookaside_tag_aw_after_last_output_w %0d - INFO (%s; mean %0.1f over %0d jobs)",
             tmax, "look-aside, not the inline ICV target", tmean, env.sb.tag_after_out.size());
  endtask

  // (b) key change on every job
  // A CMAC generate job of msg_len random bytes and a mac_len-byte MAC
  function jice_job cmac_perf_job(int unsigned q, bit [7:0] ctx, int unsigned msg_len,
                                  int unsigned mac_len);
    jice_job j;
    j         = new($sformatf("%s-cmac", name));
    j.q       = q;
    j.ctx     = ctx;
    j.cmac    = 1'b1;
    j.tag_len = mac_len;
    j.text    = jice_job::rand_bytes(msg_len);
    j.aligned = 1'b1;
    return j;
  endfunction

  // Contexts 0..n-1 with CMAC keys: of every built size in turn, or all AES-256
  task cmac_keys(int unsigned n, bit all_256);
    for (int unsigned c = 0; c < n; c++) begin
      jice_key_size_e ks;
      jice_sa_t       sa;
      ks = all_256 ? KEY_256 : jice_key_size_e'(c % 3);
      if (!SpecAesKeySizes[int'(ks)]) ks = KEY_128;
      if (!SpecAesKeySizes[int'(ks)]) ks = KEY_256;
      sa       = jice_sa_default();
      sa.modes = jice_ref_spec::UseCmacOnly;
      env.install_sa(8'(c), ks, jice_env::rand_key(ks), sa);
    end
  endtask

  // (e), (f): CMAC jobs with the key changing on every job across the queues
  task cmac_key_change(string pname, int unsigned nq, int unsigned msg_len, int unsigned mac_len,
                       bit all_256, real target);
    int unsigned n;
    real         cpj;
    cmac_keys(SpecNumContexts, all_256);
    n = 0;
    for (int unsigned i = 0; i < 40; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        j = cmac_perf_job(q, 8'(n % SpecNumContexts), msg_len, mac_len);
        j.build(env.mem, env.alloc);
        env.sw.post(j);
        n++;
      end
    end
    env.sb.perf_clear();
    env.sw.wait_all();
    if (!steady_cycles_per_job(env.sb.cpl_cycles, cpj) || env.sb.cpl_cycles.size() != n) begin
      jice_env_report::error($sformatf(
                             "%s: %0d of %0d jobs completed", pname, env.sb.cpl_cycles.size(), n));
      $display("PERF %s n/a %0.3f MISSED (not measured)", pname, target);
      return;
    end
    perf_line(pname, cpj, target, 1'b0, $sformatf(
              "cycles/job, %0d-byte messages, %0d-byte MAC, %0d queues", msg_len, mac_len, nq));
  endtask

  // (g), (h): 4 KiB CMAC messages (AES-256), nq of them on nq queues at once: message blocks
  // per AES-256 latency from the doorbells to the last completion record
  task cmac_long(int unsigned nq, output real blocks_per_lat, output bit ok);
    longint unsigned t0;
    longint unsigned t1;
    cmac_keys(nq, 1'b1);
    for (int unsigned q = 0; q < nq; q++) begin
      jice_job j;
      j = cmac_perf_job(q, 8'(q), 4096, 16);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sb.perf_clear();
    t0 = env.slv.now;
    env.sw.wait_all();
    ok = env.sb.cpl_cycles.size() == nq;
    blocks_per_lat = 0.0;
    if (!ok) return;
    t1 = 0;
    foreach (env.sb.cpl_cycles[i]) if (env.sb.cpl_cycles[i] > t1) t1 = env.sb.cpl_cycles[i];
    blocks_per_lat = real'(256 * nq) * real'(LatencyAes256) / real'(t1 - t0);
  endtask

  task cmac_rates(int unsigned nq);
    real bpl;
    bit  ok;
    cmac_key_change("cmac16_mac4_key_change_cycles_per_job", nq, 16, 4, 1'b0, 10.0);
    cmac_key_change("cmac64_aes256_key_change_cycles_per_job", nq, 64, 4, 1'b1, 16.0);
    cmac_long(1, bpl, ok);
    if (!ok) jice_env_report::error("cmac 4 KiB alone: not completed");
    info_line("cmac_4k_alone_blocks_per_aes_latency", bpl, $sformatf(
              "message blocks per %0d cycles, AES-256, one 4 KiB message", LatencyAes256));
    cmac_long(nq, bpl, ok);
    if (!ok) begin
      jice_env_report::error("cmac 4 KiB on every queue: not completed");
      $display("PERF cmac_4k_x%0d_blocks_per_aes_latency n/a 8 MISSED (not measured)", nq);
      return;
    end
    perf_line($sformatf("cmac_4k_x%0d_blocks_per_aes_latency", nq), bpl, 8.0, 1'b1, $sformatf(
              "message blocks per %0d cycles, AES-256, %0d messages of 4 KiB on %0d queues",
              LatencyAes256,
              nq,
              nq
              ));
  endtask

  // (i): protect latency of an XPN context, as (c), idle
  task inline_xpn_latency();
    bit [7:0]        ctx;
    longint unsigned lat;
    int              icv;
    longint unsigned icv_in;
    int unsigned     n;
    jice_sa_t        sa;
    bit [255:0]      key;
    ctx = 8'(SpecNumContexts - 1);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    key = jice_env::rand_key(KEY_256);
    sa = jice_sa_default();
    sa.xpn = 1'b1;
    sa.ssci = $urandom();
    sa.salt = {$urandom(), $urandom(), $urandom()};
    sa.next_pn = 64'hffff_fff0;  // the PNs cross 2^32 during the measurement
    env.inline_key_op(KL_INSTALL, ctx, KEY_256, key, sa);
    measure(ctx, 1'b0, lat, icv, icv_in, n);
    if (n == 0) begin
      jice_env_report::error("inline XPN latency: no protected frame measured");
      $display("PERF inline_xpn_first_beat_latency n/a 72 MISSED (not measured)");
      return;
    end
    perf_line("inline_xpn_first_beat_latency", real'(lat), 72.0, 1'b0, $sformatf(
              "cycles, XPN AES-256 protect, worst of %0d frames alone in the port", n));
    inline_xpn_streams(ctx, icv);
  endtask

  // (i), continued: the ICV delay of those frames, and back-to-back protect streams of the XPN
  // context (its PNs past 2^32) with the targets of the 32-bit streams of (e)
  task inline_xpn_streams(bit [7:0] ctx, int icv);
    perf_line("inline_xpn_icv_after_last_beat", real'(icv), 16.0, 1'b0,
              "cycles from the egress beat of the last payload byte to the last ICV byte, XPN");
    foreach (StreamBytes[b]) stream_lines(ctx, "xpn_aes256", 1'b0, StreamBytes[b], "");
  endtask

  // Jobs per queue of one key-change set-up and its ring size: the steady window (the jobs
  // after the first quarter and before the last tenth) then spans 623 job periods, so that one
  // period at either end moves the figure by 0.016 cycles per job
  localparam int unsigned KeyChangeJobsPerQueue = 120;
  localparam int unsigned KeyChangeRingLog2 = 7;

  // (b) 64-byte jobs with 16 bytes of AAD, the key changing on every job across the eight
  // queues, in three set-ups, each its own line against the same target: the queue weights 1 to
  // 4 with encryptions only, every queue at its reset WEIGHT (0, served as 1) with encryptions
  // only, and the reset weights with every other job of each queue a decryption (which reads
  // its expected tag: one more read burst and R beat per job)
  task key_change(int unsigned nq);
    for (int unsigned c = 0; c < SpecNumContexts; c++) begin
      jice_key_size_e ks;
      ks = jice_key_size_e'(c % 3);
      if (!SpecAesKeySizes[c%3]) ks = KEY_128;
      env.install(8'(c), ks, jice_env::rand_key(ks));
    end
    key_change_setup(nq, "key_change_weights1to4_encrypt_cycles_per_job", 1'b0, 1'b0,
                     "weights 1 to 4, encryptions");
    key_change_setup(nq, "key_change_reset_weights_encrypt_cycles_per_job", 1'b1, 1'b0,
                     "reset WEIGHT on every queue, encryptions");
    key_change_setup(nq, "key_change_reset_weights_half_decrypt_cycles_per_job", 1'b1, 1'b1,
                     "reset WEIGHT on every queue, every other job of a queue a decryption");
    // the later measurements run on rings as bring_up left them
    for (int unsigned q = 0; q < nq; q++) env.sw.setup_queue(q, 6, 1 + q % 4);
  endtask

  // One key-change set-up: KeyChangeJobsPerQueue jobs on each queue, the context (key) changing
  // on every job; reset_weights: every queue at WEIGHT 0 (its reset value), else weights 1 to 4;
  // half_decrypt: every other job of each queue a decryption of the model's ciphertext. The
  // target is met only when the figure is below it by more than one job period spread over the
  // window (the window's ends, each known to within a period, cannot decide it).
  task key_change_setup(int unsigned nq, string pname, bit reset_weights, bit half_decrypt,
                        string what);
    int unsigned n;
    int unsigned intervals;
    int unsigned ndec;
    real         cpj;
    real         resolution;
    for (int unsigned q = 0; q < nq; q++) begin
      env.sw.setup_queue(q, KeyChangeRingLog2, reset_weights ? 0 : 1 + q % 4);
    end
    n    = 0;
    ndec = 0;
    for (int unsigned i = 0; i < KeyChangeJobsPerQueue; i++) begin
      for (int unsigned q = 0; q < nq; q++) begin
        jice_job j;
        j = new_job(q, 8'(n % SpecNumContexts), 1'b0, 12, 16, 64, 16);
        if (half_decrypt && ((i + q) % 2 == 1)) begin
          make_decrypt(j);
          ndec++;
        end
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
        n++;
      end
    end
    env.sb.perf_clear();
    env.sw.wait_all();
    if (env.sb.outstanding() != 0 || env.sb.cpl_cycles.size() != n || !steady_window(
        env.sb.cpl_cycles, cpj, intervals
      )) begin
      jice_env_report::error($sformatf(
                             "%s: %0d of %0d jobs completed", pname, env.sb.cpl_cycles.size(), n));
      $display("PERF %s n/a 10 MISSED (not measured)", pname);
      return;
    end
    resolution = 10.0 / real'(intervals);
    key_change_line(pname, cpj, 10.0, resolution, $sformatf(
                    "cycles/job, %s, %0d queues, %0d jobs, %0d decryptions, window %0d periods",
                    what,
                    nq,
                    n,
                    ndec,
                    intervals
                    ));
  endtask

  // A key-change line: MET when measured + resolution <= target, else MISSED (an error)
  function void key_change_line(string name, real measured, real target, real resolution,
                                string unit);
    bit met;
    met = (measured + resolution <= target);
    $display("PERF %s %0.3f %0.3f %s (%s; one period at the window's ends: %0.3f)", name, measured,
             target, jice_env_report::pick(met, "MET", "MISSED"), unit, resolution);
    if (!met) jice_env_report::error($sformatf("target %s MISSED", name));
  endfunction

endclass : jice_test_perf
