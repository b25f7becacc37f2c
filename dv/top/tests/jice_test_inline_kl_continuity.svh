// top_inline_kl_continuity: egress continuity of every frame while key-load operations run beside
// the stream (inline port specification, "Egress", Continuity). Zonal-gateway, egress always
// ready, tvalid high from a stream's first beat to its last (checked). Contexts 3 and 4 hold one
// key, SCI (SSCI, salt), inline protect and validate, replay window 2^20; context 7 AES-192,
// NEXT_PN 1000, window 16. A stream: LeadFrames protected frames of 29 to 90 bytes on context 3
// (random length, mode, CONF_OFFSET, AAD_LEN), then ValFrames validated frames on context 4, each
// a protected output of context 3 offered once (so it validates OK), protected frames mixed in
// (30 %, 50 % while fewer than PoolLow outputs are left). Beside it KL_SET_TX_PN, KL_SET_RX_PN
// (rising values), KL_READ_PN, KL_ZERO_ONE and KL_INSTALL (AES-192) of context 7 in random order,
// each offered once the one before was answered. Streams: run A (AES-128, XPN, PNs across 2^32)
// and run B (AES-256, 32-bit PNs) twice each; validated frames of 37 bytes (the shortest that
// validates OK) from protected ones of 21 bytes, with 29-byte ones mixed in, per suite; a stream
// with KL_ZERO_ALL among the operations, taken with protected frames in flight while start-error
// frames of an empty context fill the ingress (no validated frame in the port: one predicted
// outcome per frame), the frames after it NO_KEY. Checks: every frame by the inline scoreboard
// and model; every key-load status and PN state (zero on a context without a key, programming
// model); every frame's egress: a cycle between its first and last beat without a beat is a gap,
// an error line naming the frame and the nearest key-load operation; a PERF line per stream.
class jice_test_inline_kl_continuity extends jice_test_inline_base;

  localparam int unsigned LeadFrames = 200;  // protected frames before the first validated one
  localparam int unsigned ValFrames = 800;  // validated frames per stream
  localparam int unsigned MinLen = 29;  // protected frames of the normal streams
  localparam int unsigned MaxLen = 90;
  localparam int unsigned ShortProtLen = 21;  // AAD_LEN 20 and one octet of secure data
  localparam int unsigned ShortMixLen = 29;  // protected frames mixed into the short streams
  localparam int unsigned IcvBytes = 16;
  localparam int unsigned PoolLow = 100;  // outputs left below which more frames are protected
  localparam int unsigned QueueAhead = 6;  // frames queued at the source ahead of the port
  localparam int unsigned LeadStarted = 10;  // first beats taken before the first operation
  localparam int unsigned ZeroAllAfter = 400;  // validated frames before the KL_ZERO_ALL
  localparam int unsigned QuietFillers = 3;  // start-error frames queued before KL_ZERO_ALL
  localparam int unsigned QuietCycles = 12;  // from the last first beat with crypto work
  localparam int unsigned AfterFrames = 150;  // frames after the KL_ZERO_ALL
  localparam int unsigned PnStepMax = 500;  // rise of a PN set or an install's NEXT_PN
  localparam int unsigned Window = 32'h0010_0000;  // 2^20
  localparam int unsigned KlWindow = 16;
  localparam int unsigned KlNextPn = 1000;
  localparam int unsigned Examples = 4;  // tvalid failures named per stream
  localparam int unsigned NumOps = 6;
  localparam bit [7:0] CtxProt = 8'd3;
  localparam bit [7:0] CtxVal = 8'd4;
  localparam bit [7:0] CtxEmpty = 8'd5;  // never installed: start-error frames (NO_KEY)
  localparam bit [7:0] CtxKl = 8'd7;

  // A stream's settings
  typedef struct {
    string          name;
    bit             xpn;
    jice_key_size_e ks;
    bit             short_frames;
    bit             zero_all;
  } stream_cfg_t;

  // One frame as it left the egress (tready is high in every cycle of a stream)
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int unsigned     beats;
    int unsigned     gaps;  // cycles without a beat between the first and the last beat
    longint unsigned gap_cycle;  // the first of them
    int unsigned     gap_beat;  // egress beats of the frame before it
  } egr_t;

  // A key-load operation of a stream
  typedef struct {
    jice_kl_op_e     op;
    longint unsigned take;
    longint unsigned rsp;
  } op_t;

  // Zero-all stream: quiet the ingress around the operation
  typedef enum int unsigned {
    ZS_NONE,
    ZS_DRAIN,  // protected frames only, until no validated frame is left in the port
    ZS_FILL,  // start-error frames, until the last crypto frame's first beat is QuietCycles old
    ZS_QUIET,  // the same, KL_ZERO_ALL may be offered
    ZS_AFTER  // KL_ZERO_ALL taken: frames of contexts 3 and 4 get NO_KEY
  } zs_e;

  // Egress monitor
  egr_t egr_q[$];
  egr_t egr_cur;
  bit egr_in;

  // The stream being run
  stream_cfg_t cur;
  jice_inl_frame run_q[$];
  jice_inl_frame pool[$];  // protected frames whose good output has not been validated yet
  jice_inl_frame last_crypto;  // the latest frame queued with crypto work
  op_t ops[$];
  int unsigned op_n[NumOps];
  int unsigned n_val;
  int unsigned n_prot;
  int unsigned n_fill;
  int unsigned n_after;
  bit gen_done;
  zs_e zs;
  // PN state of context 7 while it holds no key (zero, moved by the sets; programming model)
  bit [64:0] zs_tx;
  bit [64:0] zs_rx;
  jice_policy_t pol;
  int unsigned total_gap_frames;

  function new(jice_env env);
    super.new("top_inline_kl_continuity", env);
    max_cycles = 300_000;  // about 85,000 cycles at the test's seed
    // every stream runs and reports its gaps; each gap is an error line of its own
    jice_env_report::max_errors = 100000;
    egr_in = 1'b0;
    total_gap_frames = 0;
    zs_tx = '0;
    zs_rx = '0;
  endfunction

  virtual task body();
    stream_cfg_t streams[$];
    bring_up(1, 4);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    env.kl.rsp_ready_pct = 100;  // a response is taken in the cycle it is offered
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    pol = '0;
    pol.allow_inline = 1'b1;
    pol.allow_encrypt = 1'b1;
    pol.allow_decrypt = 1'b1;
    fork
      monitor();
    join_none
    for (int unsigned r = 0; r < 4; r++) begin
      streams.push_back(
        cfg_of($sformatf("run %s%0d", (r % 2 == 0) ? "A" : "B", r / 2 + 1), r % 2 == 0, 1'b0, 1'b0
        ));
    end
    streams.push_back(cfg_of("short A", 1'b1, 1'b1, 1'b0));
    streams.push_back(cfg_of("short B", 1'b0, 1'b1, 1'b0));
    streams.push_back(cfg_of("zero all B", 1'b0, 1'b0, 1'b1));
    foreach (streams[s]) run_stream(streams[s]);
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d streams, %0d frames, %0d frames with a gap",
                          name,
                          streams.size(),
                          n_frames,
                          total_gap_frames
                          ));
  endtask

  // Run A: AES-128 with XPN; run B: AES-256 with 32-bit PNs
  function stream_cfg_t cfg_of(string n, bit xpn, bit short_frames, bit zero_all);
    stream_cfg_t c;
    c.name         = n;
    c.xpn          = xpn;
    c.ks           = xpn ? KEY_128 : KEY_256;
    c.short_frames = short_frames;
    c.zero_all     = zero_all;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Egress monitor: every beat with tready high; a cycle inside a frame without a beat is a gap
  // ---------------------------------------------------------------------------------------------
  task monitor();
    forever begin
      @(env.egress_vif.snk_cb);
      if (!env.egress_vif.snk_cb.rst_n) begin
        egr_in = 1'b0;
        continue;
      end
      if (env.egress_vif.snk_cb.tvalid) begin
        if (!egr_in) begin
          egr_cur.first     = env.egress_vif.snk_cb.cycle;
          egr_cur.beats     = 0;
          egr_cur.gaps      = 0;
          egr_cur.gap_cycle = 0;
          egr_cur.gap_beat  = 0;
          egr_in            = 1'b1;
        end
        egr_cur.beats++;
        if (env.egress_vif.snk_cb.tlast) begin
          egr_cur.last = env.egress_vif.snk_cb.cycle;
          egr_q.push_back(egr_cur);
          egr_in = 1'b0;
        end
      end else if (egr_in) begin
        if (egr_cur.gaps == 0) begin
          egr_cur.gap_cycle = env.egress_vif.snk_cb.cycle;
          egr_cur.gap_beat  = egr_cur.beats;
        end
        egr_cur.gaps++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------------------------
  // Contexts 3 and 4: one key, SCI, SSCI and salt; context 7: AES-192, NEXT_PN 1000, window 16
  task install_contexts(stream_cfg_t c);
    jice_sa_t   sa;
    bit [255:0] key;
    key              = jice_env::rand_key(c.ks);
    sa               = jice_sa_default();
    sa.xpn           = c.xpn;
    sa.sci           = rand_sci();
    sa.ssci          = c.xpn ? $urandom() : '0;
    sa.salt          = c.xpn ? {$urandom(), $urandom(), $urandom()} : '0;
    sa.replay_window = Window;
    sa.policy        = pol;
    // XPN: the transmit PN crosses 2^32 within the stream
    sa.next_pn       = c.xpn ? 64'h1_0000_0000 - 64'($urandom_range(600, 200)) :
      64'($urandom_range(100000, 1));
    for (int unsigned i = 0; i < 2; i++) begin
      bit [7:0] ctx;
      ctx = (i == 0) ? CtxProt : CtxVal;
      env.inline_key_op(KL_INSTALL, ctx, c.ks, key, sa);
      sa_of[ctx]  = sa;
      ks_of[ctx]  = c.ks;
      key_of[ctx] = key;
    end
    sa               = jice_sa_default();
    sa.sci           = rand_sci();
    sa.replay_window = KlWindow;
    sa.next_pn       = KlNextPn;
    sa.policy        = pol;
    env.inline_key_op(KL_INSTALL, CtxKl, KEY_192, jice_env::rand_key(KEY_192), sa);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------------
  // A protected frame of n bytes: random mode, CONF_OFFSET and AAD_LEN (20 or 28 mostly, else
  // 20 to min(n, 64)); the SecTAG's SL fits the length
  function jice_inl_frame prot_frame(bit [7:0] ctx, int unsigned n);
    bit [1:0]    mode;
    int unsigned aad;
    int unsigned user;
    int unsigned ofs;
    int unsigned hi;
    mode = 2'($urandom_range(2));
    hi   = (n < 64) ? n : 64;
    if (n <= 28) aad = 20;
    else if ($urandom_range(4) != 0) aad = ($urandom_range(1) == 0) ? 20 : 28;
    else aad = $urandom_range(hi, 20);
    user = n - aad;
    ofs  = 0;
    if (mode == jice_ref_inline::ModeConfOfs) ofs = $urandom_range((user < 127) ? user : 127);
    return protect_frame(ctx, mode, ofs, aad, user);
  endfunction

  // The validated frame of a protected output: its bytes, the sideband's PN from its SecTAG
  function jice_inl_frame val_frame(bit [7:0] ctx, jice_inl_frame p);
    jice_inl_frame f;
    bit     [31:0] pn;
    pn        = {p.exp_egress[16], p.exp_egress[17], p.exp_egress[18], p.exp_egress[19]};
    f         = new($sformatf("%s-validate", name));
    f.sb      = make_sb(ctx, jice_ref_inline::DirValidate, p.sb.mode, p.sb.conf_offset,
                        p.sb.aad_len, pn);
    f.ingress = p.exp_egress;
    return f;
  endfunction

  function void queue(jice_inl_frame f, int flags);
    send(f, flags);
    run_q.push_back(f);
  endfunction

  // A protected frame of context 3; a good output of the right length joins the pool
  function void queue_prot(int unsigned n, bit pooled, int flags = 0);
    jice_inl_frame f;
    f = prot_frame(CtxProt, n);
    queue(f, flags);
    n_prot++;
    if (pooled && flags == 0) pool.push_back(f);
    if (flags == 0) last_crypto = f;
  endfunction

  function void queue_val(int flags = 0);
    jice_inl_frame f;
    int unsigned   k;
    k = $urandom_range(pool.size() - 1);
    f = val_frame((zs == ZS_AFTER || flags == 0) ? CtxVal : CtxEmpty, pool[k]);
    pool.delete(k);
    queue(f, flags);
    if (flags == 0) last_crypto = f;
  endfunction

  // A start-error frame of the empty context, either direction
  function void queue_filler();
    if ($urandom_range(1) == 0 && pool.size() != 0) begin
      queue_val(FlagNoKey);
    end else begin
      queue(prot_frame(CtxEmpty, $urandom_range(MaxLen, MinLen)), FlagNoKey);
    end
    n_fill++;
  endfunction

  // The next protected frame of the mixed part
  function void queue_mixed_prot();
    if (!cur.short_frames) begin
      queue_prot($urandom_range(MaxLen, MinLen), 1'b1);
    end else if ($urandom_range(2) != 0) begin
      queue_prot(ShortProtLen, 1'b1);  // the source of a shortest validated frame
    end else begin
      queue_prot(ShortMixLen, 1'b0);
    end
  endfunction

  // One frame of the stream
  function void next_frame(longint unsigned now);
    int unsigned pct;
    if (run_q.size() < LeadFrames) begin
      queue_prot(cur.short_frames ? ShortProtLen : $urandom_range(MaxLen, MinLen), 1'b1);
      return;
    end
    case (zs)
      ZS_DRAIN: begin
        queue_mixed_prot();
        if (env.inl_sb.outstanding_ctx(CtxVal) == 0) zs = ZS_FILL;
        return;
      end
      ZS_FILL, ZS_QUIET: begin
        queue_filler();
        if (zs == ZS_FILL && n_fill >= QuietFillers && last_crypto.in_beats != 0 &&
            now >= last_crypto.in_first + QuietCycles)
          zs = ZS_QUIET;
        return;
      end
      ZS_AFTER: begin
        // after KL_ZERO_ALL: both directions on the emptied contexts, NO_KEY
        if ($urandom_range(1) == 0 && pool.size() != 0) queue_val(FlagNoKey);
        else queue_prot($urandom_range(MaxLen, MinLen), 1'b0, FlagNoKey);
        if (++n_after >= AfterFrames) gen_done = 1'b1;
        return;
      end
      default: ;
    endcase
    pct = (pool.size() < PoolLow) ? 50 : 30;
    if (pool.size() == 0 || $urandom_range(99) < pct) begin
      queue_mixed_prot();
    end else begin
      queue_val();
      n_val++;
      if (cur.zero_all && n_val == ZeroAllAfter) zs = ZS_DRAIN;
      if (!cur.zero_all && n_val == ValFrames) gen_done = 1'b1;
    end
  endfunction

  // Keep QueueAhead frames queued at the source, so tvalid never falls inside the stream
  task generate_stream();
    while (!gen_done) begin
      while (env.src.pending() >= QueueAhead) @(posedge env.rst_vif.clk);
      next_frame(env.ingress_vif.src_cb.cycle);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Key-load operations of context 7
  // ---------------------------------------------------------------------------------------------
  // The PN state a PN operation answers: the model's while the context holds a key, else the
  // zero state moved by the sets
  function void exp_pn(output bit xpn, output bit [64:0] tx, output bit [64:0] rx);
    if (env.inl_model.installed[CtxKl]) begin
      xpn = env.inl_model.xpn[CtxKl];
      tx  = env.inl_model.tx_next_pn[CtxKl];
      rx  = env.inl_model.lowest_pn(CtxKl);
    end else begin
      xpn = 1'b0;
      tx  = zs_tx;
      rx  = zs_rx;
    end
  endfunction

  // max(a, v, 1): a PN set on the zero state
  static function bit [64:0] pn_max(bit [64:0] a, bit [63:0] v);
    bit [64:0] m;
    m = (65'(v) > a) ? 65'(v) : a;
    return (m == '0) ? 65'd1 : m;
  endfunction

  task kl_op(jice_kl_op_e op);
    jice_sa_t        sa;
    jice_kl_status_e st;
    jice_key_size_e  ks;
    bit      [255:0] key;
    bit      [ 63:0] v;
    bit              xpn;
    bit      [ 64:0] tx;
    bit      [ 64:0] rx;
    int unsigned     ticket;
    op_t             o;
    exp_pn(xpn, tx, rx);
    sa  = jice_sa_default();
    ks  = KEY_128;
    key = '0;
    v   = '0;
    if (op == KL_SET_TX_PN) v = 64'(tx) + 64'($urandom_range(PnStepMax, 1));
    if (op == KL_SET_RX_PN) v = 64'(rx) + 64'($urandom_range(PnStepMax, 1));
    if (op == KL_INSTALL) begin
      ks               = KEY_192;
      key              = jice_env::rand_key(ks);
      sa.sci           = rand_sci();
      sa.replay_window = KlWindow;
      sa.policy        = pol;
      v                = 64'(tx) + 64'($urandom_range(PnStepMax, 1));
    end
    sa.next_pn = v;
    env.key_op_send(op, CtxKl, ks, key, ticket, sa);
    if (op == KL_ZERO_ALL) begin
      // the frames queued from here on start after the sweep's first cycle: the model empties
      // every context now (the environment does it again at the response)
      for (int unsigned c = 0; c < SpecNumContexts; c++) env.inl_model.zeroize(8'(c));
      zs_tx = '0;
      zs_rx = '0;
      zs    = ZS_AFTER;
    end
    env.key_op_wait(op, CtxKl, ks, key, ticket, st, sa);
    if (st == KLR_OK) begin
      case (op)
        KL_SET_TX_PN: begin
          if (env.inl_model.installed[CtxKl]) env.inl_model.set_tx_pn_op(CtxKl, v);
          else zs_tx = pn_max(zs_tx, v);
        end
        KL_SET_RX_PN: begin
          if (env.inl_model.installed[CtxKl]) env.inl_model.set_rx_pn_op(CtxKl, v);
          else zs_rx = pn_max(zs_rx, v);
        end
        KL_ZERO_ONE: begin
          zs_tx = '0;
          zs_rx = '0;
        end
        default: ;
      endcase
    end
    o.op   = op;
    o.take = env.kl.take_cycle[ticket];
    o.rsp  = env.kl.rsp_cycle[ticket];
    ops.push_back(o);
    op_n[int'(op)]++;
    check_rsp(o, ticket, st);
  endtask

  // KLR_OK; a PN operation answers the state after it, every other operation zero fields
  function void check_rsp(op_t o, int unsigned ticket, jice_kl_status_e st);
    bit        xpn;
    bit [64:0] tx;
    bit [64:0] rx;
    string     what;
    what = $sformatf("%s, %s: %s", name, cur.name, op_name(o));
    if (st != KLR_OK) begin
      jice_env_report::error($sformatf("%s: status %s, expected KLR_OK", what, st.name()));
      return;
    end
    if (o.op == KL_SET_TX_PN || o.op == KL_SET_RX_PN || o.op == KL_READ_PN) begin
      exp_pn(xpn, tx, rx);
    end else begin
      xpn = 1'b0;
      tx  = '0;
      rx  = '0;
    end
    if (env.kl.rsp_xpn[ticket] != xpn || env.kl.rsp_tx_next_pn[ticket] != tx ||
        env.kl.rsp_rx_lowest_pn[ticket] != rx) begin
      jice_env_report::error($sformatf(
                             "%s: XPN %0d, TX_NEXT_PN %0d, RX_LOWEST_PN %0d, expected %0d %0d %0d",
                             what,
                             env.kl.rsp_xpn[ticket],
                             env.kl.rsp_tx_next_pn[ticket],
                             env.kl.rsp_rx_lowest_pn[ticket],
                             xpn,
                             tx,
                             rx
                             ));
    end
  endfunction

  static function string op_name(op_t o);
    return $sformatf("%s of context %0d taken at cycle %0d, answered at %0d", o.op.name(), CtxKl,
                     o.take, o.rsp);
  endfunction

  // Operations in random order from the stream's tenth first beat until its last frame is
  // queued; in the zero-all stream KL_ZERO_ALL once the ingress is quiet
  task run_ops();
    jice_kl_op_e kinds[5] = '{KL_SET_TX_PN, KL_SET_RX_PN, KL_READ_PN, KL_ZERO_ONE, KL_INSTALL};
    while (run_q.size() < LeadStarted || run_q[LeadStarted-1].in_beats == 0) begin
      @(posedge env.rst_vif.clk);
    end
    while (!gen_done) begin
      if (zs == ZS_QUIET) kl_op(KL_ZERO_ALL);
      else kl_op(kinds[$urandom_range(4)]);
    end
  endtask

  // The operation nearest to cycle c (0 inside its span from take to response)
  function string nearest(longint unsigned c);
    longint unsigned best;
    int              k;
    best = '1;
    k    = -1;
    foreach (ops[i]) begin
      longint unsigned d;
      if (c < ops[i].take) d = ops[i].take - c;
      else if (c > ops[i].rsp) d = c - ops[i].rsp;
      else d = 0;
      if (d < best) begin
        best = d;
        k    = i;
      end
    end
    if (k < 0) return "no key-load operation";
    return $sformatf(
      "%s (gap %0d cycles after its take)", op_name(ops[k]), longint'(c) - longint'(ops[k].take)
    );
  endfunction

  // ---------------------------------------------------------------------------------------------
  // A stream
  // ---------------------------------------------------------------------------------------------
  task run_stream(stream_cfg_t c);
    longint unsigned stalls0;
    cur = c;
    env.wait_frames();
    repeat (16) @(posedge env.rst_vif.clk);
    install_contexts(c);
    repeat (16) @(posedge env.rst_vif.clk);
    zs_tx = '0;
    zs_rx = '0;
    egr_q.delete();
    run_q.delete();
    pool.delete();
    ops.delete();
    foreach (op_n[i]) op_n[i] = 0;
    n_val       = 0;
    n_prot      = 0;
    n_fill      = 0;
    n_after     = 0;
    gen_done    = 1'b0;
    zs          = ZS_NONE;
    last_crypto = null;
    stalls0     = env.snk.stall_cycles;
    fork
      generate_stream();
      run_ops();
    join
    env.wait_frames();
    repeat (8) @(posedge env.rst_vif.clk);
    if (env.snk.stall_cycles != stalls0) begin
      jice_env_report::error(
        $sformatf(
        "%s, %s: %0d cycles of egress tready low", name, c.name, env.snk.stall_cycles - stalls0));
    end
    if (c.zero_all && op_n[int'(KL_ZERO_ALL)] != 1) begin
      jice_env_report::error($sformatf("%s, %s: no KL_ZERO_ALL was made", name, c.name));
    end
    check_stream(c);
  endtask

  // tvalid high through the stream, then the egress of every frame
  function void check_stream(stream_cfg_t c);
    int unsigned n_gap;
    int unsigned gap_cycles;
    int unsigned n_dir[2];
    int unsigned n_stalled;
    int unsigned n_src;
    n_gap      = 0;
    gap_cycles = 0;
    n_stalled  = 0;
    n_src      = 0;
    n_dir      = '{0, 0};
    foreach (run_q[i]) begin
      jice_inl_frame   f;
      longint unsigned offered;
      f       = run_q[i];
      offered = f.in_first - f.in_first_wait;
      if ((i != 0 && offered != run_q[i-1].in_last + 1) || !f.src_continuous()) begin
        n_src++;
        if (n_src <= Examples) begin
          jice_env_report::error($sformatf(
                                 "%s, %s: %s not offered back to back (first beat offered at %0d)",
                                 name,
                                 c.name,
                                 f.sprint(),
                                 offered
                                 ));
        end
      end
    end
    if (n_src != 0) begin
      jice_env_report::error(
        $sformatf("%s, %s: tvalid fell inside the stream before %0d frames", name, c.name, n_src));
    end
    if (egr_q.size() != run_q.size()) begin
      jice_env_report::error($sformatf(
                             "%s, %s: %0d frames left the egress, %0d were sent",
                             name,
                             c.name,
                             egr_q.size(),
                             run_q.size()
                             ));
      return;
    end
    foreach (run_q[i]) begin
      jice_inl_frame f;
      egr_t          e;
      f = run_q[i];
      e = egr_q[i];
      n_dir[f.sb.dir]++;
      if (f.in_stalls != 0) n_stalled++;
      if (e.beats != jice_inl_frame::beats_of(f.exp_egress.size())) begin
        jice_env_report::error($sformatf(
                               "%s, %s: %s left %0d egress beats, expected %0d",
                               name,
                               c.name,
                               f.sprint(),
                               e.beats,
                               jice_inl_frame::beats_of(
                                 f.exp_egress.size()
                               )
                               ));
      end
      if (e.gaps == 0) continue;
      n_gap++;
      gap_cycles += e.gaps;
      jice_env_report::error($sformatf(
                             "%s, %s: gap in the egress of frame #%0d (%0d bytes in, %s, %s%0d, %s",
                             name,
                             c.name,
                             f.id,
                             f.ingress.size(),
                             jice_env_report::pick(
                               f.sb.dir, "validate", "protect"
                             ),
                             "context ",
                             f.sb.ctx,
                             $sformatf(
                               "first ingress beat at cycle %0d, first egress beat at %0d): %s",
                               f.in_first,
                               e.first,
                               $sformatf(
                                 "%0d cycles without a beat from cycle %0d, after beat %0d of %0d",
                                 e.gaps,
                                 e.gap_cycle,
                                 e.gap_beat,
                                 e.beats
                               )
                             ),
                             $sformatf(
                               "; nearest key-load operation: %s", nearest(e.gap_cycle)
                             )
                             ));
    end
    total_gap_frames += n_gap;
    if (c.zero_all) zero_all_info(c);
    $display(
      "PERF inline_kl_continuity %s: %0d frames with a gap - INFO (%s)", c.name, n_gap,
      $sformatf(
        "%0d frames checked, %0d validated, %0d protected, %0d stalled at the ingress; %s%s",
        run_q.size(), n_dir[1], n_dir[0], n_stalled,
        $sformatf("key-load operations KL_SET_TX_PN %0d, KL_SET_RX_PN %0d, KL_READ_PN %0d, ",
                  op_n[int'(KL_SET_TX_PN)], op_n[int'(KL_SET_RX_PN)], op_n[int'(KL_READ_PN)]),
        $sformatf("KL_ZERO_ONE %0d, KL_INSTALL %0d, KL_ZERO_ALL %0d; %0d gap cycles",
                  op_n[int'(KL_ZERO_ONE)], op_n[int'(KL_INSTALL)], op_n[int'(KL_ZERO_ALL)],
                  gap_cycles)));
    if (n_gap != 0) begin
      jice_env_report::error(
        $sformatf(
        "%s, %s: %0d of %0d frames left the egress with a gap", name, c.name, n_gap, run_q.size()));
    end
  endfunction

  // INFO: the frames with crypto work in the port when KL_ZERO_ALL was taken (first beat taken
  // before, last egress beat after), and the frames that got NO_KEY
  function void zero_all_info(stream_cfg_t c);
    int unsigned n_fly;
    int unsigned n_nokey;
    op_t         z;
    n_fly   = 0;
    n_nokey = 0;
    foreach (ops[i]) if (ops[i].op == KL_ZERO_ALL) z = ops[i];
    foreach (run_q[i]) begin
      if (run_q[i].exp_flags == 0 && run_q[i].in_first <= z.take && egr_q[i].last >= z.take)
        n_fly++;
      if (run_q[i].exp_flags[jice_ref_inline::EsNoKey]) n_nokey++;
    end
    jice_env_report::info($sformatf(
                          "%s, %s: %s, %0d frames with crypto work in the port at its take, %s",
                          name,
                          c.name,
                          op_name(
                            z
                          ),
                          n_fly,
                          $sformatf(
                            "%0d frames with NO_KEY", n_nokey
                          )
                          ));
  endfunction

endclass : jice_test_inline_kl_continuity
