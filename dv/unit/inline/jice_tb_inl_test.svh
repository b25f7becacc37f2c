// The inline port test: contexts, frame builders and the phases.
// Phases: isolated frames (latency), a sweep of every mode, direction, offset and AAD length
// over lengths 1..sweep_len and larger ones, back to back and with gaps; the context store at
// its frame-end bound; random traffic with ingress gaps, egress backpressure and stalls of the
// stand-ins; start and end errors; forged and replayed frames and PN exhaustion; back-to-back
// frames of one context; jumbo frames; long egress backpressure; reset under traffic; rekey
// with frames in flight; policy and context errors among traffic; key purge. The stand-ins keep
// the contracts of the core and the store in every phase, so continuity is checked in all of
// them. After each phase the port drains and its frame counters must equal the model's.
// Watchdogs: a cycle limit and an egress stall limit (cycles with tready high and no egress
// beat while frames are expected). Key purge pulses come at random through every phase
// (purge_pm per mille of the cycles): frames in flight belong to contexts that are not purged
// and must pass unchanged; the last phase checks that a purge in an idle port zeroes every key
// and H register named in doc/inline.rst, "Key material".
// Plusargs: +seed=N (top), +frames=N (random phase), +sweep_len=N, +jumbo=N, +max_cycles=N,
// +stall_limit=N, +core_latency=N, +core_slots=N, +purge_pm=N, +rekey=N, +policy_frames=N,
// +end_wait_literal (the store stand-in's frame-end waits by the per-request bound alone).
class jice_tb_inl_test;

  virtual jice_tb_inl_if vif;
  jice_tb_inl_model model;
  jice_tb_inl_ctx ctx;
  jice_tb_inl_core core;
  jice_tb_inl_src src;
  jice_tb_inl_sink sink;
  bit in_reset = 1'b0;
  int unsigned next_id = 0;
  bit [31:0] rx_pn[256];  // next PN of validated frames per context
  key_size_e sizes[$];  // key sizes built
  int unsigned ctx256;  // a good context with an AES-256 key
  // knobs
  int unsigned n_random = 1000;
  int unsigned sweep_len = 100;
  int unsigned n_jumbo = 4;
  longint unsigned max_cycles = 20_000_000;
  int unsigned stall_limit = 30_000;
  longint unsigned quiet_cycles = 0;
  int unsigned n_rekey = 8;  // key-load writes with frames in flight
  int unsigned n_policy = 240;  // frames of the policy and context-error phase
  int unsigned purge_pm = 5;  // key purge pulses per thousand cycles
  bit purge_on = 1'b1;
  // frames out and frames checked for continuity, per drained phase
  string phase_names[$];
  int unsigned phase_out[string];
  int unsigned phase_cont[string];
  int unsigned seen_out = 0;
  int unsigned seen_cont = 0;
  int unsigned n_purges = 0;
  // contexts: 0..7 good, then one of each start error and PN state
  localparam int unsigned NumGood = 8;
  localparam int unsigned CtxNoInline = 8;
  localparam int unsigned CtxNoProtect = 9;
  localparam int unsigned CtxNoValidate = 10;
  localparam int unsigned CtxNoKey = 11;
  localparam int unsigned CtxErr = 12;
  localparam int unsigned CtxExhaust = 13;
  localparam int unsigned CtxThresh = 14;
  localparam int unsigned CtxErrNoKey = 15;  // context error on a context without a key

  function new(virtual jice_tb_inl_if vif_i);
    int unsigned la;
    int unsigned slots;
    vif = vif_i;
    if (!$value$plusargs("core_latency=%d", la)) la = SpecAes256Latency;
    if (!$value$plusargs("core_slots=%d", slots)) slots = 0;
    void'($value$plusargs("frames=%d", n_random));
    void'($value$plusargs("sweep_len=%d", sweep_len));
    void'($value$plusargs("jumbo=%d", n_jumbo));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("purge_pm=%d", purge_pm));
    void'($value$plusargs("rekey=%d", n_rekey));
    void'($value$plusargs("policy_frames=%d", n_policy));
    model      = new(SpecNumContexts);
    ctx        = new(vif);
    core       = new(vif, la);
    core.slots = slots;
    ctx.core   = core;
    if ($test$plusargs("end_wait_literal")) ctx.keep_up = 1'b0;
    src        = new(vif);
    sink       = new(vif);
    if (SpecAesKeySizes[0]) sizes.push_back(KEY_128);
    if (SpecAesKeySizes[1]) sizes.push_back(KEY_192);
    if (SpecAesKeySizes[2]) sizes.push_back(KEY_256);
    jice_tb_inl_util::info(
      $sformatf("core stand-in: AES latency %0d, %0d slots, result %0d", la, slots, core.res_latency
      ));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Contexts
  // -----------------------------------------------------------------------------------------------
  function policy_t policy(bit inl, bit enc, bit dec);
    policy_t p;
    p                 = '0;
    p.queues          = 8'hff;
    p.allow_lookaside = 1'b1;
    p.allow_inline    = inl;
    p.allow_encrypt   = enc;
    p.allow_decrypt   = dec;
    return p;
  endfunction

  function void install(int unsigned c, key_size_e size, policy_t p, bit [31:0] w,
                        bit [31:0] init_pn = 32'd1);
    bit [255:0] key;
    bit [63:0]  sci;
    key = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
           $urandom()};
    sci = {$urandom(), $urandom()};
    model.install(c, size, key, sci, p, w, init_pn);
    ctx.install(c, size, key, sci, p, w, init_pn);
    rx_pn[c] = (init_pn == 0) ? 32'd1 : init_pn;
  endfunction

  function void install_all();
    bit [31:0] windows[NumGood] = '{0, 32, 32'h8000_0000, 5, 1, 100, 0, 7};
    ctx256 = 0;
    for (int unsigned c = 0; c < NumGood; c++) begin
      install(c, sizes[c%sizes.size()], policy(1, 1, 1), windows[c]);
      if (sizes[c%sizes.size()] == KEY_256) ctx256 = c;
    end
    install(CtxNoInline, sizes[0], policy(0, 1, 1), 0);
    install(CtxNoProtect, sizes[0], policy(1, 0, 1), 0);
    install(CtxNoValidate, sizes[0], policy(1, 1, 0), 0);
    install(CtxErr, sizes[0], policy(1, 1, 1), 0);
    install(CtxExhaust, sizes[0], policy(1, 1, 1), 0);
    install(CtxThresh, sizes[0], policy(1, 1, 1), 0);
    // the context error also has an exhausted transmit PN: CTX_ERR must come alone
    model.sa[CtxErr].ctx_err = 1'b1;
    ctx.sa[CtxErr].ctx_err   = 1'b1;
    model.sa[CtxErr].tx_next = 33'h1_0000_0000;
    ctx.sa[CtxErr].tx_next   = 33'h1_0000_0000;
    model.sa[CtxErrNoKey].ctx_err = 1'b1;
    ctx.sa[CtxErrNoKey].ctx_err   = 1'b1;
    model.sa[CtxExhaust].tx_next = 33'h0_FFFF_FFFE;
    ctx.sa[CtxExhaust].tx_next   = 33'h0_FFFF_FFFE;
    model.sa[CtxThresh].tx_next = {1'b0, SpecPnThreshReset - 32'd2};
    ctx.sa[CtxThresh].tx_next   = {1'b0, SpecPnThreshReset - 32'd2};
    rx_pn[CtxNoKey] = 32'd1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Frames
  // -----------------------------------------------------------------------------------------------
  // A plain frame: DA, SA, EtherType 88-E5, TCI/AN (its SC bit set when AAD_LEN is 28 or more,
  // where an SCI follows the PN), SL (the octets after the SecTAG when fewer than 48, IEEE Std
  // 802.1AE-2018, 9.7), PN field, then user data; random bytes elsewhere
  function jice_ref_bytes_t plain(int unsigned len, int unsigned aad);
    jice_ref_bytes_t b;
    int unsigned     tag_end;
    tag_end = (aad >= 28) ? 28 : 20;
    for (int unsigned i = 0; i < len; i++) b.push_back(8'($urandom()));
    if (len > 13) begin
      b[12] = 8'h88;
      b[13] = 8'hE5;
    end
    if (len > 14) b[14] = (aad >= 28) ? (b[14] | 8'h20) : (b[14] & 8'hDF);
    if (len > 15) b[15] = (len >= tag_end && len - tag_end < 48) ? 8'(len - tag_end) : 8'h00;
    return b;
  endfunction

  function sb_t sideband(int unsigned c, bit dir, inl_mode_e mode, int unsigned ofs,
                         int unsigned aad);
    sb_t sb;
    sb             = '0;
    sb.ctx         = 8'(c);
    sb.dir         = dir;
    sb.mode        = mode;
    sb.conf_offset = 7'(ofs);
    sb.aad_len     = 8'(aad);
    sb.pn          = $urandom();
    return sb;
  endfunction

  function jice_tb_inl_frame protect_frame(int unsigned c, inl_mode_e mode, int unsigned ofs,
                                           int unsigned aad, int unsigned len);
    jice_tb_inl_frame f;
    f         = new();
    f.kind    = "protect";
    f.sb      = sideband(c, 1'b0, mode, ofs, aad);
    f.ingress = plain(len, aad);
    return f;
  endfunction

  // A validated frame: a plain frame of len bytes sealed with PN pn, or with the context's next
  // PN unless fixed_pn
  function jice_tb_inl_frame validate_frame(int unsigned c, inl_mode_e mode, int unsigned ofs,
                                            int unsigned aad, int unsigned len, bit fixed_pn = 1'b0,
                                            bit [31:0] pn = 0);
    jice_tb_inl_frame f;
    jice_ref_bytes_t  p;
    f      = new();
    f.kind = "validate";
    f.sb   = sideband(c, 1'b1, mode, ofs, aad);
    if (!fixed_pn) begin
      pn = rx_pn[c];
      rx_pn[c]++;
    end
    f.sb.pn   = pn;
    p         = plain(len, aad);
    f.ingress = model.seal(f.sb, pn, p);
    return f;
  endfunction

  function void submit(jice_tb_inl_frame f);
    jice_ref_bytes_t out;
    bit              crypto;
    bit [31:0]       pn;
    int unsigned     c;
    f.id = next_id++;
    c    = f.sb.ctx;
    pn   = (f.sb.dir == 1'b0) ? model.sa[c].tx_next[31:0] : f.sb.pn;
    f.expect_flags = model.frame(f.sb, f.ingress, out, crypto);
    f.expect_bytes = out;
    f.crypto       = crypto;
    if (crypto)
      core.expect_frame({model.sa[c].sci, pn, 32'h1}, model.sa[c].key, model.sa[c].key_size);
    src.q.push_back(f);
    sink.exp_q.push_back(f);
  endfunction

  function inl_mode_e random_mode();
    return inl_mode_e'($urandom_range(2, 0));
  endfunction

  // Random frame on a good context: mode, offset, AAD length, direction, length
  function jice_tb_inl_frame random_frame(int unsigned max_len = 1600);
    inl_mode_e m;
    int unsigned    ofs;
    int unsigned    aad;
    int unsigned    len;
    int unsigned    c;
    m   = random_mode();
    ofs = 0;
    if (m == INL_CONF_OFS) begin
      case ($urandom_range(
        3, 0
      ))
        0: ofs = 0;
        1: ofs = 30;
        2: ofs = 50;
        default: ofs = $urandom_range(SpecConfOffsetMax, 0);
      endcase
    end
    aad = jice_tb_inl_util::chance(50) ? 20 : 28;
    if (jice_tb_inl_util::chance(10)) aad = $urandom_range(SpecAadLenMax, SpecAadLenMin);
    case ($urandom_range(
      9, 0
    ))
      0, 1, 2: len = $urandom_range(100, aad + 1);
      3: len = $urandom_range(aad + SpecIcvBytes + 20, 1);
      default: len = $urandom_range(max_len, 60);
    endcase
    c = $urandom_range(NumGood - 1, 0);
    if (jice_tb_inl_util::chance(50)) return protect_frame(c, m, ofs, aad, len);
    return validate_frame(c, m, ofs, aad, len);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Cycle loop
  // -----------------------------------------------------------------------------------------------
  task automatic cycle();
    longint unsigned now;
    @(negedge vif.clk_i);
    jice_tb_inl_util::cycle++;
    now = jice_tb_inl_util::cycle;
    if (now > max_cycles) begin
      jice_tb_inl_util::fail($sformatf("cycle limit %0d reached", max_cycles));
      jice_tb_inl_util::final_report("inline");
      $finish;
    end
    if (in_reset) begin
      vif.s_tvalid        = 1'b0;
      vif.m_tready        = 1'b0;
      vif.start_req_ready = 1'b0;
      vif.start_hold      = 1'b0;
      vif.gap_req         = 1'b0;
      vif.start_rsp_valid = 1'b0;
      vif.end_req_ready   = 1'b0;
      vif.end_rsp_valid   = 1'b0;
      vif.item_ready      = 1'b0;
      vif.hpow_ready      = 1'b0;
      vif.oblk_valid      = 1'b0;
      vif.res_valid       = 1'b0;
      vif.key_purge       = 1'b0;
      #1;
      return;
    end
    vif.key_purge = purge_on && ($urandom_range(999) < purge_pm);
    if (vif.key_purge) n_purges++;
    src.drive();
    sink.drive();
    ctx.drive();
    core.drive();
    #1;
    src.sample();
    sink.sample();
    ctx.sample();
    core.sample();
    // egress stall watchdog: frames expected, tready high, no beat
    if (vif.m_tvalid && sink.ready) begin
      quiet_cycles = 0;
    end else if (!sink.idle() && sink.ready) begin
      quiet_cycles++;
      if (quiet_cycles > stall_limit) begin
        jice_tb_inl_util::fail(
          $sformatf(
          "no egress beat for %0d cycles with %0d frames expected", stall_limit, sink.exp_q.size()
          ));
        jice_tb_inl_util::final_report("inline");
        $finish;
      end
    end
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  function bit all_quiet();
    return src.idle() && sink.idle() && ctx.quiet() && core.quiet() && (vif.idle === 1'b1);
  endfunction

  // Run until every frame has left and the port is idle, then compare the frame counters
  task automatic drain(string phase);
    int unsigned wait_idle;
    wait_idle = 0;
    while (!all_quiet()) begin
      cycle();
      // every frame out and the stand-ins quiet, but the port not idle
      if (src.idle() && sink.idle() && ctx.quiet() && core.quiet()) begin
        wait_idle++;
        if (wait_idle > 1000) begin
          jice_tb_inl_util::fail($sformatf("%s: the port is not idle after its last frame", phase));
          jice_tb_inl_util::final_report("inline");
          $finish;
        end
      end
    end
    run_cycles(3);
    check_counters(phase);
  endtask

  function void check_counters(string phase);
    if (vif.cnt_protected != model.cnt_protected || vif.cnt_validated != model.cnt_validated ||
        vif.cnt_icv_fail != model.cnt_icv_fail || vif.cnt_replay_fail != model.cnt_replay_fail ||
        vif.cnt_err != model.cnt_err) begin
      jice_tb_inl_util::fail($sformatf(
                             {
                               "%s: counters protected %0d validated %0d icv %0d ",
                               "replay %0d err %0d, expected %0d %0d %0d %0d %0d"
                             },
                             phase,
                             vif.cnt_protected,
                             vif.cnt_validated,
                             vif.cnt_icv_fail,
                             vif.cnt_replay_fail,
                             vif.cnt_err,
                             model.cnt_protected,
                             model.cnt_validated,
                             model.cnt_icv_fail,
                             model.cnt_replay_fail,
                             model.cnt_err
                             ));
    end
    if (ctx.open_q.size() != 0) begin
      jice_tb_inl_util::fail(
        $sformatf("%s: %0d validated frames without a frame end", phase, ctx.open_q.size()));
    end
    if (!phase_out.exists(phase)) begin
      phase_names.push_back(phase);
      phase_out[phase]  = 0;
      phase_cont[phase] = 0;
    end
    phase_out[phase] += sink.n_frames - seen_out;
    phase_cont[phase] += sink.n_continuity - seen_cont;
    seen_out  = sink.n_frames;
    seen_cont = sink.n_continuity;
    jice_tb_inl_util::info(
      $sformatf(
      "%s done: %0d frames out, %0d checked for continuity", phase, sink.n_frames, sink.n_continuity
      ));
  endfunction

  // Traffic knobs: egress ready chance, stalls of the core stand-in (items, H powers, gap
  // requests) and of the context store stand-in (start holds, frame-end refusals within the
  // store's bound, or always the full bound). Continuity is checked in every phase: the hold
  // (unrolled AES) makes up for item and H-power stalls before a frame starts (the core never
  // stalls a started frame's items) and for frame-end answers at the store's bound; the
  // whole-frame hold (iterative AES) keeps it by construction.
  function void knobs(int unsigned ready_pct, int unsigned core_stall_pct,
                      int unsigned store_stall_pct, bit end_full = 1'b0);
    sink.check_continuity = 1'b1;
    sink.pct_ready        = ready_pct;
    core.pct_item_stall   = core_stall_pct;
    core.pct_hpow_stall   = core_stall_pct;
    core.pct_gap_req      = core_stall_pct;
    ctx.pct_start_hold    = store_stall_pct;
    ctx.pct_end_stall     = store_stall_pct;
    ctx.end_stall_full    = end_full;
  endfunction

  // Random knobs of a chunk of traffic: a quarter without stalls, a quarter with core stalls
  // alone, a quarter with store refusals alone, a quarter with both; one chunk in four of those
  // with store refusals keeps every frame end at the store's bound
  function void random_knobs(int unsigned ready_min, int unsigned core_max, int unsigned store_max);
    int unsigned k;
    int unsigned core_pct;
    int unsigned store_pct;
    bit          full;
    k         = $urandom_range(3, 0);
    core_pct  = k[0] ? $urandom_range(core_max, 1) : 0;
    store_pct = k[1] ? $urandom_range(store_max, 1) : 0;
    full      = k[1] && jice_tb_inl_util::chance(25);
    knobs($urandom_range(100, ready_min), core_pct, store_pct, full);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Phases
  // -----------------------------------------------------------------------------------------------
  task automatic do_reset(int unsigned cycles);
    in_reset   = 1'b1;
    vif.rst_ni = 1'b0;
    run_cycles(cycles);
    src.reset();
    sink.reset();
    ctx.reset();
    core.reset();
    model.reset();
    install_all();
    vif.rst_ni = 1'b1;
    in_reset   = 1'b0;
    run_cycles(2);
  endtask

  // Isolated frames into an empty port: the latency figures
  task automatic phase_latency();
    jice_tb_inl_frame f;
    int unsigned      lens[3] = '{64, 200, 1500};
    knobs(100, 0, 0);
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        for (int unsigned a = 0; a < 2; a++) begin
          foreach (lens[i]) begin
            inl_mode_e mode;
            int unsigned    ofs;
            mode = (m == 0) ? INL_INTEGRITY : (m == 1) ? INL_CONF : INL_CONF_OFS;
            ofs  = (m == 2) ? 30 : (m == 3) ? 50 : 0;
            if (d == 0) f = protect_frame(ctx256, mode, ofs, a ? 28 : 20, lens[i]);
            else f = validate_frame(ctx256, mode, ofs, a ? 28 : 20, lens[i]);
            f.measure    = 1'b1;
            f.gap_before = 10;
            submit(f);
            drain("latency");
          end
        end
      end
    end
  endtask

  // Every mode, direction, offset and AAD length over lengths 1..sweep_len and a few larger;
  // first back to back, then with gaps of 1..5 cycles between frames
  task automatic phase_sweep(bit gaps);
    int unsigned extra[12] = '{127, 128, 129, 255, 256, 257, 511, 512, 1000, 1500, 1518, 1600};
    int unsigned lens[$];
    int unsigned c;
    knobs(100, 0, 0);
    for (int unsigned l = 1; l <= sweep_len; l++) lens.push_back(l);
    foreach (extra[i]) lens.push_back(extra[i]);
    c = 0;
    for (int unsigned m = 0; m < 6; m++) begin
      inl_mode_e mode;
      int unsigned    ofs;
      mode = (m == 0) ? INL_INTEGRITY : (m == 1) ? INL_CONF : INL_CONF_OFS;
      case (m)
        2: ofs = 0;
        3: ofs = 30;
        4: ofs = 50;
        5: ofs = $urandom_range(SpecConfOffsetMax, 1);
        default: ofs = 0;
      endcase
      for (int unsigned d = 0; d < 2; d++) begin
        for (int unsigned a = 0; a < 2; a++) begin
          foreach (lens[i]) begin
            jice_tb_inl_frame f;
            if (d == 0) f = protect_frame(c, mode, ofs, a ? 28 : 20, lens[i]);
            else f = validate_frame(c, mode, ofs, a ? 28 : 20, lens[i]);
            f.kind       = gaps ? "sweep with gaps" : "sweep";
            f.gap_before = gaps ? $urandom_range(5, 1) : 0;
            submit(f);
            c = (c + 1) % NumGood;
            // keep the source queue short so that expectations follow the traffic
            while (src.q.size() > 32) cycle();
          end
        end
      end
    end
    drain(gaps ? "sweep with gaps" : "sweep");
  endtask

  task automatic phase_random(int unsigned n, string name, int unsigned max_len = 1600);
    for (int unsigned i = 0; i < n; i++) begin
      jice_tb_inl_frame f;
      if (i % 100 == 0) begin
        // each chunk runs with its own knobs (random_knobs)
        while (!all_quiet()) cycle();
        random_knobs(50, 20, 40);
      end
      f            = random_frame(max_len);
      f.kind       = name;
      f.gap_before = jice_tb_inl_util::chance(50) ? 0 : $urandom_range(20, 1);
      f.pct_gap    = jice_tb_inl_util::chance(20) ? $urandom_range(30, 1) : 0;
      submit(f);
      while (src.q.size() > 16) cycle();
    end
    drain(name);
  endtask

  // Context store at its bound: every frame end waits the full EndWaitMax cycles and is answered
  // 2 cycles after its take, with start holds at random; validated frames of every mode, both
  // AAD lengths and lengths 1..sweep_len, each followed by a protected frame (its slots keep the
  // next validated result behind the take of this frame end, the port's premise
  // ValResTaken_A), first alone, then with stalls of the core stand-in. Every gap-free frame is
  // checked for continuity: a validate hold one cycle short of the store's bound makes a
  // validated frame pause here.
  task automatic phase_store_bound();
    int unsigned extra[6] = '{127, 128, 129, 256, 512, 1500};
    int unsigned lens[$];
    int unsigned c;
    int unsigned full0;
    int unsigned end0;
    for (int unsigned l = 1; l <= sweep_len; l++) lens.push_back(l);
    foreach (extra[i]) lens.push_back(extra[i]);
    c     = 0;
    full0 = ctx.n_end_full_wait;
    end0  = ctx.n_end_req;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      string name;
      name = (pass == 0) ? "store bound" : "store bound, core stalls";
      knobs(100, (pass == 0) ? 0 : 10, 10, 1'b1);
      for (int unsigned m = 0; m < 4; m++) begin
        inl_mode_e   mode;
        int unsigned ofs;
        mode = (m == 0) ? INL_INTEGRITY : (m == 1) ? INL_CONF : INL_CONF_OFS;
        ofs  = (m == 3) ? 30 : 0;
        for (int unsigned a = 0; a < 2; a++) begin
          foreach (lens[i]) begin
            jice_tb_inl_frame f;
            f      = validate_frame(c, mode, ofs, a ? 28 : 20, lens[i]);
            f.kind = name;
            submit(f);
            f      = protect_frame(c, random_mode(), 0, 20, $urandom_range(120, 21));
            f.kind = name;
            submit(f);
            c = (c + 1) % NumGood;
            while (src.q.size() > 32) cycle();
          end
        end
      end
      drain(name);
    end
    // the phase is void unless every frame end waited the full bound
    if (ctx.n_end_req == end0 || ctx.n_end_full_wait - full0 != ctx.n_end_req - end0) begin
      jice_tb_inl_util::fail($sformatf(
                             "store bound: %0d of %0d frame ends waited %0d cycles",
                             ctx.n_end_full_wait - full0,
                             ctx.n_end_req - end0,
                             SpecEndWaitMax
                             ));
    end
    knobs(100, 0, 0);
  endtask

  // Start errors and end errors
  task automatic phase_errors();
    jice_tb_inl_frame f;
    knobs(100, 0, 0);
    // sideband MALFORMED: MODE 3, offset outside INL_CONF_OFS, AAD_LEN 19 and 65, reserved bits
    for (int unsigned d = 0; d < 2; d++) begin
      f = protect_frame(0, INL_CONF, 0, 20, 80);
      f.sb.dir  = d;
      f.sb.mode = inl_mode_e'(2'd3);
      f.kind    = "MODE 3";
      submit(f);
      f = protect_frame(0, INL_CONF, 0, 20, 80);
      f.sb.dir         = d;
      f.sb.conf_offset = 7'd30;
      f.kind           = "offset in INL_CONF";
      submit(f);
      f = protect_frame(0, INL_INTEGRITY, 0, 20, 80);
      f.sb.dir         = d;
      f.sb.conf_offset = 7'd1;
      f.kind           = "offset in INL_INTEGRITY";
      submit(f);
      f = protect_frame(0, INL_CONF, 0, 19, 80);
      f.sb.dir = d;
      f.kind   = "AAD_LEN 19";
      submit(f);
      f = protect_frame(0, INL_CONF, 0, 65, 120);
      f.sb.dir = d;
      f.kind   = "AAD_LEN 65";
      submit(f);
      f = protect_frame(0, INL_CONF, 0, 20, 60);
      f.sb.dir      = d;
      f.sb.reserved = 12'h800;
      f.kind        = "reserved bit";
      submit(f);
      if (SpecNumContexts < 256) begin
        f = protect_frame(0, INL_CONF, 0, 20, 60);
        f.sb.dir = d;
        f.sb.ctx = 8'(SpecNumContexts);
        f.kind   = "CTX out of range";
        submit(f);
      end
    end
    // context start errors, both directions
    for (int unsigned d = 0; d < 2; d++) begin
      int unsigned cs[6] = '{
        CtxNoInline,
        CtxNoProtect,
        CtxNoValidate,
        CtxNoKey,
        CtxErr,
        CtxErrNoKey
      };
      foreach (cs[i]) begin
        for (int unsigned len = 30; len < 300; len += 97) begin
          if (d == 0) f = protect_frame(cs[i], INL_CONF, 0, 20, len);
          else f = validate_frame(cs[i], INL_CONF, 0, 20, len);
          f.kind = "context start error";
          submit(f);
        end
      end
    end
    // PN exhaustion: 0xFFFF_FFFE and 0xFFFF_FFFF are used, then every protect is refused;
    // validation on the context still works
    for (int unsigned i = 0; i < 5; i++) begin
      f = protect_frame(CtxExhaust, INL_CONF, 0, 20, 90);
      f.kind = "PN exhaustion";
      submit(f);
      f = validate_frame(CtxExhaust, INL_CONF, 0, 20, 90);
      f.kind = "validate on an exhausted context";
      submit(f);
    end
    // the threshold PN: one event
    for (int unsigned i = 0; i < 4; i++) begin
      f = protect_frame(CtxThresh, INL_INTEGRITY, 0, 28, 70);
      f.kind = "PN threshold";
      submit(f);
    end
    // end errors: frames shorter than AAD_LEN (protect) or AAD_LEN + 16 (validate), every
    // length 1..AAD_LEN + 17 raw, and frames longer than the limit
    for (int unsigned len = 1; len <= 46; len++) begin
      f = protect_frame(len % NumGood, INL_CONF, 0, 28, len);
      f.kind = "short protect";
      submit(f);
      f = protect_frame(len % NumGood, INL_CONF_OFS, 0, 28, len);
      f.sb.dir  = 1'b1;
      f.sb.conf_offset = 7'(len % 9);
      f.kind    = "short validate";
      // PN 0 fails the replay check, which a MALFORMED frame must not report
      if (len % 3 == 0) f.sb.pn = 32'd0;
      submit(f);
      while (src.q.size() > 16) cycle();
    end
    drain("errors: short frames");
    for (int unsigned d = 0; d < 2; d++) begin
      bit [31:0] p;
      // context 0 has a window of 0: a MALFORMED frame with a good ICV must not move its state,
      // so the same PN passes right after it
      p = rx_pn[0];
      if (d == 0) f = protect_frame(1, INL_CONF_OFS, 50, 20, SpecFrameMaxBytes + 17);
      else f = validate_frame(0, INL_CONF_OFS, 50, 20, SpecFrameMaxBytes + 1, 1'b1, p);
      f.kind = "longer than 16,383 bytes";
      submit(f);
      if (d == 1) begin
        f = validate_frame(0, INL_CONF, 0, 20, 200, 1'b1, p);
        f.kind = "same PN after a MALFORMED frame";
        submit(f);
        rx_pn[0] = p + 1;
      end
      if (d == 0) f = protect_frame(2, INL_CONF, 0, 20, SpecFrameMaxBytes);
      else f = validate_frame(2, INL_CONF, 0, 20, SpecFrameMaxBytes - SpecIcvBytes);
      f.kind = "16,383 bytes";
      submit(f);
    end
    drain("errors");
  endtask

  // Forged and replayed frames
  task automatic phase_forge_replay();
    jice_tb_inl_frame f;
    int unsigned      pos;
    knobs(100, 0, 0);
    for (int unsigned i = 0; i < 40; i++) begin
      int unsigned c;
      c = i % 4;
      f = validate_frame(c, random_mode(), 0, 20, $urandom_range(300, 40));
      case (i % 5)
        0: begin
          pos = f.ingress.size() - 1 - $urandom_range(15, 0);
          f.kind = "ICV byte flipped";
        end
        1: begin
          pos = $urandom_range(f.ingress.size() - 17, 20);
          f.kind = "text byte flipped";
        end
        2: begin
          pos = $urandom_range(15, 0);
          f.kind = "header byte flipped";
        end
        3: begin
          pos = $urandom_range(19, 16);
          f.kind = "SecTAG PN byte flipped";
        end
        default: begin
          pos = 0;
          f.sb.pn = f.sb.pn + 32'd1000;
          f.kind = "sideband PN differs";
        end
      endcase
      if (i % 5 != 4) f.ingress[pos] = f.ingress[pos] ^ (8'h1 << $urandom_range(7, 0));
      submit(f);
    end
    drain("forged");
    // replay: the same PN twice, a PN below the window, PN 0, order within the window
    for (int unsigned c = 0; c < 4; c++) begin
      bit [31:0] p;
      p = rx_pn[c];
      f = validate_frame(c, INL_CONF, 0, 20, 100, 1'b1, p);
      f.kind = "PN p";
      submit(f);
      f = validate_frame(c, INL_CONF, 0, 20, 100, 1'b1, p);
      f.kind = "PN p again";
      submit(f);
      f = validate_frame(c, INL_CONF, 0, 20, 100, 1'b1, p + 10);
      f.kind = "PN p + 10";
      submit(f);
      f = validate_frame(c, INL_CONF, 0, 20, 100, 1'b1, p + 5);
      f.kind = "PN p + 5 (within the window or not)";
      submit(f);
      f = validate_frame(c, INL_CONF, 0, 20, 100, 1'b1, 32'd0);
      f.kind = "PN 0";
      submit(f);
      rx_pn[c] = p + 11;
    end
    drain("replayed");
  endtask

  // Frames of one context back to back: consecutive PNs, replay updates seen by the next frame
  task automatic phase_one_context();
    jice_tb_inl_frame f;
    bit [31:0]        p;
    knobs(100, 0, 0);
    for (int unsigned i = 0; i < 60; i++) begin
      f = protect_frame(3, random_mode(), 0, 20, $urandom_range(120, 21));
      f.kind = "one context, protect";
      submit(f);
    end
    for (int unsigned i = 0; i < 30; i++) begin
      p = rx_pn[0];
      f = validate_frame(0, INL_CONF, 0, 20, $urandom_range(100, 37), 1'b1, p);
      f.kind = "one context, validate";
      submit(f);
      // the same PN right behind it: must see the update of the frame in front
      f = validate_frame(0, INL_CONF, 0, 20, $urandom_range(100, 37), 1'b1, p);
      f.kind = "one context, validate replayed";
      submit(f);
      rx_pn[0] = p + 1;
    end
    drain("one context");
  endtask

  task automatic phase_jumbo();
    knobs(100, 0, 0);
    for (int unsigned i = 0; i < n_jumbo; i++) begin
      jice_tb_inl_frame f;
      case (i % 4)
        0: f = protect_frame(ctx256, INL_CONF, 0, 20, 9216);
        1: f = validate_frame(ctx256, INL_CONF_OFS, 50, 28, 9216 - SpecIcvBytes);
        2: f = protect_frame(1, INL_INTEGRITY, 0, 28, 9216);
        default: f = validate_frame(2, INL_CONF_OFS, 30, 20, 9216 - SpecIcvBytes);
      endcase
      f.kind = "jumbo";
      submit(f);
    end
    drain("jumbo");
  endtask

  // Long egress backpressure in the middle of traffic
  task automatic phase_backpressure();
    knobs(90, 5, 10);
    for (int unsigned i = 0; i < 60; i++) begin
      jice_tb_inl_frame f;
      f      = random_frame();
      f.kind = "long backpressure";
      submit(f);
      if (i % 15 == 7) begin
        run_cycles(50);
        sink.stall(3000);
      end
      while (src.q.size() > 16) cycle();
    end
    drain("long backpressure");
  endtask

  task automatic phase_reset();
    knobs(80, 5, 10);
    for (int unsigned i = 0; i < 30; i++) begin
      jice_tb_inl_frame f;
      f      = random_frame(400);
      f.kind = "before reset";
      submit(f);
    end
    run_cycles(400);
    jice_tb_inl_util::info($sformatf("reset with %0d frames expected", sink.exp_q.size()));
    do_reset(5);
    phase_random(100, "after reset", 600);
  endtask

  // Rekey with frames in flight (inline.rst, "Receive replay state"; ctx.rst, "Frames in flight
  // across a key-load write"): an install or zeroize of context c lands while frames of c, whose
  // starts the store has answered, are still in the port, among frames of another context. Those
  // frames finish with the old key (the core stand-in checks every frame's key) and are checked
  // against the old receive state, where an old PN still passes and a repeated one fails; the
  // frames after the write use the new key and the new state from its initial PN, in which an old
  // PN and a PN just below the window are replays; after a zeroize they leave with NO_KEY.
  task automatic phase_rekey(int unsigned rounds);
    int unsigned n_inflight;
    int unsigned marked_before;
    n_inflight    = 0;
    marked_before = ctx.n_marked;
    for (int unsigned r = 0; r < rounds; r++) begin
      jice_tb_inl_frame f;
      int unsigned      c;
      int unsigned      other;
      int unsigned      target;
      int unsigned      n_c;
      bit               zero;
      bit [31:0]        init_pn;
      bit [31:0]        w;
      bit [31:0]        old_p;
      longint           old_low;
      key_size_e   size;
      // contexts 5 and 1 (windows 100 and 32); half of the rounds with stalls of the stand-ins
      c     = (r % 2 == 0) ? 5 : 1;
      other = (c + 2) % NumGood;
      zero  = (r % 4 == 3);
      w     = model.sa[c].window;
      size  = model.sa[c].key_size;
      if (r % 4 < 2) knobs(100, 0, 0);
      else knobs($urandom_range(100, 70), $urandom_range(10, 1), $urandom_range(30, 1));
      target = ctx.n_start_req;
      old_p  = rx_pn[c];
      for (int unsigned k = 0; k < 6; k++) begin
        case (k % 3)
          0: f = validate_frame(c, random_mode(), 0, 20, $urandom_range(1500, 300));
          1: f = protect_frame(c, random_mode(), 0, 28, $urandom_range(1500, 300));
          default: f = validate_frame(other, INL_CONF, 0, 20, $urandom_range(400, 60));
        endcase
        f.kind = "rekey: old key";
        submit(f);
      end
      target += 6;
      // below the old window (when it has one above PN 1): REPLAY_FAIL against the old state,
      // while the new state, started lower, would pass it
      old_low = longint'(model.sa[c].rx_next) - longint'(w) - 1;
      if (old_low >= 1) begin
        f      = validate_frame(c, INL_CONF, 0, 20, 300, 1'b1, 32'(old_low));
        f.kind = "rekey: old key, PN below the old window";
        submit(f);
        target++;
      end
      // the key-load write comes once the store has answered the last old frame's start
      while (ctx.n_start_req < target) cycle();
      n_c = 0;
      foreach (sink.exp_q[i]) if (int'(sink.exp_q[i].sb.ctx) == c) n_c++;
      n_inflight += n_c;
      // the new state starts far above or far below the old one, so that the frames in flight
      // pass or fail only against the old state
      if (model.sa[c].rx_next > 33'd3000) init_pn = 32'd200 + $urandom_range(100, 0);
      else init_pn = 32'd5000 + $urandom_range(1000, 0);
      if (zero) begin
        model.zeroize(c);
        ctx.zeroize(c);
        f      = protect_frame(c, INL_CONF, 0, 20, 200);
        f.kind = "rekey: after zeroize";
        submit(f);
        f      = validate_frame(c, INL_CONF, 0, 20, 200, 1'b1, old_p + 1);
        f.kind = "rekey: after zeroize";
        submit(f);
        drain("rekey: zeroize with frames in flight");
      end
      install(c, size, policy(1, 1, 1), w, init_pn);
      f      = validate_frame(c, INL_CONF, 0, 20, 200, 1'b1, old_p + 1);
      f.kind = "rekey: new key, a PN of the old key";
      submit(f);
      f      = validate_frame(c, INL_CONF_OFS, 30, 28, 250, 1'b1, init_pn - w - 1);
      f.kind = "rekey: new key, PN below the window";
      submit(f);
      f      = validate_frame(c, INL_CONF, 0, 20, 120, 1'b1, init_pn - w);
      f.kind = "rekey: new key, lowest PN of the window";
      submit(f);
      f      = validate_frame(c, INL_INTEGRITY, 0, 20, 90, 1'b1, init_pn);
      f.kind = "rekey: new key, initial PN";
      submit(f);
      rx_pn[c] = init_pn + 1;
      for (int unsigned k = 0; k < 3; k++) begin
        f      = protect_frame(c, random_mode(), 0, 20, $urandom_range(600, 40));
        f.kind = "rekey: new key, protect";
        submit(f);
        f      = validate_frame(other, INL_CONF, 0, 20, $urandom_range(400, 60));
        f.kind = "rekey: other context";
        submit(f);
      end
      drain("rekey");
    end
    begin
      string msg;
      msg = $sformatf("rekey: %0d frames of the context in flight at %0d key-load writes,",
                      n_inflight, rounds);
      msg = $sformatf("%s %0d frame ends against the replaced state", msg,
                      ctx.n_marked - marked_before);
      jice_tb_inl_util::info(msg);
    end
    if (rounds != 0 && n_inflight == 0) begin
      jice_tb_inl_util::fail("rekey: no frame of the context in flight at a key-load write");
    end
    if (rounds != 0 && ctx.n_marked == marked_before) begin
      jice_tb_inl_util::fail("rekey: no validated frame crossed a key-load write");
    end
  endtask

  // Policy and context errors among good traffic (inline.rst, "Errors"): a refused frame leaves
  // with the ingress length, zero bytes and its flag, and the frames around it are unaffected.
  // Context CtxErr gives its error in the record's ecc_error alone here: still CTX_ERR, and its
  // key (left in the record by the stand-in) must never reach the core.
  task automatic phase_policy_ecc(int unsigned n);
    int unsigned bad[5] = '{CtxNoInline, CtxNoProtect, CtxNoValidate, CtxErr, CtxErrNoKey};
    ctx.sa[CtxErr].ecc_only = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      jice_tb_inl_frame f;
      if (i % 60 == 0) begin
        while (!all_quiet()) cycle();
        random_knobs(60, 10, 30);
      end
      if (jice_tb_inl_util::chance(35)) begin
        int unsigned    c;
        int unsigned    len;
        inl_mode_e m;
        c   = bad[$urandom_range(4, 0)];
        len = $urandom_range(600, 40);
        m   = random_mode();
        if (jice_tb_inl_util::chance(50)) f = protect_frame(c, m, 0, 20, len);
        else f = validate_frame(c, m, 0, 20, len);
        f.kind = "policy or context error among traffic";
      end else begin
        f      = random_frame(800);
        f.kind = "traffic around policy and context errors";
      end
      f.gap_before = jice_tb_inl_util::chance(70) ? 0 : $urandom_range(5, 1);
      submit(f);
      while (src.q.size() > 16) cycle();
    end
    drain("policy and context errors among traffic");
    ctx.sa[CtxErr].ecc_only = 1'b0;
  endtask

  // Key purge: frequent purges under core stalls, then a purge in an idle port: the last frame's
  // key, SCI and H powers are in the named registers (checked first, so the check can fail),
  // then one purge pulse must zero all of them
  task automatic phase_purge();
    jice_tb_inl_frame f;
    int unsigned      pm;
    int unsigned      slots;
    // purges in one cycle of five while the core stand-in stalls the items: a purge then often
    // meets a frame whose LEN and TAG wait, whose key and SCI it must leave in place
    pm       = purge_pm;
    purge_pm = 200;
    knobs(100, 40, 20);
    for (int unsigned i = 0; i < 200; i++) begin
      f            = random_frame(200);
      f.kind       = "purges under core stalls";
      f.gap_before = jice_tb_inl_util::chance(50) ? 0 : $urandom_range(3, 1);
      submit(f);
      while (src.q.size() > 16) cycle();
    end
    drain("purges under core stalls");
    purge_pm = pm;
    purge_on = 1'b0;
    knobs(100, 0, 0);
    slots      = core.slots;
    core.slots = 0;  // no other stall of the items after the one below
    f = protect_frame(ctx256, INL_CONF, 0, 20, 100);
    submit(f);
    // the core stand-in stalls while the frame's first TEXT item is offered, so that the item
    // register's second entry takes the next TEXT item and keeps it (no later stall loads that
    // entry again): J0 and TEXT are the only items with a key, and the frame's last item (LEN,
    // zero operand) leaves the first entry without one
    while (!(vif.item_valid && vif.item.kind == ITEM_TEXT)) cycle();
    core.pct_item_stall = 100;
    run_cycles(4);
    core.pct_item_stall = 0;
    drain("purge");
    core.slots = slots;
    knobs(100, 0, 0);
    run_cycles(5);
    if (vif.probe_key == '0 || vif.probe_hpow == '0 || vif.probe_ctr == '0 ||
        (vif.probe_item_a_key == '0 && vif.probe_item_b_key == '0)) begin
      jice_tb_inl_util::fail(
        "purge: the last frame's key, SCI or H powers are not in the registers");
    end
    @(negedge vif.clk_i);
    vif.key_purge = 1'b1;
    @(negedge vif.clk_i);
    vif.key_purge = 1'b0;
    @(negedge vif.clk_i);
    if (vif.probe_key != '0) jice_tb_inl_util::fail("purge: key_q not cleared");
    if (vif.probe_hpow != '0) jice_tb_inl_util::fail("purge: hpow_q not cleared");
    if (vif.probe_ctr != '0) jice_tb_inl_util::fail("purge: ctr_q (SCI) not cleared");
    if (vif.probe_item_a_key != '0 || vif.probe_item_b_key != '0) begin
      jice_tb_inl_util::fail("purge: a key field of the item register not cleared");
    end
    if (vif.probe_item_a_ctr != '0 || vif.probe_item_b_ctr != '0) begin
      jice_tb_inl_util::fail("purge: a counter (SCI) field of the item register not cleared");
    end
    jice_tb_inl_util::info($sformatf("purge: %0d random purge pulses under traffic", n_purges));
    if (purge_pm != 0 && n_purges == 0) jice_tb_inl_util::fail("purge: no purge under traffic");
    // frames after the purge still pass
    purge_on = 1'b1;
    phase_random(50, "after purge", 400);
  endtask

  // SecTAG short length (IEEE Std 802.1AE-2018, 9.7): secure data of 1..48 octets (SL 1..47 and
  // 0) in every mode, both AAD lengths and both directions; validated frames padded after the ICV
  // (0, 1, 15, 16, 17 and 1..64 random octets, as a MAC pads short frames), back to back; SL
  // octets that do not fit the frame (protect: SL one off, 0 for a short frame, 48, a reserved
  // bit; validate: truncated inside the ICV, no secure data); the model gives every expectation,
  // and the frames meant good must be good in it
  task automatic phase_short_length();
    int unsigned secure[10] = '{1, 2, 15, 16, 17, 31, 32, 46, 47, 48};
    int unsigned pads[6] = '{0, 1, 15, 16, 17, 99};
    int unsigned c;
    int unsigned n_good;
    knobs(100, 0, 0);
    c      = 0;
    n_good = 0;
    for (int unsigned m = 0; m < 4; m++) begin
      inl_mode_e   mode;
      int unsigned ofs;
      mode = (m == 0) ? INL_INTEGRITY : (m == 1) ? INL_CONF : INL_CONF_OFS;
      ofs  = (m == 3) ? 30 : 0;
      for (int unsigned a = 0; a < 2; a++) begin
        int unsigned aad;
        aad = a ? 28 : 20;
        foreach (secure[i]) begin
          jice_tb_inl_frame f;
          int unsigned      len;
          len = aad + secure[i];
          f = protect_frame(c, mode, ofs, aad, len);
          f.kind = $sformatf("SL protect, %0d octets", secure[i]);
          submit(f);
          if (f.expect_flags != '0) jice_tb_inl_util::fail({f.describe(), ": model flags"});
          n_good++;
          foreach (pads[k]) begin
            int unsigned p;
            p = (pads[k] == 99) ? $urandom_range(64, 1) : pads[k];
            f = validate_frame(c, mode, ofs, aad, len);
            for (int unsigned j = 0; j < p; j++) f.ingress.push_back(8'($urandom()));
            f.kind = $sformatf("SL validate, %0d octets, %0d padding", secure[i], p);
            submit(f);
            if (secure[i] < 48 && f.expect_flags != '0) begin
              jice_tb_inl_util::fail({f.describe(), ": model flags"});
            end
            n_good++;
            c = (c + 1) % NumGood;
          end
          // SL octets that do not fit the frame: MALFORMED (the model's rule)
          f = protect_frame(c, mode, ofs, aad, len);
          case (i % 4)
            0: f.ingress[15] = 8'(secure[i] % 47 + 1);
            1: f.ingress[15] = 8'd48;
            2: f.ingress[15] = f.ingress[15] | 8'h40;
            default: f.ingress[15] = (secure[i] < 48) ? 8'h00 : 8'h2f;
          endcase
          f.kind = "SL protect, octet wrong";
          submit(f);
          if (!f.expect_flags.malformed) jice_tb_inl_util::fail({f.describe(), ": model flags"});
          if (secure[i] < 48) begin
            f = validate_frame(c, mode, ofs, aad, len);
            repeat ($urandom_range(16, 1)) void'(f.ingress.pop_back());
            f.kind = "SL validate, truncated";
            submit(f);
          end
          while (src.q.size() > 32) cycle();
        end
        // no secure data: SL 0 with fewer than 48 octets
        begin
          jice_tb_inl_frame f;
          f = validate_frame(c, mode, 0, aad, aad);
          f.kind = "SL validate, no secure data";
          submit(f);
          if (!f.expect_flags.malformed) jice_tb_inl_util::fail({f.describe(), ": model flags"});
        end
      end
    end
    drain("short length");
    jice_tb_inl_util::info($sformatf("short length: %0d frames meant good", n_good));
  endtask

  task automatic run();
    do_reset(5);
    phase_latency();
    phase_sweep(1'b0);
    phase_sweep(1'b1);
    phase_store_bound();
    phase_errors();
    phase_forge_replay();
    phase_short_length();
    phase_one_context();
    phase_rekey(n_rekey);
    phase_policy_ecc(n_policy);
    phase_jumbo();
    phase_random(n_random, "random");
    phase_backpressure();
    phase_reset();
    phase_purge();
    report();
    jice_tb_inl_util::final_report("inline");
  endtask

  function void report();
    string dn[2] = '{"protect", "validate"};
    string mn[3] = '{"integrity", "conf", "conf-offset"};
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned m = 0; m < 3; m++) begin
        if (sink.lat_n[d][m] != 0) begin
          $display("PERF inline first ingress beat -> first egress beat, %s %s: %s", dn[d], mn[m],
                   $sformatf("min %0d max %0d cycles (%0d frames)", sink.lat_min[d][m],
                             sink.lat_max[d][m], sink.lat_n[d][m]));
        end
      end
    end
    $display(
      "PERF inline ICV: egress beat of the last payload byte -> beat of the last ICV byte: %s",
      $sformatf("min %0d max %0d cycles (%0d frames)", sink.icv_min, sink.icv_max, sink.icv_n));
    $display("PERF inline ICV: last ingress beat -> last ICV beat, isolated frames: max %0d",
             sink.icv_in_max);
    // The targets (AES-256 protect, every mode; ICV) at the configurations they are given for:
    // a MISSED target fails, and so does a target with no frame measured
    if (SpecAesKeySizes[2] && SpecDataWidth == 128 && SpecAesUnrolled) begin
      int unsigned lat_worst;
      int unsigned lat_frames;
      bit          lat_all_modes;
      lat_worst     = 0;
      lat_frames    = 0;
      lat_all_modes = 1'b1;
      for (int unsigned m = 0; m < 3; m++) begin
        if (sink.lat_n[0][m] == 0) lat_all_modes = 1'b0;
        if (sink.lat_max[0][m] > lat_worst) lat_worst = sink.lat_max[0][m];
        lat_frames += sink.lat_n[0][m];
      end
      if (!lat_all_modes) begin
        jice_tb_inl_util::fail(
          "PERF target first beat: a protect mode has no AES-256 frame measured");
      end else begin
        $display(
          "PERF target first beat <= %0d cycles (protect, AES-256): %s (max %0d, %0d frames)",
          SpecFirstBeatTarget, (lat_worst <= SpecFirstBeatTarget) ? "met" : "MISSED", lat_worst,
          lat_frames);
        if (lat_worst > SpecFirstBeatTarget) begin
          jice_tb_inl_util::fail(
            $sformatf(
            "PERF target first beat MISSED: %0d cycles, target %0d", lat_worst, SpecFirstBeatTarget
            ));
        end
      end
      if (sink.icv_n == 0) begin
        jice_tb_inl_util::fail("PERF target ICV: no protected frame measured");
      end else begin
        $display("PERF target ICV <= %0d cycles after the last payload beat: %s (max %0d)",
                 SpecIcvTarget, (sink.icv_max <= SpecIcvTarget) ? "met" : "MISSED", sink.icv_max);
        if (sink.icv_max > SpecIcvTarget) begin
          jice_tb_inl_util::fail(
            $sformatf("PERF target ICV MISSED: %0d cycles, target %0d", sink.icv_max, SpecIcvTarget
            ));
        end
      end
    end
    foreach (phase_names[i]) begin
      $display("CONTINUITY %s: %0d of %0d frames out checked", phase_names[i],
               phase_cont[phase_names[i]], phase_out[phase_names[i]]);
    end
    jice_tb_inl_util::info(
      $sformatf("%0d frames, %0d beats in; %0d frames out", src.n_frames, src.n_beats, sink.n_frames
      ));
    jice_tb_inl_util::info($sformatf(
                           {
                             "frame ends: longest wait %0d cycles, %0d at the bound of %0d, ",
                             "%0d taken early %s"
                           },
                           ctx.end_wait_max_seen,
                           ctx.n_end_full_wait,
                           SpecEndWaitMax,
                           ctx.n_end_kept_up,
                           "to keep up with the next validated result"
                           ));
    jice_tb_inl_util::info($sformatf(
                           "%0d items, %0d core frames; %0d start, %0d end requests",
                           core.n_items,
                           core.n_frames,
                           ctx.n_start_req,
                           ctx.n_end_req
                           ));
    jice_tb_inl_util::info(
      $sformatf("%0d protected J0 slots after a cycle without a slot, gap requested", core.n_gap_j0
      ));
  endfunction

endclass : jice_tb_inl_test
