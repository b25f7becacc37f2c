// top_inline_share_bound: the look-aside minimum share bounds a look-aside job's wait (crypto core,
// "Look-aside minimum share"; integration guide, "Priority and look-aside share": "the
// look-aside path gets at least one core cycle in every N + F", F = 6 for these frames). Context
// 5 protects (AES-256, 32-bit PNs) back-to-back 64-byte clear frames (AAD_LEN 28 with SCI, 36
// bytes of data, INL_CONF), egress always ready; context 9 (AES-256) serves compact encryption
// jobs of 64 bytes with 16-byte AAD and a 12-byte IV on queue 0. Once five frames have started,
// the round's jobs (four, or one) are posted with one doorbell. Every frame and job is checked
// by the scoreboards. Bound, with N > 0, from the share applied to every resource a job needs:
// a job takes Turns = 7 AES items (J0, AAD, four TEXT, LEN) + 6 GHASH blocks + 1 tag + 4 spare
// share turns, one turn at most every (N + F) AES input cycles, an AES input cycle every P core
// cycles (1 at the unrolled AES; Nr = 14 for AES-256 at the iterative AES: four blocks per 4 Nr
// cycles, AES unit, "Latency and throughput"), and one memory read round trip (RL + 32) for its
// IV, AAD and text; the jobs of a queue are served in order, so job k's record write starts at
// most doorbell + 60 (doorbell into the core domain) + RL + 32 (descriptor read) + sum over jobs
// 1..k of (Turns (N + F) P + RL + 32) + 56 (AES latency, 4 Nmax) + 32 (GHASH and tag) + 120
// (output, tag and record writes) cycles after the doorbell, RL the read latency (50). The stream
// must outlast the last job's bound (a frame takes at least F P cycles in steady state: the
// stream gets that many frames and 20 more) and every record must be written before its last
// ingress beat. N = 0: strict priority, no bound; the jobs only have to complete correctly.
// PERF lines (INFO): worst doorbell-to-record cycles per round, and the bound.
class jice_test_inline_share_bound extends jice_test_inline_base;

  localparam bit [7:0] InlCtx = 8'd5;
  localparam bit [7:0] LaCtx = 8'd9;
  localparam int unsigned AadBytes = 28;
  localparam int unsigned UserBytes = 36;
  localparam int unsigned FrameSlots = (AadBytes + 15) / 16 + (UserBytes + 15) / 16 + 1;
  localparam int unsigned JobAad = 16;
  localparam int unsigned JobText = 64;
  localparam int unsigned JobIv = 12;
  localparam int unsigned JobAesItems = 1 + (JobAad + 15) / 16 + (JobText + 15) / 16 + 1;
  localparam int unsigned JobGhashBlocks = (JobAad + 15) / 16 + (JobText + 15) / 16 + 1;
  localparam int unsigned JobTurns = JobAesItems + JobGhashBlocks + 1 + 4;
  localparam int unsigned ReadLatency = 50;
  localparam int unsigned ReadTrip = ReadLatency + 32;
  localparam int unsigned DoorbellCycles = 60;
  localparam int unsigned AesLatency = 56;
  localparam int unsigned GhashTagCycles = 32;
  localparam int unsigned WritePathCycles = 120;
  localparam int unsigned StartFrames = 5;  // frames started before the jobs are posted
  // AES input cycle period: AES-256 at the iterative unit takes four blocks per 4 Nr cycles
  localparam int unsigned AesPeriod = SpecAesUnrolled ? 1 : 14;
  // the frame counts of the specification's cases (the stream grows where a bound needs more)
  localparam int unsigned BaseFrames = SpecAesUnrolled ? 400 : 60;
  // frames of stream past the last bound (the first frames fill the port's buffers faster)
  localparam int unsigned MarginFrames = 20;

  function new(jice_env env);
    super.new("top_inline_share_bound", env);
    max_cycles = 2_000_000;
  endfunction

  // Cycles from the doorbell within which job k (1-based, in queue order) writes its record
  function longint unsigned bound_of(int unsigned n, int unsigned k);
    longint unsigned b;
    b = DoorbellCycles + ReadTrip + AesLatency + GhashTagCycles + WritePathCycles;
    b += longint'(k) * (longint'(JobTurns) * (n + FrameSlots) * AesPeriod + ReadTrip);
    return b;
  endfunction

  virtual task body();
    int unsigned shares[$];
    if (SpecAesUnrolled) shares = '{1, 4, 12};
    else shares = '{1, 12};
    bring_up(1, 4);
    env.slv.set_ideal(ReadLatency);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    setup_sa(InlCtx, KEY_256);
    env.install(LaCtx, KEY_256, jice_env::rand_key(KEY_256));
    foreach (shares[i]) round(shares[i], 4);
    round(SpecAesUnrolled ? 4 : 1, 1);
    round(0, 4);
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    finish_inline(name);
  endtask

  // One round: share n, njobs jobs posted with one doorbell once StartFrames frames have started
  task round(int unsigned n, int unsigned njobs);
    jice_inl_frame   frames[$];
    jice_job         jobs[$];
    longint unsigned need;
    longint unsigned nframes;
    longint unsigned bell;
    longint unsigned stream_end;
    longint unsigned worst;
    longint unsigned lim;
    int unsigned     after_stream;
    bit [31:0]       rd;
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'(n));
    env.apb.read(jice_regmap_pkg::RegInlLaShare, rd);
    if (rd != 32'(n)) begin
      jice_env_report::error($sformatf(
                             "%s: INL_LA_SHARE reads 0x%08h after writing %0d", name, rd, n));
    end
    // frames enough to outlast the last job's bound: in steady state a frame takes at least
    // F P cycles (its F slots at the AES input)
    nframes = BaseFrames;
    if (n != 0) begin
      need = StartFrames + MarginFrames + bound_of(n, njobs) / (FrameSlots * AesPeriod) + 1;
      if (need > nframes) nframes = need;
    end
    for (int unsigned k = 0; k < njobs; k++) begin
      jice_job j;
      j         = new_job(0, LaCtx, 1'b0, JobIv, JobAad, JobText, 16);
      j.aligned = 1'b1;
      j.build(env.mem, env.alloc);
      jobs.push_back(j);
    end
    env.sb.perf_clear();
    for (longint unsigned f = 0; f < nframes; f++) begin
      jice_inl_frame fr;
      fr = protect_frame(InlCtx, jice_ref_inline::ModeConf, 0, AadBytes, UserBytes);
      frames.push_back(fr);
      send(fr, 0);
    end
    while (frames[StartFrames-1].in_beats == 0) @(posedge env.rst_vif.clk);
    foreach (jobs[k]) env.sw.post(jobs[k]);
    env.sw.doorbell(0);
    bell = env.axi_vif.cycle;
    env.wait_frames();
    stream_end = frames[$].in_last;
    env.sw.wait_all();
    if (env.sb.cpl_cycles.size() != njobs) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: %0d completion records seen for %0d jobs",
                             name,
                             n,
                             env.sb.cpl_cycles.size(),
                             njobs
                             ));
      return;
    end
    worst        = 0;
    after_stream = 0;
    foreach (env.sb.cpl_cycles[k]) begin
      longint unsigned c;
      c = env.sb.cpl_cycles[k];
      if (c - bell > worst) worst = c - bell;
      if (c >= stream_end) after_stream++;
      if (n == 0) continue;
      lim = bound_of(n, k + 1);
      if (c - bell > lim) begin
        jice_env_report::error($sformatf(
                               "%s: N = %0d: job %0d of %0d: record written %0d cycles %s %0d",
                               name,
                               n,
                               k + 1,
                               njobs,
                               c - bell,
                               "after the doorbell, bound",
                               lim
                               ));
      end
      if (c >= stream_end) begin
        jice_env_report::error($sformatf(
                               "%s: N = %0d: job %0d of %0d: record written %0d cycles %s",
                               name,
                               n,
                               k + 1,
                               njobs,
                               c - stream_end,
                               "after the stream's last ingress beat"
                               ));
      end
    end
    // the check above can fail only while the stream outlasts the bound
    if (n != 0 && stream_end <= bell + bound_of(n, njobs)) begin
      jice_env_report::error($sformatf(
                             "%s: N = %0d: the stream ended %0d cycles after the doorbell, %s %0d",
                             name,
                             n,
                             stream_end - bell,
                             "before the last job's bound",
                             bound_of(
                               n, njobs
                             )
                             ));
    end
    $display("PERF inline_share_bound_%0d_jobs%0d_doorbell_to_record_worst %0d - INFO (%s)", n,
             njobs, worst,
             "cycles, 64-byte AES-256 encryption jobs under a 64-byte protect stream");
    if (n != 0) begin
      $display("PERF inline_share_bound_%0d_jobs%0d_bound %0d - INFO (%s)", n, njobs, bound_of(
               n, njobs), "cycles from the doorbell, the test's bound of the last job");
    end
    $display("PERF inline_share_bound_%0d_jobs%0d_stream %0d - INFO (%s, %0d frames, %0d %s)", n,
             njobs, stream_end - frames[0].in_first, "cycles from first to last ingress beat",
             nframes, after_stream, "records after the stream");
  endtask

endclass : jice_test_inline_share_bound
