// top_inline_share: the look-aside minimum share (INL_LA_SHARE.N) under saturating inline traffic
// (zonal-gateway). Protected 64-byte clear frames (AAD_LEN 28, 36 bytes of data: six slots, four
// beats) are queued back to back, so the inline port offers a slot in every cycle; AES-256
// look-aside jobs of 4 KiB wait behind them on every queue. Each round sets N, lets the stream
// fill the core's input and counts, over a window of the stream, the core's input cycles that
// took a look-aside item and those that took an inline slot (test probe of the admission).
//   N = 0 (strict priority, the reset value): look-aside items take at most 1 % of the cycles and
//   inline slots at least 95 % (the stream saturates the core, the case the share is about).
//   N > 0: once N inline slots have entered while a look-aside item waited, the next frame's J0
//   slot waits one cycle for it, so look-aside items take at least one cycle in every N + F
//   (F = 6, the slots of a frame: the frame in progress is never cut). The test requires at
//   least half that share, and the inline slots still at least 1 - 1/(N + 1) - 5 % of the cycles.
// Every frame and job is checked by the scoreboards. The worst first-beat latency of the frames of
// each round must be at most 72 cycles with N = 0 and 73 with N > 0 (a frame whose J0 slot gives
// its cycle starts one cycle later; the intake's count keeps the frames behind it on time).
class jice_test_inline_share extends jice_test_inline_base;

  localparam int unsigned AadBytes = 28;
  localparam int unsigned UserBytes = 36;
  localparam int unsigned FrameSlots = (AadBytes + 15) / 16 + (UserBytes + 15) / 16 + 1;
  localparam int unsigned FramesPerRound = 400;
  localparam int unsigned WindowCycles = 1500;
  localparam int unsigned JobsPerQueue = 4;

  function new(jice_env env);
    super.new("top_inline_share", env);
    max_cycles = 2_000_000;
  endfunction

  virtual task body();
    int unsigned shares[$] = '{0, 1, 4, 12, 0};
    int unsigned nq;
    nq = SpecNumQueues;
    bring_up(nq, 6);
    env.slv.set_ideal(50);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    setup_sa(8'd1, KEY_256);
    env.install(8'd0, KEY_256, jice_env::rand_key(KEY_256));
    foreach (shares[i]) round(nq, shares[i]);
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    finish_inline(name);
  endtask

  // One round: share n, a saturating frame stream with look-aside jobs waiting behind it
  task round(int unsigned nq, int unsigned n);
    longint unsigned la0;
    longint unsigned inl0;
    longint unsigned c0;
    longint unsigned lat_max;
    real             la_frac;
    real             inl_frac;
    real             la_min;
    real             inl_min;
    bit [31:0]       rd;
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'(n));
    env.apb.read(jice_regmap_pkg::RegInlLaShare, rd);
    if (rd != 32'(n)) begin
      jice_env_report::error($sformatf(
                             "%s: INL_LA_SHARE reads 0x%08h after writing %0d", name, rd, n));
    end
    env.inl_sb.perf.delete();
    env.inl_sb.keep_perf = 1'b1;
    for (int unsigned q = 0; q < nq; q++) begin
      for (int unsigned k = 0; k < JobsPerQueue; k++) begin
        jice_job j;
        j         = new_job(q, 8'd0, 1'b0, 12, 32, 4096, 16);
        j.aligned = 1'b1;
        j.build(env.mem, env.alloc);
        env.sw.post(j);
      end
    end
    foreach (env.sw.qs[q]) if (q < nq) env.sw.doorbell(q);
    // the look-aside jobs reach the core first, then the frames take it over
    repeat (400) @(posedge env.rst_vif.clk);
    for (int unsigned f = 0; f < FramesPerRound; f++) begin
      send(protect_frame(8'd1, jice_ref_inline::ModeConf, 0, AadBytes, UserBytes), 0);
    end
    repeat (200) @(posedge env.rst_vif.clk);
    la0  = env.probe_vif.cb.la_cycles;
    inl0 = env.probe_vif.cb.inl_cycles;
    c0   = env.axi_vif.cycle;
    repeat (WindowCycles) @(posedge env.rst_vif.clk);
    la_frac  = real'(env.probe_vif.cb.la_cycles - la0) / real'(env.axi_vif.cycle - c0);
    inl_frac = real'(env.probe_vif.cb.inl_cycles - inl0) / real'(env.axi_vif.cycle - c0);
    if (env.sb.outstanding() == 0) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: the look-aside jobs ended inside the window", name, n));
    end
    env.wait_frames();
    env.inl_sb.keep_perf = 1'b0;
    env.sw.wait_all();
    lat_max = 0;
    foreach (env.inl_sb.perf[i]) begin
      if (env.inl_sb.perf[i].first_latency > lat_max) lat_max = env.inl_sb.perf[i].first_latency;
    end
    if (n == 0) begin
      la_min  = 0.0;
      inl_min = 0.95;
    end else begin
      la_min  = 0.5 / real'(n + FrameSlots);
      inl_min = 1.0 - 1.0 / real'(n + 1) - 0.05;
    end
    $display("PERF inline_share_%0d_lookaside_item_share %0.3f - INFO (%s, %0d)", n, la_frac,
             "core input cycles with a look-aside item, 64-byte protect stream, N", n);
    $display("PERF inline_share_%0d_inline_item_share %0.3f - INFO (%s)", n, inl_frac,
             "core input cycles with an inline slot");
    $display("PERF inline_share_%0d_first_beat_latency_worst %0d - INFO (%s, %0d frames)", n,
             lat_max, "cycles, AES-256 protect", env.inl_sb.perf.size());
    if (n == 0 && la_frac > 0.01) begin
      jice_env_report::error(
        $sformatf(
        "%s: N = 0: look-aside items took %0.3f of the cycles, at most 0.01", name, la_frac));
    end
    if (n != 0 && la_frac < la_min) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: look-aside items took %0.3f of the cycles, min. %0.3f",
                             name,
                             n,
                             la_frac,
                             la_min
                             ));
    end
    if (lat_max > ((n == 0) ? 72 : 73)) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: worst first-beat latency %0d cycles, at most %0d",
                             name,
                             n,
                             lat_max,
                             (n == 0) ? 72 : 73
                             ));
    end
    if (inl_frac < inl_min) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: inline slots took %0.3f of the cycles, at least %0.3f",
                             name,
                             n,
                             inl_frac,
                             inl_min
                             ));
    end
  endtask

endclass : jice_test_inline_share
