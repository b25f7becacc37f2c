// Inline-port stand-in of the context store test, written from doc/inline.rst ("GCM mapping",
// "Transmit PN", "Receive replay state", "Errors", "Interfaces") and doc/ctx.rst: frame starts
// {ctx, dir, pn}, frame results of the frames with crypto work (inl_res_done, in order, after a
// random delay) and, for validated frames, the frame end {ctx, pn, ok} after the result, with
// the 64-bit PN of the start response (the port's contract).
// Each start response must equal the one the specification gives for one of the versions the
// model allows for the start's cycle: start errors NO_KEY alone, else POLICY_FAIL and (protect)
// PN_EXHAUST (past the suite's last PN) as they apply; a frame without a start error (crypto
// work) gets the key record, its PN (protect: the version's transmit next PN, which then counts
// up by one; validate: the SecTAG's 32 bits, with the upper half recovered from the lowest
// acceptable PN for XPN) and IV = base XOR (0^32 || PN); a frame with a start error gets no
// key, a zero PN and IV and consumes no PN; an uncorrectable key word or PN word gives CTX_ERR
// alone with no key and no H. A frame end is checked against the receive state of the version
// its frame used, also when the context was installed or zeroized since the frame started
// (doc/inline.rst, "Receive replay state"): PN >= the lowest acceptable PN L (PN 0 never
// passes); with ok and a pass, L = max(L, PN + 1 - window); an end of a frame across a zeroize
// all, or one that reads an uncorrectable PN word, fails and updates nothing. A protect with
// crypto work whose PN reaches the threshold of its suite expects the threshold event of its
// version (once per version, doc/ctx.rst "PN threshold events").
// Start hold (doc/ctx.rst, "Inline frame start and frame end"): a start request is refused only
// in a cycle announced by the start hold in the cycle before, in the cycle after a start was
// taken, or while the start response has not been taken (the stand-in keeps fewer frames open
// than the store's frame FIFOs hold). The cycles in which a start or an end was taken are kept
// for the key-load agent (the R slot of a key-load operation follows a cycle with an empty C).
// Frame-end bound (doc/ctx.rst, "Inline frame start and frame end"): every frame end request is
// taken at most InlEndWaitMax cycles after it is first offered, and answered (end response
// valid) exactly EndRspCycles cycles after it was taken. The store takes no frame end while its
// end response is not taken, so the cycles in which the stand-in holds that response (valid,
// not ready) while the next end is offered are the port's own and do not count; every other
// cycle from the first offer does, those of the end before included. The waits are counted
// (0 to InlEndWaitMax and over), and so are the first offers by cycles since the last frame
// start taken and those made while the end before was in flight.
class jice_tb_ctx_inl;

  typedef struct {
    int unsigned ctx;
    bit          dir;  // 0 protect, 1 validate
    bit [31:0]   pn;   // validate: the SecTAG's PN of the request
    bit          ok;   // validate: the frame end's ok
    longint      t;
    bit [63:0]   rec[int unsigned];  // recovered PN by version, as the state was when taken
  } start_t;

  typedef struct {
    int unsigned        ctx;
    bit                 dir;
    jice_tb_ctx_version ver;
    bit [63:0]          pn;  // the start response's PN
    bit                 ok;
    longint             t_start;
    longint             due;  // frame result
  } frame_t;

  typedef struct {
    int unsigned        ctx;
    jice_tb_ctx_version ver;
    bit [63:0]          pn;
    bit                 ok;
    longint             t_start;
    longint             t;
    bit                 pass;  // replay_ok decided when the end was taken
    int unsigned        st;    // staleness when taken
    longint             t_offer;   // first cycle the request was offered
    int unsigned        held;      // cycles offered while the stand-in held an end response
    bit                 rsp_seen;  // its response was valid (or found missing)
  } end_t;

  typedef struct {
    int unsigned ctx;
    longint      t_start;
    longint      t_end;  // frame end request taken
  } end_hist_t;

  typedef struct {
    bit [31:0] pn;
    bit        ok;
  } end_choice_t;

  typedef struct {
    int unsigned ctx;
    int unsigned idx;
    longint      t_start;
    longint      done;
  } done_t;

  localparam int unsigned HistoryMax = 4096;

  virtual jice_tb_ctx_if vif;
  jice_tb_ctx_model model;
  start_t start_pend[$];
  start_t start_taken[$];
  frame_t frames[$];
  end_t end_pend[$];
  end_t end_taken[$];
  done_t history[$];
  end_hist_t end_history[$];
  start_t start_script[$];  // directed starts, sent back to back
  end_choice_t end_script[$];  // directed frame-end PNs, in frame order
  // Traffic
  bit enable = 1'b0;
  int unsigned start_pct = 30;
  int unsigned validate_pct = 50;
  int unsigned ready_pct = 80;
  int end_ready_pct = -1;  // end responses taken at this rate; below 0: ready_pct
  int unsigned done_min = 0;  // frame result delay, done_min..done_max cycles
  int unsigned done_max = 80;
  int unsigned ok_pct = 85;
  int unsigned max_open = 24;
  int unsigned hot[$];
  // Statistics
  longint unsigned n_start = 0;
  longint unsigned n_protect = 0;
  longint unsigned n_validate = 0;
  longint unsigned n_no_key = 0;
  longint unsigned n_policy = 0;
  longint unsigned n_exhaust = 0;
  longint unsigned n_end = 0;
  longint unsigned n_pass = 0;
  longint unsigned n_fail = 0;
  longint unsigned n_update = 0;
  longint unsigned n_stale = 0;
  longint unsigned n_undecided = 0;
  longint unsigned n_stale_pass = 0;  // ends after a newer install that passed (old state)
  longint unsigned n_zero_all_fail = 0;
  longint unsigned n_ctx_err = 0;
  longint unsigned n_ecc_end = 0;
  bit took_q[longint];  // cycles in which a frame start or a frame end was taken
  bit start_took_q;  // a start was taken in the last cycle
  bit hold_q;  // the start hold of the last cycle
  longint unsigned n_hold = 0;  // cycles of start hold
  longint unsigned n_refused = 0;  // start requests refused
  // Frame-end bound: the cycle after the response of the last end taken (end before in flight
  // until then); frame ends by their wait (0..InlEndWaitMax, last bin over it); first offers by
  // cycles since the last frame start taken (0..2, last bin 3 or more), and those made while
  // the end before was in flight
  longint end_free = 0;
  longint last_start_t = -1000;
  // The inline port offers a frame end no earlier than 2 cycles after the one before was taken
  // (its request register is reloaded from the next result in the cycle after the take), the
  // contract the store's bound assumes (doc/ctx.rst, "Inline frame start and frame end")
  longint last_end_take_t = -1000;
  longint last_end_t = -1000;
  longint unsigned end_wait_hist[InlEndWaitMax+2];
  longint unsigned end_phase_hist[4];
  longint unsigned n_end_behind = 0;
  longint end_wait_worst = 0;
  longint end_offer_worst = 0;  // the longest wait with the held cycles counted too
  bit [63:0] pn_log[$];  // PNs given to protected frames of log_ctx
  bit [63:0] rx_log[$];  // PNs given to validated frames of log_ctx
  int log_ctx = -1;

  function new(virtual jice_tb_ctx_if vif_i, jice_tb_ctx_model model_i);
    vif   = vif_i;
    model = model_i;
    void'($value$plusargs("end_rsp_ready_pct=%d", end_ready_pct));
  endfunction

  function void reset();
    took_q.delete();
    start_took_q = 1'b0;
    hold_q       = 1'b0;
    start_pend.delete();
    start_taken.delete();
    frames.delete();
    end_pend.delete();
    end_taken.delete();
    end_free     = 0;
    last_start_t = -1000;
    last_end_t   = -1000;
  endfunction

  function bit idle();
    return start_pend.size() == 0 && start_taken.size() == 0 && frames.size() == 0 &&
           end_pend.size() == 0 && end_taken.size() == 0 && start_script.size() == 0;
  endfunction

  function int unsigned pick_ctx();
    if (hot.size() == 0) return $urandom_range(NumContexts - 1);
    return hot[$urandom_range(hot.size()-1)];
  endfunction

  // The specification's policy check of an inline frame
  static function bit policy_forbids(policy_t p, bit dir);
    if (!p.allow_inline) return 1'b1;
    if (dir == 1'b0 && !p.allow_encrypt) return 1'b1;
    if (dir == 1'b1 && !p.allow_decrypt) return 1'b1;
    return 1'b0;
  endfunction

  // A frame start or end was taken in cycle t
  function bit took(longint t);
    return took_q.exists(t);
  endfunction

  // Rising edge: the handshakes of cycle t
  function void sample (longint t);
    if (vif.start_req_valid && !vif.start_req_ready) begin
      n_refused++;
      if (!hold_q && !start_took_q && !vif.start_rsp_valid) begin
        jice_tb_report::fail(
          $sformatf("inline stand-in: start request refused in cycle %0d without a hold", t));
      end
    end
    start_took_q = vif.start_req_valid && vif.start_req_ready;
    hold_q       = vif.start_hold;
    n_hold += vif.start_hold;
    if ((vif.start_req_valid && vif.start_req_ready) || (vif.end_req_valid && vif.end_req_ready))
      begin
      took_q[t] = 1'b1;
    end
    // kept as long as the frame history: a key-load response can follow its R slot by as long
    if (took_q.exists(t - HistoryMax)) took_q.delete(t - HistoryMax);
    if (vif.start_req_valid && vif.start_req_ready) begin
      start_t s;
      s   = start_pend.pop_front();
      s.t = t;
      if (vif.start_req.ctx != 8'(s.ctx) || vif.start_req.dir != s.dir) begin
        jice_tb_report::fail("inline stand-in: start request changed while waiting");
      end
      // The store recovers the PN from the receive state at the start's read; frame ends taken
      // before it have already moved that state (their update is applied when they are taken)
      s.rec.delete();
      for (
        int i = model.versions[s.ctx].size() - 1;
        i >= 0 && i + 3 >= model.versions[s.ctx].size();
        i--
      ) begin
        s.rec[model.versions[s.ctx][i].idx] = model.versions[s.ctx][i].recover(s.pn);
      end
      start_taken.push_back(s);
      last_start_t = t;
    end
    if (vif.start_rsp_valid && vif.start_rsp_ready) check_start(t);
    if (vif.res_done) frame_done(t);
    end_rsp_timing(t);
    if (vif.end_req_valid && end_pend.size() != 0 && end_pend[0].t_offer < 0) begin
      end_pend[0].t_offer = t;
      if (t - last_start_t > 3) end_phase_hist[3]++;
      else end_phase_hist[t-last_start_t]++;
      if (end_free > t) n_end_behind++;
    end
    if (vif.end_req_valid && end_pend.size() != 0 && vif.end_rsp_valid && !vif.end_rsp_ready) begin
      end_pend[0].held++;
    end
    if (vif.end_req_valid && vif.end_req_ready) begin
      end_t      e;
      end_hist_t h;
      last_end_take_t = t;
      e   = end_pend.pop_front();
      e.t = t;
      end_wait(e);
      decide_end(e);
      end_taken.push_back(e);
      h.ctx     = e.ctx;
      h.t_start = e.t_start;
      h.t_end   = t;
      end_history.push_back(h);
      if (end_history.size() > HistoryMax) void'(end_history.pop_front());
    end
    if (vif.end_rsp_valid && vif.end_rsp_ready) check_end(t);
    // New frames: a scripted validated frame takes its SecTAG PN and ok from end_script
    if (start_script.size() != 0) begin
      if (start_pend.size() < 2) begin
        start_t s;
        s = start_script.pop_front();
        if (s.dir && end_script.size() != 0) begin
          end_choice_t c;
          c    = end_script.pop_front();
          s.pn = c.pn;
          s.ok = c.ok;
        end
        start_pend.push_back(s);
      end
    end else if (enable && start_pend.size() == 0 && frames.size() < max_open && ($urandom_range(
        99
      ) < start_pct)) begin
      start_t s;
      s.ctx = pick_ctx();
      s.dir = ($urandom_range(99) < validate_pct);
      s.pn  = rand_pn(model.current(s.ctx));
      s.ok  = ($urandom_range(99) < ok_pct);
      s.t   = -1;
      start_pend.push_back(s);
    end
  endfunction

  // A SecTAG PN near the lowest acceptable PN of the version (inside, at, and below the window,
  // the ends of the 32-bit range)
  function bit [31:0] rand_pn(jice_tb_ctx_version v);
    bit [31:0] low;
    low = v.rx_lowest[31:0];
    case ($urandom_range(
      9
    ))
      0, 1:    return low;
      2, 3:    return low + 32'(v.window) + 32'($urandom_range(4));
      4:       return low - 32'($urandom_range(1, 3));
      5:       return low + 32'($urandom_range(1, 3));
      6:       return '0;
      7:       return 32'hFFFF_FFFF;
      default: return $urandom();
    endcase
  endfunction

  function void check_start(longint t);
    start_t              s;
    jice_tb_ctx_version  vs [$];
    bit                  hit;
    jice_inl_start_rsp_t exp;
    jice_ctx_t           exp_ctx;
    bit                  pf;
    bit                  ex;
    bit                  crypto;
    if (start_taken.size() == 0) begin
      jice_tb_report::fail("inline stand-in: start response without a request");
      return;
    end
    s = start_taken.pop_front();
    n_start++;
    if (model.key_bad[s.ctx] || model.pn_bad[s.ctx]) begin
      exp               = '0;
      exp.ctx_err       = 1'b1;
      exp_ctx           = '0;
      exp_ctx.ecc_error = 1'b1;
      if (vif.start_rsp != exp || vif.start_rsp_ctx != exp_ctx) begin
        jice_tb_report::fail($sformatf(
                             {
                               "frame start ctx %0d dir %0d (uncorrectable context word): ",
                               "response is not CTX_ERR alone without key (ctx_err %0d no_key %0d ",
                               "policy %0d exhaust %0d pn %08h key %064h)"
                             },
                             s.ctx,
                             s.dir,
                             vif.start_rsp.ctx_err,
                             vif.start_rsp.no_key,
                             vif.start_rsp.policy_fail,
                             vif.start_rsp.pn_exhaust,
                             vif.start_rsp.pn,
                             vif.start_rsp_ctx.key
                             ));
      end
      n_ctx_err++;
      return;
    end
    model.allowed(s.ctx, s.t, vs);
    hit = 1'b0;
    for (int i = vs.size() - 1; i >= 0 && !hit; i--) begin
      pf              = vs[i].installed && policy_forbids(vs[i].policy, s.dir);
      ex              = vs[i].installed && (s.dir == 1'b0) && vs[i].exhausted();
      crypto          = vs[i].installed && !pf && !ex;
      exp             = '0;
      exp.pn          = !crypto ? '0 : (s.dir == 1'b0) ? vs[i].tx_next[63:0] : s.rec[vs[i].idx];
      exp.iv          = !crypto ? '0 : vs[i].iv_base ^ 96'(exp.pn);
      exp.no_key      = !vs[i].installed;
      exp.policy_fail = pf;
      exp.pn_exhaust  = ex;
      exp_ctx         = '0;
      exp_ctx.installed = vs[i].installed;
      if (crypto) exp_ctx = vs[i].record();
      if (vif.start_rsp == exp && vif.start_rsp_ctx == exp_ctx) begin
        hit = 1'b1;
        if (!vs[i].installed) n_no_key++;
        if (pf) n_policy++;
        if (ex) n_exhaust++;
        if (crypto) begin
          frame_t f;
          f.ctx     = s.ctx;
          f.dir     = s.dir;
          f.ver     = vs[i];
          f.pn      = exp.pn;
          f.ok      = s.ok;
          f.t_start = s.t;
          f.due     = t + 1 + $urandom_range(done_max, done_min);
          if (frames.size() != 0 && f.due < frames[$].due) f.due = frames[$].due;
          frames.push_back(f);
          if (s.dir == 1'b0) begin
            if (int'(s.ctx) == log_ctx) pn_log.push_back(vs[i].tx_next[63:0]);
            model.thr_check(vs[i], vs[i].tx_next);
            vs[i].tx_next = vs[i].tx_next + 1;
            n_protect++;
          end else begin
            if (int'(s.ctx) == log_ctx) rx_log.push_back(exp.pn);
            n_validate++;
          end
        end
      end
    end
    if (!hit) begin
      jice_tb_report::fail($sformatf(
                           {
                             "frame start ctx %0d dir %0d taken in cycle %0d: response (pn %016h ",
                             "no_key %0d policy %0d exhaust %0d key %064h) matches none of %0d ",
                             "versions (newest %s, xpn %0d tx_next %017h lowest %017h, ",
                             "request pn %08h)"
                           },
                           s.ctx,
                           s.dir,
                           s.t,
                           vif.start_rsp.pn,
                           vif.start_rsp.no_key,
                           vif.start_rsp.policy_fail,
                           vif.start_rsp.pn_exhaust,
                           vif.start_rsp_ctx.key,
                           vs.size(),
                           vs[$].name(),
                           vs[$].xpn,
                           vs[$].tx_next,
                           vs[$].rx_lowest,
                           s.pn
                           ));
    end
  endfunction

  // The result of the oldest frame with crypto work left the core
  function void frame_done(longint t);
    frame_t             f;
    jice_tb_ctx_version nv;
    done_t              d;
    if (frames.size() == 0) begin
      jice_tb_report::fail("inline stand-in: frame result without a frame");
      return;
    end
    f = frames.pop_front();
    if (f.ver.idx + 1 < model.versions[f.ctx].size()) begin
      nv = model.versions[f.ctx][f.ver.idx+1];
      if (nv.respond >= 0 && nv.respond <= t) begin
        jice_tb_report::fail($sformatf(
                             {
                               "interlock: the operation of %s answered in cycle %0d while a ",
                               "frame with %s (started in cycle %0d) ran until cycle %0d"
                             },
                             nv.name(),
                             nv.respond,
                             f.ver.name(),
                             f.t_start,
                             t
                             ));
      end
    end
    d.ctx     = f.ctx;
    d.idx     = f.ver.idx;
    d.t_start = f.t_start;
    d.done    = t;
    history.push_back(d);
    if (history.size() > HistoryMax) void'(history.pop_front());
    if (f.dir == 1'b1) begin
      end_t e;
      e.ctx     = f.ctx;
      e.ver     = f.ver;
      e.t_start = f.t_start;
      e.t       = -1;
      e.pn      = f.pn;
      e.ok      = f.ok;
      e.t_offer = -1;
      e.held = 0;
      e.rsp_seen = 1'b0;
      end_pend.push_back(e);
    end
  endfunction

  // Frame-end bound of a frame end taken in cycle e.t: its wait from its first offer, less the
  // cycles in which the stand-in held the end response of the end before
  function void end_wait(end_t e);
    longint      w;
    int unsigned bin;
    w = e.t - e.t_offer - longint'(e.held);
    if (e.t_offer < 0 || w < 0) begin
      jice_tb_report::fail($sformatf(
                           "frame end ctx %0d taken in cycle %0d before it was offered (cycle %0d)",
                           e.ctx,
                           e.t,
                           e.t_offer
                           ));
      return;
    end
    bin = (w > longint'(InlEndWaitMax)) ? InlEndWaitMax + 1 : int'(w);
    end_wait_hist[bin]++;
    if (w > end_wait_worst) end_wait_worst = w;
    if (e.t - e.t_offer > end_offer_worst) end_offer_worst = e.t - e.t_offer;
    if (w > InlEndWaitMax) begin
      jice_tb_report::fail($sformatf(
                           {
                             "frame end ctx %0d pn %016h: offered in cycle %0d, taken in ",
                             "cycle %0d (%0d cycles of them with an end response held by the ",
                             "port): %0d cycles, the specification allows %0d (InlEndWaitMax); ",
                             "the end before was taken in cycle %0d, the last start in cycle %0d"
                           },
                           e.ctx,
                           e.pn,
                           e.t_offer,
                           e.t,
                           e.held,
                           w,
                           InlEndWaitMax,
                           last_end_t,
                           last_start_t
                           ));
    end
    last_end_t = e.t;
    // in flight until the cycle after its response was taken (check_end)
    end_free = e.t + EndRspCycles + 1;
  endfunction

  // The end response of the oldest frame end taken is valid first exactly EndRspCycles cycles
  // after the end was taken, neither before nor after
  function void end_rsp_timing(longint t);
    if (vif.end_rsp_valid && end_taken.size() == 0) begin
      jice_tb_report::fail($sformatf(
                           "frame end response valid in cycle %0d without a frame end taken", t));
      return;
    end
    if (end_taken.size() == 0 || end_taken[0].rsp_seen) return;
    if (vif.end_rsp_valid || t >= end_taken[0].t + EndRspCycles) begin
      end_taken[0].rsp_seen = 1'b1;
      if (!vif.end_rsp_valid || t != end_taken[0].t + EndRspCycles) begin
        jice_tb_report::fail($sformatf(
                             {
                               "frame end ctx %0d taken in cycle %0d: end response %0s in cycle ",
                               "%0d, the specification gives cycle %0d"
                             },
                             end_taken[0].ctx,
                             end_taken[0].t,
                             vif.end_rsp_valid ? "first valid" : "not valid",
                             t,
                             end_taken[0].t + EndRspCycles
                             ));
      end
    end
  endfunction

  // The replay decision of a frame end when it is taken (the store decides it in the next
  // cycle, before any later start or end reads the state)
  function void decide_end(ref end_t e);
    bit [65:0] cand;
    e.pass = (e.pn != 0) && (65'(e.pn) >= e.ver.rx_lowest);
    e.st   = model.end_staleness(e.ver, e.t);
    // The frame's own version decides; a zeroize all in between or a corrupt PN word fails it
    if (model.crosses_zero_all(e.t_start, e.t)) begin
      e.pass = 1'b0;
      n_zero_all_fail++;
    end else if (e.st == 0 && model.pn_bad[e.ctx]) begin
      e.pass = 1'b0;
      n_ecc_end++;
    end
    cand = 66'(e.pn) + 66'd1 - 66'(e.ver.window);
    if (e.pass && e.ok && !cand[65] && cand[64:0] > e.ver.rx_lowest) begin
      e.ver.rx_lowest = cand[64:0];
      n_update++;
    end
  endfunction

  function void check_end(longint t);
    end_t e;
    bit   got;
    if (end_taken.size() == 0) begin
      jice_tb_report::fail("inline stand-in: frame end response without a request");
      return;
    end
    e   = end_taken.pop_front();
    got = vif.end_rsp.replay_ok;
    if (t + 1 > end_free) end_free = t + 1;
    n_end++;
    if (e.st == 1) n_stale++;
    if (e.st == 2) n_undecided++;
    if (e.st != 0 && got) n_stale_pass++;
    if (got) n_pass++;
    else n_fail++;
    if (got != e.pass) begin
      jice_tb_report::fail($sformatf(
                           {
                             "frame end ctx %0d pn %016h ok %0d (%s, lowest %017h window %0d, ",
                             "staleness %0d) taken in cycle %0d: replay_ok %0d, expected %0d"
                           },
                           e.ctx,
                           e.pn,
                           e.ok,
                           e.ver.name(),
                           e.ver.rx_lowest,
                           e.ver.window,
                           e.st,
                           e.t,
                           got,
                           e.pass
                           ));
    end
  endfunction

  // Latest result of a frame with crypto work of context c (any: c < 0) that started in or
  // before cycle start_by: the store waits for every frame of the context that read before its
  // write (zeroize all: of every context)
  function longint last_done(int c, longint start_by);
    longint r;
    r = -1;
    foreach (history[i]) begin
      if ((c < 0 || history[i].ctx == c) && history[i].t_start <= start_by &&
          history[i].done > r) begin
        r = history[i].done;
      end
    end
    return r;
  endfunction

  // Latest frame-end request of a validated frame of context c (any: c < 0) that started in or
  // before cycle start_by: the store keeps the replaced receive state until it has passed
  function longint last_end(int c, longint start_by);
    longint r;
    r = -1;
    foreach (end_history[i]) begin
      if ((c < 0 || end_history[i].ctx == c) && end_history[i].t_start <= start_by &&
          end_history[i].t_end > r) begin
        r = end_history[i].t_end;
      end
    end
    return r;
  endfunction

  // Falling edge: requests, readies and the frame result of cycle t
  function void drive(longint t);
    jice_inl_start_req_t sr;
    jice_inl_end_req_t   er;
    int unsigned         end_pct;
    end_pct = (end_ready_pct < 0) ? ready_pct : end_ready_pct;
    sr = '0;
    er = '0;
    if (start_pend.size() != 0) begin
      sr.ctx = 8'(start_pend[0].ctx);
      sr.dir = start_pend[0].dir;
      sr.pn  = start_pend[0].dir ? start_pend[0].pn : '0;
    end
    if (end_pend.size() != 0) begin
      er.ctx = 8'(end_pend[0].ctx);
      er.pn  = end_pend[0].pn;
      er.ok  = end_pend[0].ok;
    end
    vif.start_req_valid <= (start_pend.size() != 0);
    vif.start_req       <= sr;
    vif.start_rsp_ready <= ($urandom_range(99) < ready_pct);
    vif.res_done        <= (frames.size() != 0) && (frames[0].due <= t);
    vif.end_req_valid   <= (end_pend.size() != 0) && (t >= last_end_take_t + 2);
    vif.end_req         <= er;
    vif.end_rsp_ready   <= ($urandom_range(99) < end_pct);
  endfunction

endclass : jice_tb_ctx_inl
