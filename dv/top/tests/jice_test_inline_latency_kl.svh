// top_inline_latency_kl: the first-beat latency of every protected frame of back-to-back streams
// while key-load operations run on other contexts (requirements: at most 72 cycles from the first
// ingress beat to the first egress beat with AES-256; inline port specification, "Latency and
// priority": every protected frame whose first beat the port takes; the requirements' rotation
// acceptance runs key-load operations under traffic). Zonal-gateway, AES-256 contexts with 32-bit
// PNs, the egress always ready, no look-aside job, INL_LA_SHARE 0. A stream is 300 protected
// 64-byte frames of context 3 (DA, SA, SecTAG with SCI, AAD_LEN 28, 36 bytes of data) queued at
// once: tvalid stays high from its first beat to its last (checked). Each operation starts once
// the stream runs and must be taken and answered inside it; its phase is the cycles from the
// latest first beat the port took to the cycle the port took the request.
//   (a) KL_READ_PN of context 7 (NEXT_PN 1000, window 16), of context 0 and of the highest
//       context, one stream per phase 0 to 5 (a read aimed at it, again 40 cycles later until
//       one is taken at it); one read at any phase; INL_INTEGRITY frames, a read at phase 3
//   (b) every 20 to 120 cycles (random): KL_READ_PN; KL_SET_TX_PN and KL_SET_RX_PN with rising
//       values; KL_ZERO_ONE; of context 7 or 9, and of context 0 and the highest context
//   (c) KL_INSTALL (AES-256) of context 9, and of the highest context, in INL_INTEGRITY streams
// Checks: every frame by the inline scoreboard; every key-load status and PN state against the
// inline model; first-beat latency at most 72 cycles, in (c) 73 for a frame whose J0 slot (its
// first beat + 5) or first beat falls from the install's acceptance to its response ("Known
// issues"), at most one such frame per install (the install's one lent AES slot holds one J0
// slot). Per case one PERF line
// (INFO: worst, frames at each latency above 70) and, with frames over the bound, one error line.
class jice_test_inline_latency_kl extends jice_test_inline_base;

  localparam int unsigned BoundCycles = 72;
  localparam int unsigned InstallBoundCycles = 73;  // (c): J0 slot taken during the install
  // Cycles from a protected first beat taken to its J0 slot at the crypto core ("Latency and
  // priority", budget): a frame whose J0 slot comes at or after the install's acceptance can
  // meet its lent AES slot
  localparam int unsigned J0SlotCycles = 5;
  // (c): frames above BoundCycles per install, one: its lent AES slot holds one J0 slot
  localparam int unsigned InstallLateFrames = 1;
  localparam int unsigned StreamFrames = 300;
  localparam int unsigned AadBytes = 28;  // DA, SA, SecTAG with the SCI
  localparam int unsigned UserBytes = 36;
  localparam int unsigned LeadFrames = 20;  // first beats taken before the first operation
  localparam int unsigned TailFrames = 30;  // no operation starts in the last frames
  localparam int unsigned Phases = 6;  // phases 0 to 5 of case (a)
  localparam int unsigned PhaseSpacing = 40;  // cycles between two reads of case (a)
  localparam int unsigned GapMin = 20;  // cycles between two operations of case (b)
  localparam int unsigned GapMax = 120;
  localparam int unsigned PnStepMax = 500;  // rise of a PN set of case (b)
  localparam int unsigned HistAbove = 70;  // latencies counted one by one above this
  localparam int unsigned NearBefore = 12;  // frames near an operation: first beat from take -
  localparam int unsigned NearAfter = 36;  // NearBefore to take + NearAfter
  localparam int unsigned Examples = 4;  // frames over the bound named in an error line
  localparam bit [7:0] CtxStream = 8'd3;
  localparam bit [7:0] CtxRead = 8'd7;
  localparam bit [7:0] CtxSpare = 8'd9;
  localparam bit [7:0] CtxLow = 8'd0;
  localparam bit [7:0] CtxHigh = 8'(SpecNumContexts - 1);

  typedef enum int unsigned {
    CASE_A,
    CASE_B,
    CASE_C
  } case_e;
  localparam int unsigned Cases = 3;

  // A key-load operation made during a stream
  typedef struct {
    jice_kl_op_e     op;
    bit [7:0]        ctx;
    longint unsigned offer;  // first cycle the request was offered
    longint unsigned take;  // cycle the port took the request
    longint unsigned rsp;  // cycle the response was taken (response ready always high)
    int              phase;  // cycles from the latest first beat taken at or before take
    int              offer_phase;  // the same for the offer
    string           stream;
  } op_t;

  // A protected frame over its bound
  typedef struct {
    int unsigned     id;
    longint unsigned first;  // cycle the port took its first beat
    longint unsigned latency;
    int unsigned     bound;
    op_t             near;  // the operation taken nearest to its first beat
    string           stream;
  } over_t;

  // Result of one stream
  typedef struct {
    string           name;
    bit [7:0]        ctx;  // of its first operation
    int              phase;  // of its first operation
    int unsigned     frames;
    int unsigned     over;  // frames over their bound
    longint unsigned worst;
  } stream_res_t;

  // Per case
  int unsigned n_prot[Cases];  // protected frames measured
  longint unsigned worst[Cases];
  int unsigned hist[Cases][longint unsigned];  // frames per latency above HistAbove
  over_t over[Cases][$];
  int unsigned n_ops[Cases];
  int unsigned n_window[Cases];  // (c): frames whose J0 slot or first beat fell in an install
  stream_res_t results[$];  // of every stream, in order

  // The stream being run
  jice_inl_frame stream_q[$];
  string stream_name;
  op_t stream_ops[$];
  int unsigned seen;  // frames of the stream whose first beat the port has taken
  longint unsigned stalls0;  // egress stall cycles of the sink at the stream's start

  function new(jice_env env);
    super.new("top_inline_latency_kl", env);
    max_cycles = 2_000_000;
    foreach (n_prot[c]) begin
      n_prot[c]   = 0;
      worst[c]    = 0;
      n_ops[c]    = 0;
      n_window[c] = 0;
    end
  endfunction

  virtual task body();
    jice_policy_t pol;
    bring_up(1, 4);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    env.kl.rsp_ready_pct = 100;  // a response is taken in the cycle it is offered
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    // the stream's context: inline protect only
    pol = '0;
    pol.allow_encrypt = 1'b1;
    pol.allow_inline = 1'b1;
    setup_sa(CtxStream, KEY_256, 32'd0, 32'd1, pol);
    setup_sa(CtxRead, KEY_256, 32'd16, 32'd1000);
    setup_sa(CtxSpare, KEY_256);
    setup_sa(CtxLow, KEY_256, 32'd4, 32'd500);
    setup_sa(CtxHigh, KEY_256, 32'd100, 32'd70000);
    idle_reads("the PN state as installed, the port idle");
    repeat (200) @(posedge env.rst_vif.clk);
    case_a();
    case_b();
    case_c();
    finish_inline(name);
    report_case(CASE_A, "a", "case (a), KL_READ_PN at each phase");
    report_case(CASE_B, "b", "case (b), KL_READ_PN, KL_SET_TX_PN, KL_SET_RX_PN, KL_ZERO_ONE");
    report_case(CASE_C, "c", "case (c), KL_INSTALL");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------------------------
  // Queue a stream of StreamFrames protected frames of the stream's context on an empty port
  task stream_begin(string what, bit [1:0] mode);
    env.wait_frames();
    repeat (16) @(posedge env.rst_vif.clk);
    stream_q.delete();
    stream_ops.delete();
    seen        = 0;
    stream_name = what;
    env.inl_sb.perf.delete();
    env.inl_sb.keep_perf = 1'b1;
    stalls0 = env.snk.stall_cycles;
    for (int unsigned i = 0; i < StreamFrames; i++) begin
      jice_inl_frame f;
      f = protect_frame(CtxStream, mode, 0, AadBytes, UserBytes);
      send(f, 0);
      stream_q.push_back(f);
    end
  endtask

  // Frames of the stream whose first beat the port has taken (the source stamps them in order)
  function int unsigned started();
    while (seen < stream_q.size() && stream_q[seen].in_beats != 0) seen++;
    return seen;
  endfunction

  task wait_started(int unsigned n);
    while (started() < n) @(env.kl_vif.cb);
  endtask

  // An operation may still start: the stream's last frames are not reached
  function bit stream_open();
    return started() < StreamFrames - TailFrames;
  endfunction

  // Cycles from the latest first beat taken at or before cycle c to c (-1 before the first)
  function int phase_of(longint unsigned c);
    for (int i = int'(started()) - 1; i >= 0; i--) begin
      if (stream_q[i].in_first <= c) return int'(c - stream_q[i].in_first);
    end
    return -1;
  endfunction

  // The bound of a frame whose first beat was taken at cycle c
  function int unsigned bound_of(case_e cs, longint unsigned c);
    if (cs == CASE_C) begin
      foreach (stream_ops[i]) begin
        if (stream_ops[i].op == KL_INSTALL && c + J0SlotCycles >= stream_ops[i].take &&
            c <= stream_ops[i].rsp)
          return InstallBoundCycles;
      end
    end
    return BoundCycles;
  endfunction

  // The operation of the stream taken nearest to cycle c
  function op_t nearest_op(longint unsigned c);
    op_t             o;
    longint unsigned best;
    o.op          = KL_READ_PN;
    o.ctx         = '0;
    o.offer       = 0;
    o.take        = 0;
    o.rsp         = 0;
    o.phase       = -1;
    o.offer_phase = -1;
    o.stream      = "";
    best     = '1;
    foreach (stream_ops[i]) begin
      longint unsigned d;
      d = (stream_ops[i].take > c) ? stream_ops[i].take - c : c - stream_ops[i].take;
      if (d < best) begin
        best = d;
        o    = stream_ops[i];
      end
    end
    return o;
  endfunction

  static function string op_name(op_t o);
    string offered;
    offered = (o.offer == o.take) ? "" :
      $sformatf(", offered at %0d, phase %0d", o.offer, o.offer_phase);
    return $sformatf(
      "%s of context %0d taken at cycle %0d (phase %0d%s, answered at %0d)",
      o.op.name(),
      o.ctx,
      o.take,
      o.phase,
      offered,
      o.rsp
    );
  endfunction

  // Wait until the stream has left and check it: the egress ready throughout, every frame
  // measured and offered back to back, each operation inside the stream, every protected frame
  // within its bound
  task stream_end(case_e cs);
    stream_res_t     r;
    longint unsigned first0;
    longint unsigned first_last;
    int              first_over;  // index of the stream's first frame over its bound, or -1
    int unsigned     n_back;  // frames after it within their bound again
    env.wait_frames();
    env.inl_sb.keep_perf = 1'b0;
    if (env.snk.stall_cycles != stalls0) begin
      jice_env_report::error(
        $sformatf("%s: %0d cycles of egress tready low", stream_name, env.snk.stall_cycles - stalls0
        ));
    end
    if (env.inl_sb.perf.size() != stream_q.size()) begin
      jice_env_report::error(
        $sformatf(
        "%s: %0d of %0d frames measured", stream_name, env.inl_sb.perf.size(), stream_q.size()));
      return;
    end
    if (stream_ops.size() == 0) begin
      jice_env_report::error($sformatf("%s: no key-load operation during the stream", stream_name));
    end
    first0     = stream_q[0].in_first;
    first_last = stream_q[$].in_first;
    // every operation under traffic: taken after the first frame's first beat, answered before
    // the last frame's
    foreach (stream_ops[i]) begin
      if (stream_ops[i].take <= first0 || stream_ops[i].rsp >= first_last) begin
        jice_env_report::error($sformatf(
                               "%s: %s, outside the stream (first beats at %0d to %0d)",
                               stream_name,
                               op_name(
                                 stream_ops[i]
                               ),
                               first0,
                               first_last
                               ));
      end
    end
    n_ops[cs] += stream_ops.size();
    r.name     = stream_name;
    r.ctx      = (stream_ops.size() != 0) ? stream_ops[0].ctx : '0;
    r.phase    = (stream_ops.size() != 0) ? stream_ops[0].phase : -1;
    r.frames   = stream_q.size();
    r.worst    = 0;
    r.over     = 0;
    first_over = -1;
    foreach (stream_q[i]) begin
      jice_inl_frame   f;
      longint unsigned lat;
      longint unsigned offered;
      int unsigned     bound;
      f = stream_q[i];
      if (env.inl_sb.perf[i].id != f.id) begin
        jice_env_report::error($sformatf(
                               "%s: measurement %0d is of frame #%0d, expected %s",
                               stream_name,
                               i,
                               env.inl_sb.perf[i].id,
                               f.sprint()
                               ));
        return;
      end
      // back to back: the first beat offered in the cycle after the last beat of the frame
      // before, no idle cycle of the source inside a frame
      offered = f.in_first - f.in_first_wait;
      if ((i != 0 && offered != stream_q[i-1].in_last + 1) || f.src_gaps != 0) begin
        jice_env_report::error($sformatf(
                               "%s: %s not offered back to back (first beat offered at %0d)",
                               stream_name,
                               f.sprint(),
                               offered
                               ));
      end
      if (env.inl_sb.perf[i].out_beats == 0) begin
        jice_env_report::error($sformatf("%s: %s left no egress beat", stream_name, f.sprint()));
        continue;
      end
      lat   = env.inl_sb.perf[i].first_latency;
      bound = bound_of(cs, f.in_first);
      n_prot[cs]++;
      if (bound != BoundCycles) n_window[cs]++;
      if (lat > HistAbove) begin
        if (hist[cs].exists(lat)) hist[cs][lat]++;
        else hist[cs][lat] = 1;
      end
      if (lat > worst[cs]) worst[cs] = lat;
      if (lat > r.worst) r.worst = lat;
      if (lat > bound) begin
        over_t ov;
        ov.id      = f.id;
        ov.first   = f.in_first;
        ov.latency = lat;
        ov.bound   = bound;
        ov.near    = nearest_op(f.in_first);
        ov.stream  = stream_name;
        over[cs].push_back(ov);
        if (first_over < 0) first_over = i;
        r.over++;
        jice_env_report::debug($sformatf(
                               "%s: %s first beat at %0d, latency %0d, nearest %s",
                               stream_name,
                               f.sprint(),
                               f.in_first,
                               lat,
                               op_name(
                                 ov.near
                               )
                               ));
      end
    end
    // (c): at most InstallLateFrames frames above BoundCycles per install
    if (cs == CASE_C) begin
      int unsigned n_late;
      int unsigned n_inst;
      n_late = 0;
      n_inst = 0;
      foreach (stream_ops[k]) if (stream_ops[k].op == KL_INSTALL) n_inst++;
      foreach (stream_q[i]) begin
        if (env.inl_sb.perf[i].first_latency > BoundCycles) n_late++;
      end
      if (n_late > InstallLateFrames * n_inst) begin
        jice_env_report::error($sformatf(
                               "%s: %0d frames above %0d cycles for %0d installs (%0d each)",
                               stream_name,
                               n_late,
                               BoundCycles,
                               n_inst,
                               InstallLateFrames
                               ));
      end
    end
    // frames after the first one over the bound that are within theirs again
    n_back = 0;
    if (first_over >= 0) begin
      for (int i = first_over + 1; i < int'(stream_q.size()); i++) begin
        if (env.inl_sb.perf[i].first_latency <= bound_of(cs, stream_q[i].in_first)) n_back++;
      end
    end
    results.push_back(r);
    // per operation (in case (b) only the one nearest to the stream's first frame over its
    // bound): the frames whose first beat was taken near it
    foreach (stream_ops[k]) begin
      longint unsigned n_worst;
      int unsigned     n_over;
      int unsigned     n_near;
      if (cs == CASE_B && (first_over < 0 || nearest_op(
          stream_q[first_over].in_first
        ).take != stream_ops[k].take))
        continue;
      n_worst = 0;
      n_over  = 0;
      n_near  = 0;
      foreach (stream_q[i]) begin
        longint unsigned c;
        longint unsigned lat;
        c   = stream_q[i].in_first;
        lat = env.inl_sb.perf[i].first_latency;
        if (c + NearBefore < stream_ops[k].take || c > stream_ops[k].take + NearAfter) continue;
        n_near++;
        if (lat > n_worst) n_worst = lat;
        if (lat > bound_of(cs, c)) n_over++;
      end
      jice_env_report::info($sformatf(
                            "%s: %s: %0d frames with a first beat from %0d cycles before to %0d %s",
                            stream_name,
                            op_name(
                              stream_ops[k]
                            ),
                            n_near,
                            NearBefore,
                            NearAfter,
                            $sformatf(
                              "after it, worst latency %0d, %0d over the bound", n_worst, n_over
                            )
                            ));
    end
    jice_env_report::info($sformatf(
                          "%s: %0d frames, %0d key-load operations, %0.3f cycles per frame, %s%s",
                          stream_name,
                          stream_q.size(),
                          stream_ops.size(),
                          real'(first_last - first0) / real'(stream_q.size() - 1),
                          $sformatf(
                            "worst first-beat latency %0d, %0d frames over the bound",
                            r.worst,
                            r.over
                          ),
                          (first_over < 0) ? "" : $sformatf(
                            "; first over: #%0d (first beat at %0d, latency %0d, nearest %s), %s",
                            stream_q[first_over].id,
                            stream_q[first_over].in_first,
                            env.inl_sb.perf[first_over].first_latency,
                            op_name(
                              nearest_op(stream_q[first_over].in_first)
                            ),
                            $sformatf(
                              "%0d of the %0d frames after it within the bound",
                              n_back,
                              stream_q.size() - 1 - first_over
                            )
                          )
                          ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Key-load operations
  // ---------------------------------------------------------------------------------------------
  // One operation on ctx (value: the NEXT_PN of a set or an install); waits for the response,
  // checks its status and PN state against the inline model and records it for the stream
  task kl_op(jice_kl_op_e op, bit [7:0] ctx, bit [63:0] value, output op_t o);
    jice_sa_t        sa;
    jice_kl_status_e st;
    jice_key_size_e  ks;
    bit      [255:0] key;
    int unsigned     ticket;
    sa         = jice_sa_default();
    sa.next_pn = value;
    ks         = KEY_128;
    key        = '0;
    if (op == KL_INSTALL) begin
      ks               = KEY_256;
      key              = jice_env::rand_key(ks);
      sa.sci           = rand_sci();
      sa.replay_window = 32'($urandom_range(64));
    end
    env.key_op_send(op, ctx, ks, key, ticket, sa);
    env.key_op_wait(op, ctx, ks, key, ticket, st, sa);
    // the PN sets change the model's state here (the environment follows installs and zeroizes)
    if (st == KLR_OK && op == KL_SET_TX_PN) env.inl_model.set_tx_pn_op(ctx, value);
    if (st == KLR_OK && op == KL_SET_RX_PN) env.inl_model.set_rx_pn_op(ctx, value);
    o.op          = op;
    o.ctx         = ctx;
    o.offer       = env.kl.offer_cycle[ticket];
    o.take        = env.kl.take_cycle[ticket];
    o.rsp         = env.kl.rsp_cycle[ticket];
    o.phase       = phase_of(o.take);
    o.offer_phase = phase_of(o.offer);
    o.stream      = stream_name;
    check_rsp(o, ticket, st);
    stream_ops.push_back(o);
  endtask

  // The response of an operation (programming model, "Key-load port"): KLR_OK; for the PN
  // operations the state after it (the context's suite, transmit next PN and lowest acceptable
  // PN), zero fields for every other operation
  function void check_rsp(op_t o, int unsigned ticket, jice_kl_status_e st);
    bit        exp_xpn;
    bit [64:0] exp_tx;
    bit [64:0] exp_rx;
    string     what;
    what = $sformatf("%s: %s", o.stream, op_name(o));
    if (st != KLR_OK) begin
      jice_env_report::error($sformatf("%s: status %s, expected KLR_OK", what, st.name()));
      return;
    end
    if (o.op == KL_SET_TX_PN || o.op == KL_SET_RX_PN || o.op == KL_READ_PN) begin
      exp_xpn = env.inl_model.xpn[o.ctx];
      exp_tx  = env.inl_model.tx_next_pn[o.ctx];
      exp_rx  = env.inl_model.lowest_pn(o.ctx);
    end else begin
      exp_xpn = 1'b0;
      exp_tx  = '0;
      exp_rx  = '0;
    end
    if (env.kl.rsp_xpn[ticket] != exp_xpn || env.kl.rsp_tx_next_pn[ticket] != exp_tx ||
        env.kl.rsp_rx_lowest_pn[ticket] != exp_rx) begin
      jice_env_report::error($sformatf(
                             "%s: XPN %0d, TX_NEXT_PN %0d, RX_LOWEST_PN %0d, expected %0d %0d %0d",
                             what,
                             env.kl.rsp_xpn[ticket],
                             env.kl.rsp_tx_next_pn[ticket],
                             env.kl.rsp_rx_lowest_pn[ticket],
                             exp_xpn,
                             exp_tx,
                             exp_rx
                             ));
    end
  endfunction

  // Reads of the contexts with PN state, no frame in the port
  task idle_reads(string what);
    op_t o;
    env.wait_frames();
    stream_q.delete();
    seen        = 0;
    stream_name = what;
    kl_op(KL_READ_PN, CtxRead, '0, o);
    kl_op(KL_READ_PN, CtxLow, '0, o);
    kl_op(KL_READ_PN, CtxHigh, '0, o);
    stream_ops.delete();
  endtask

  // A read of ctx taken p cycles after a first beat: from the latest first beat and the stream's
  // period (the last two first beats), the request is offered so that a port ready for it takes
  // it then; the phases it was offered and taken at are recorded, whatever they are
  task read_at_phase(bit [7:0] ctx, int unsigned p, output op_t o);
    int unsigned     k;
    longint unsigned period;
    longint unsigned now;
    longint unsigned target;
    k = started();
    wait_started(k + 1);
    k      = started();
    period = (k >= 2) ? stream_q[k-1].in_first - stream_q[k-2].in_first : 6;
    if (period == 0) period = 1;
    now    = env.kl_vif.cb.cycle;
    target = stream_q[k-1].in_first + p;
    // the driver drives the request after the next edge and the port can take it at the edge
    // after that: offered and taken 2 cycles after the call at the earliest
    while (target < now + 2) target += period;
    repeat (target - now - 2) @(env.kl_vif.cb);
    kl_op(KL_READ_PN, ctx, '0, o);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------
  // (a) one stream with a read of ctx aimed at phase p: a read taken at another phase is
  // measured too, and another is aimed PhaseSpacing cycles later, until one is taken at p. A
  // port that never takes a request at p (it may hold a request offered, the programming model
  // promises no cycle) leaves the phase offered but not taken: an INFO line; a phase never even
  // offered fails.
  task phase_stream(string what, bit [1:0] mode, bit [7:0] ctx, int unsigned p);
    bit taken;
    bit offered;
    taken   = 1'b0;
    offered = 1'b0;
    stream_begin(what, mode);
    wait_started(LeadFrames + $urandom_range(10));
    while (stream_open() && !taken) begin
      op_t o;
      read_at_phase(ctx, p, o);
      taken = (o.phase == int'(p));
      if (o.offer_phase == int'(p)) offered = 1'b1;
      if (!taken) while (env.kl_vif.cb.cycle < o.take + PhaseSpacing) @(env.kl_vif.cb);
    end
    stream_end(CASE_A);
    if (!taken && offered) begin
      jice_env_report::info($sformatf("%s: a read offered at phase %0d, none taken at it", what, p
                            ));
    end else if (!taken) begin
      jice_env_report::error($sformatf("%s: no read offered or taken at phase %0d", what, p));
    end
  endtask

  // (a) reads at each phase, one stream per read
  task case_a();
    op_t      o;
    bit [7:0] ctxs[3] = '{CtxRead, CtxLow, CtxHigh};
    string    by_phase[Phases];  // the results of each phase's streams
    stream_begin("case (a), one KL_READ_PN of context 7", jice_ref_inline::ModeConf);
    wait_started(LeadFrames + $urandom_range(40));
    kl_op(KL_READ_PN, CtxRead, '0, o);
    stream_end(CASE_A);
    foreach (ctxs[i]) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        phase_stream($sformatf("case (a), KL_READ_PN of context %0d at phase %0d", ctxs[i], p),
                     jice_ref_inline::ModeConf, ctxs[i], p);
        by_phase[p] = {
          by_phase[p],
          (i == 0) ? "" : "; ",
          $sformatf(
            "context %0d: %0d frames over the bound, worst %0d",
            ctxs[i],
            results[$].over,
            results[$].worst
          )
        };
      end
    end
    foreach (by_phase[p])
      jice_env_report::info($sformatf("case (a), phase %0d: %s", p, by_phase[p]));
    phase_stream("case (a), INL_INTEGRITY frames, KL_READ_PN of context 7 at phase 3",
                 jice_ref_inline::ModeIntegrity, CtxRead, 3);
  endtask

  // The NEXT_PN of a set: a rise above the context's present value, within 32-bit PNs and
  // below the PN threshold (the set must not be refused and raises no event)
  function bit [63:0] rising_pn(jice_kl_op_e op, bit [7:0] ctx);
    bit [64:0] cur;
    cur = (op == KL_SET_TX_PN) ? env.inl_model.tx_next_pn[ctx] : env.inl_model.lowest_pn(ctx);
    return 64'(cur) + 64'($urandom_range(PnStepMax, 1));
  endfunction

  // (b) one stream: the operations in turn (each on one of ctxs at random), one every GapMin
  // to GapMax cycles from the cycle the port took the one before
  task ops_stream(string what, jice_kl_op_e ops[$], bit [7:0] ctxs[$]);
    int unsigned     i;
    longint unsigned last;
    stream_begin(what, jice_ref_inline::ModeConf);
    wait_started(LeadFrames);
    i    = 0;
    last = env.kl_vif.cb.cycle;
    while (stream_open()) begin
      jice_kl_op_e     op;
      bit        [7:0] ctx;
      bit       [63:0] v;
      op_t             o;
      longint unsigned gap;
      gap = $urandom_range(GapMax, GapMin);
      while (env.kl_vif.cb.cycle < last + gap) @(env.kl_vif.cb);
      if (!stream_open()) break;
      op = ops[i%ops.size()];
      ctx = ctxs[$urandom_range(ctxs.size() - 1)];
      v = (op == KL_SET_TX_PN || op == KL_SET_RX_PN) ? rising_pn(op, ctx) : '0;
      kl_op(op, ctx, v, o);
      last = o.take;
      i++;
    end
    stream_end(CASE_B);
  endtask

  // (b) reads, sets and zeroizes every 20 to 120 cycles
  task case_b();
    ops_stream("case (b), KL_READ_PN of context 7", '{KL_READ_PN}, '{CtxRead});
    ops_stream("case (b), KL_READ_PN of context 0 and the highest context", '{KL_READ_PN},
               '{CtxLow, CtxHigh});
    ops_stream("case (b), KL_SET_TX_PN and KL_SET_RX_PN of context 7",
               '{KL_SET_TX_PN, KL_SET_RX_PN}, '{CtxRead});
    ops_stream("case (b), KL_SET_TX_PN and KL_SET_RX_PN of context 0 and the highest context",
               '{KL_SET_TX_PN, KL_SET_RX_PN}, '{CtxLow, CtxHigh});
    idle_reads("case (b), the PN state the sets left, the port idle");
    ops_stream("case (b), KL_ZERO_ONE of context 9", '{KL_ZERO_ONE}, '{CtxSpare});
    ops_stream("case (b), KL_ZERO_ONE of context 0 and the highest context", '{KL_ZERO_ONE},
               '{CtxLow, CtxHigh});
  endtask

  // (c) one install in an INL_INTEGRITY stream, on ctx (no frame of it in the port)
  task install_stream(string what, bit [7:0] ctx);
    op_t o;
    stream_begin(what, jice_ref_inline::ModeIntegrity);
    wait_started(LeadFrames + $urandom_range(20));
    kl_op(KL_INSTALL, ctx, 64'($urandom_range(1000, 1)), o);
    stream_end(CASE_C);
  endtask

  task case_c();
    install_stream("case (c), KL_INSTALL of context 9, INL_INTEGRITY frames", CtxSpare);
    install_stream(
      $sformatf("case (c), KL_INSTALL of context %0d (the highest), INL_INTEGRITY frames", CtxHigh),
      CtxHigh);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------------------------
  // Frames at each latency above HistAbove, as "71: n, 72: n"
  function string hist_line(case_e cs);
    string s;
    s = "";
    for (longint unsigned l = HistAbove + 1; l <= worst[cs]; l++) begin
      if (s != "") s = {s, ", "};
      s = {s, $sformatf("%0d: %0d", l, hist[cs].exists(l) ? hist[cs][l] : 0)};
    end
    return (s == "") ? "none" : s;
  endfunction

  static function string over_name(over_t ov);
    return $sformatf(
      "frame #%0d of %s: first beat at %0d, latency %0d (bound %0d), nearest %s",
      ov.id,
      ov.stream,
      ov.first,
      ov.latency,
      ov.bound,
      op_name(
        ov.near
      )
    );
  endfunction

  function void report_case(case_e cs, string tag, string what);
    string       ex;
    int unsigned n_ex;
    int unsigned w_ex;
    $display("PERF inline_latency_kl_%s %0d - INFO (%s: worst first-beat latency of %0d %s, %s)",
             tag, worst[cs], what, n_prot[cs], "protected frames",
             $sformatf(
               "%0d key-load operations, %0d frames over the bound; frames above %0d cycles: %s",
               n_ops[cs], over[cs].size(), HistAbove, hist_line(cs)));
    if (cs == CASE_C) begin
      jice_env_report::info($sformatf(
                            "%s: %0d frames with a J0 slot during an install (bound %0d)",
                            what,
                            n_window[cs],
                            InstallBoundCycles
                            ));
    end
    if (n_prot[cs] == 0) begin
      jice_env_report::error($sformatf("%s %s: no protected frame measured", name, what));
    end
    if (over[cs].size() == 0) return;
    // the first frame over the bound of each of the first streams that have one
    ex = "";
    n_ex = 0;
    w_ex = 0;
    for (int unsigned i = 0; i < over[cs].size(); i++) begin
      if (over[cs][i].latency > over[cs][w_ex].latency) w_ex = i;
      if (n_ex == Examples || (i != 0 && over[cs][i].stream == over[cs][i-1].stream)) continue;
      n_ex++;
      ex = {ex, "; ", over_name(over[cs][i])};
    end
    ex = {ex, "; the first at the worst latency: ", over_name(over[cs][w_ex])};
    jice_env_report::error($sformatf(
                           "%s %s: %0d of %0d protected frames over the bound, worst %0d%s",
                           name,
                           what,
                           over[cs].size(),
                           n_prot[cs],
                           worst[cs],
                           ex
                           ));
  endfunction

endclass : jice_test_inline_latency_kl
