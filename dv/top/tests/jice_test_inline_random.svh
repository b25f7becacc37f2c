// top_inline_random: random inline frames of every mode, both directions, offsets 0, 30, 50 and
// random, AAD_LEN 20, 28 and random, lengths 1 to 1,600 bytes and a few 9,216-byte jumbo frames
// (good, forged, replayed, malformed, start errors), mixed with random look-aside jobs, key
// installs and zeroizes under traffic (look-aside contexts at any time, the scoreboard taking
// either key state; inline contexts between their frames, and installs that land on a
// context's frames in flight: the frames queued before it all had their start read by the store,
// so they finish with the old key and receive state, as the model predicted them, and the later
// ones use the new key), random ingress gaps (between frames and, for some frames, inside them)
// and egress backpressure with long stalls. Two phases with a reset under traffic between them
// (frames in the port, jobs in flight). Every egress byte, tkeep, tlast and tuser is checked
// against jice_ref_inline frame by frame, continuity for frames taken without an ingress gap,
// every look-aside job against the engine model; the frame counters at drain points during the
// traffic (the inline frames stop, the port empties) and at the end.
// +frames=N frames per phase (default 500), +jobs=N look-aside jobs per phase (default 80).
class jice_test_inline_random extends jice_test_inline_base;

  int unsigned n_inl_frames;
  int unsigned n_jobs;
  int unsigned n_la_ctx;  // look-aside contexts 0..n_la_ctx-1
  bit [7:0] inl_ctx[$];  // contexts of the inline frames
  bit la_done;
  bit frames_done;
  bit rot_done;
  int unsigned rotations;
  int unsigned inl_rotations;
  int unsigned jumbo;
  int unsigned in_flight_ops;  // installs that landed on frames of their context in the port
  int unsigned in_flight_frames;  // frames of the context in the port at those installs
  int unsigned in_flight_validated;  // of them validated (frame end against the old state)
  int unsigned counter_checks;  // drain points with the frame counters compared
  int unsigned start_base[256];  // store's start count of each context at the phase start
  int unsigned start_sent[256];  // frames queued since then whose start reads the context

  function new(jice_env env);
    super.new("top_inline_random", env);
    n_inl_frames = 500;
    n_jobs       = 80;
    void'($value$plusargs("frames=%d", n_inl_frames));
    void'($value$plusargs("jobs=%d", n_jobs));
    max_cycles   = 3_000 * longint'(n_inl_frames + n_jobs) + 2_000_000;
    n_la_ctx     = (SpecNumContexts >= 16) ? 6 : 2;
    rotations    = 0;
    inl_rotations = 0;
    jumbo        = 0;
    in_flight_ops = 0;
    in_flight_frames = 0;
    in_flight_validated = 0;
    counter_checks = 0;
  endfunction

  virtual task body();
    if (!jice_ctx_probe::present) begin
      jice_env_report::error({name, ": the context store probe (jice_ctx_bind) is not in the build"
                             });
      return;
    end
    for (int unsigned c = n_la_ctx; c < SpecNumContexts && c < n_la_ctx + 8; c++) begin
      inl_ctx.push_back(8'(c));
    end
    phase(1);
    // reset under traffic: stop posting, then reset with frames in the port and jobs in flight
    jice_env_report::info($sformatf(
                          "%s: reset with %0d frames in the port and %0d jobs outstanding",
                          name,
                          env.inl_sb.outstanding(),
                          env.sb.outstanding()
                          ));
    if (env.inl_sb.outstanding() == 0) begin
      jice_env_report::error("no inline frame in the port at the reset");
    end
    phase(2);
    env.sw.wait_all();
    env.wait_frames();
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d frames, %0d jumbo, %0d look-aside and %0d inline key operations",
                          name,
                          n_frames,
                          jumbo,
                          rotations,
                          inl_rotations
                          ));
    jice_env_report::info($sformatf(
                          {
                            "%s: %0d installs on frames in flight (%0d frames, %0d validated),",
                            " %0d %s"
                          },
                          name,
                          in_flight_ops,
                          in_flight_frames,
                          in_flight_validated,
                          counter_checks,
                          "counter checks at drain points"
                          ));
    if (in_flight_ops == 0) begin
      jice_env_report::error({name, ": no install landed on frames of its context in the port"});
    end
  endtask

  // One phase: bring-up, keys, then frames, jobs and key operations at once. Phase 1 ends with
  // work still in flight (the caller resets); phase 2 drains.
  task phase(int unsigned p);
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(60, 70);
    env.apb.idle_pct = 10;
    env.snk.set_backpressure(75, 1);
    env.src.gap_pct = 30;
    env.src.gap_max = 6;
    install_keys(n_la_ctx);
    foreach (inl_ctx[i]) new_sa(inl_ctx[i]);
    foreach (start_base[c]) begin
      start_base[c] = jice_ctx_probe::inl_starts[c];
      start_sent[c] = 0;
    end
    la_done     = 1'b0;
    frames_done = 1'b0;
    rot_done    = 1'b0;
    fork
      lookaside();
      frames();
      rotate();
    join
    if (p == 1) begin
      // frames and jobs in flight now: the reset follows
      repeat ($urandom_range(60, 10)) @(posedge env.rst_vif.clk);
    end
  endtask

  // A new security association on an inline context: random key size, window, initial PN
  task new_sa(bit [7:0] ctx, bit drain = 1'b1);
    bit [31:0] window;
    bit [31:0] pn0;
    case ($urandom_range(
      3
    ))
      0: window = 32'd0;
      1: window = 32'($urandom_range(8, 1));
      2: window = 32'($urandom_range(1000, 9));
      default: window = 32'hffff_ffff;
    endcase
    pn0 = ($urandom_range(9) == 0) ? 32'hffff_ff00 + 32'($urandom_range(200)) :
      32'($urandom_range(100000));
    setup_sa(ctx, jice_env::rand_key_size(), window, pn0, jice_policy_all(), '0, '0, drain);
  endtask

  // An install on ctx while its frames stream: the generator keeps off ctx (sa_busy) until the
  // store has taken the frame start of every frame of ctx queued so far (its read of the
  // context), then the install goes at once, without waiting for those frames to leave
  task install_in_flight(bit [7:0] ctx);
    longint unsigned n;
    int unsigned     open;
    env.sa_busy[ctx] = 1'b1;
    n = 0;
    while (jice_ctx_probe::inl_starts[ctx] - start_base[ctx] != start_sent[ctx]) begin
      @(posedge env.rst_vif.clk);
      if (++n > 500_000) begin
        jice_env_report::error($sformatf(
                               "%s: %0d of %0d frame starts of context %0d taken",
                               name,
                               jice_ctx_probe::inl_starts[ctx] - start_base[ctx],
                               start_sent[ctx],
                               ctx
                               ));
        break;
      end
    end
    open = env.inl_sb.outstanding_ctx(ctx);
    if (open != 0) begin
      in_flight_ops++;
      in_flight_frames += open;
      foreach (env.inl_sb.exp_q[i]) begin
        if (env.inl_sb.exp_q[i].sb.ctx == ctx &&
            env.inl_sb.exp_q[i].sb.dir == jice_ref_inline::DirValidate) begin
          in_flight_validated++;
        end
      end
    end
    new_sa(ctx, 1'b0);
    env.sa_busy[ctx] = 1'b0;
  endtask

  // A drain point: the inline frames stop until the port is empty, then the frame counters are
  // compared with the scoreboard's (look-aside jobs go on)
  task counters_at_drain();
    env.sa_all_busy = 1'b1;
    env.wait_frames();
    repeat (4) @(posedge env.rst_vif.clk);
    check_counters($sformatf("%s drain point %0d", name, counter_checks));
    counter_checks++;
    env.sa_all_busy = 1'b0;
  endtask

  task lookaside();
    for (int unsigned i = 0; i < n_jobs; i++) begin
      jice_job j;
      j = rand_job(SpecNumQueues, n_la_ctx, 4096);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
      if ($urandom_range(2) == 0) env.sw.doorbell(j.q);
      repeat ($urandom_range(300)) @(posedge env.rst_vif.clk);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
    la_done = 1'b1;
  endtask

  // A random offset of INL_CONF_OFS: 0, 30, 50 or random
  static function int unsigned rand_offset();
    case ($urandom_range(
      3
    ))
      0: return 0;
      1: return 30;
      2: return 50;
      default: return $urandom_range(127);
    endcase
  endfunction

  static function int unsigned rand_aad_len();
    case ($urandom_range(
      3
    ))
      0, 1: return 20;
      2: return 28;
      default: return $urandom_range(64, 20);
    endcase
  endfunction

  // Length of the frame: 1..1,600 bytes (mostly above the header), a few jumbo frames
  function int unsigned rand_total(int unsigned aad_len);
    int unsigned p;
    p = $urandom_range(999);
    if (p < 4) begin
      jumbo++;
      return 9216;
    end
    if (p < 80) return $urandom_range(aad_len + 16, 1);
    if (p < 600) return $urandom_range(200, aad_len + 16);
    return $urandom_range(1600, 200);
  endfunction

  // One random frame on ctx
  function jice_inl_frame rand_frame(bit [7:0] ctx);
    jice_inl_frame f;
    bit [1:0]      mode;
    int unsigned   ofs;
    int unsigned   aad;
    int unsigned   total;
    int unsigned   p;
    bit [31:0]     pn;
    bit [32:0]     next;
    mode  = 2'($urandom_range(2));
    ofs   = (mode == jice_ref_inline::ModeConfOfs) ? rand_offset() : 0;
    aad   = rand_aad_len();
    total = rand_total(aad);
    p     = $urandom_range(99);
    if ($urandom_range(1) == 0) begin
      f = protect_frame(ctx, mode, ofs, aad, (total > aad) ? total - aad : 0, total);
    end else begin
      next = env.inl_model.rx_next_pn[ctx];
      if (p < 70) pn = 32'(next) + 32'($urandom_range(3));  // in order, or a little ahead
      else if (p < 80) pn = 32'(next) - 32'($urandom_range(3, 1));  // behind: window decides
      else if (p < 85) pn = $urandom();
      else pn = 32'(next);
      if (next[32]) pn = 32'hffff_ffff;
      if (total <= 16) begin
        f         = new($sformatf("%s-validate", name));
        f.sb      = make_sb(ctx, jice_ref_inline::DirValidate, mode, ofs, aad, pn);
        f.ingress = jice_job::rand_bytes(total);
      end else begin
        forge_e how;
        how = FORGE_NONE;
        if (p >= 92) how = forge_e'($urandom_range(FORGE_SIDEBAND, FORGE_ICV));
        f = validate_frame(ctx, mode, ofs, aad, (total - 16 > aad) ? total - 16 - aad : 0, pn, how,
                           total - 16);
      end
    end
    // start errors now and then
    if ($urandom_range(99) < 3) begin
      case ($urandom_range(
        3
      ))
        0: f.sb.mode = 2'd3;
        1: f.sb.reserved = 12'(1 << $urandom_range(11, 1));  // bit 0: RX_ERR, not reserved
        2: f.sb.aad_len = 8'($urandom_range(19));
        default: f.sb.aad_len = 8'($urandom_range(255, 65));
      endcase
    end
    f.gaps_inside = ($urandom_range(99) < 15);
    return f;
  endfunction

  task frames();
    int unsigned i;
    i = 0;
    // the quota first; then more frames until the key operations stop, so that frames are in the
    // port when the phase ends (and, in phase 1, the reset comes)
    while (i < n_inl_frames || !rot_done) begin
      bit [7:0] ctx;
      int unsigned burst;
      ctx = inl_ctx[$urandom_range(inl_ctx.size()-1)];
      if (!env.ctx_free(ctx)) begin
        @(posedge env.rst_vif.clk);
        continue;
      end
      // a burst of frames of one context, back to back when the source draws no gap
      burst = ($urandom_range(4) == 0) ? $urandom_range(6, 2) : 1;
      for (int unsigned k = 0; k < burst; k++) begin
        jice_inl_frame f;
        f = rand_frame(ctx);
        if (burst > 1) f.gaps_inside = 1'b0;
        send(f);
        if (!env.inl_model.sideband_malformed(f.sb)) start_sent[ctx]++;
        i++;
      end
      if (i >= n_inl_frames) frames_done = 1'b1;
      // keep the source queue short so the model runs close to the port
      while (env.src.pending() > 8) @(posedge env.rst_vif.clk);
    end
  endtask

  // Key operations under traffic until the frames (their quota) and the jobs are posted
  task rotate();
    while (!(la_done && frames_done)) begin
      int unsigned p;
      for (int unsigned k = $urandom_range(3000, 800); k != 0; k--) begin
        if (la_done && frames_done) break;
        @(posedge env.rst_vif.clk);
      end
      if (la_done && frames_done) break;
      p = $urandom_range(99);
      if (p < 25) begin
        jice_key_size_e ks;
        ks = jice_env::rand_key_size();
        env.install(8'($urandom_range(n_la_ctx - 1)), ks, jice_env::rand_key(ks));
        rotations++;
      end else if (p < 35) begin
        new_sa(inl_ctx[$urandom_range(inl_ctx.size()-1)]);
        inl_rotations++;
      end else if (p < 80) begin
        install_in_flight(inl_ctx[$urandom_range(inl_ctx.size()-1)]);
        inl_rotations++;
      end else if (p < 88) begin
        counters_at_drain();
      end else if (p < 95) begin
        bit [7:0] c;
        c = inl_ctx[$urandom_range(inl_ctx.size()-1)];
        zeroize_sa(c);
        // frames of a zeroized context end with NO_KEY until the next install
        repeat ($urandom_range(800, 100)) @(posedge env.rst_vif.clk);
        new_sa(c);
        inl_rotations += 2;
      end else begin
        // zeroize all: every context, both paths; keys back afterwards
        env.inline_key_op(KL_ZERO_ALL, '0, KEY_128, '0);
        install_keys(n_la_ctx);
        foreach (inl_ctx[k]) new_sa(inl_ctx[k]);
        inl_rotations++;
      end
    end
    rot_done = 1'b1;
  endtask

endclass : jice_test_inline_random
