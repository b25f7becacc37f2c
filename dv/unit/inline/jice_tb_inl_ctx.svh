// Context-store stand-in of the inline port test: a table of contexts (its own copy) behind the
// frame start and frame end interfaces of doc/inline.rst, "Interfaces". Frame start: {ctx, dir}
// answered 2 cycles after the take, in order, with the SCI, PN and raw start-error flags
// (CTX_ERR, NO_KEY, POLICY_FAIL, PN_EXHAUST; the port applies their precedence) beside the key
// record; a protect that can use its PN writes PN + 1 back at the take. Frame end: {ctx, pn, ok}
// is one read-modify-write of the receive state at the take (replay check; update only when ok
// and the check passes), answered exactly 2 cycles after it; one per validated frame past its
// start, in order (checked). Refusals keep the store's contract (ctx.rst, "Inline frame start
// and frame end"): a start only in a cycle the start hold announced the cycle before, the cycle
// after a take and while a start response waits (the store's start pipeline); a frame end for
// at most EndWaitMax consecutive cycles (random within that, or always the full bound). No
// answer comes later: the port asserts the contract, so a later one is no legal environment. A
// context error answers as ctx.rst, "ECC", says but leaves the key and H powers in the record
// (a port that used them is seen); ecc_only gives the error in the record's ecc_error alone. A
// key-load write marks the context's validated frames past their start; their frame ends use,
// and update, the replaced receive state ("Frames in flight across a key-load write").
// Handshakes are driven on the falling edge (drive) and sampled before the rising edge (sample).
typedef class jice_tb_inl_core;

class jice_tb_inl_ctx;

  typedef struct {
    int unsigned ctx;
    bit          marked;  // started before a key-load write of its context
  } open_t;

  typedef struct {
    longint unsigned     due;
    jice_inl_start_rsp_t rsp;
    jice_ctx_t           ctx;
  } start_rsp_t;

  typedef struct {
    longint unsigned   due;
    jice_inl_end_rsp_t rsp;
  } end_rsp_t;

  virtual jice_tb_inl_if vif;
  jice_tb_inl_sa sa[256];
  jice_hpow_t hpow[256];
  int unsigned start_latency = SpecStartRspCycles;
  int unsigned end_latency = SpecEndRspCycles;
  int unsigned pct_start_hold = 0;  // chance per cycle of a start hold (a refusal announced)
  bit start_pipe = 1'b1;  // refuse a start after a take until its response is taken
  int unsigned pct_end_stall = 0;  // chance that an offered frame end waits (1..EndWaitMax)
  bit end_stall_full = 1'b0;  // every frame end waits the full EndWaitMax cycles
  int unsigned end_wait = 0;  // cycles the offered frame end has been refused
  int unsigned end_budget = 0;  // cycles the offered frame end is to be refused
  int unsigned end_wait_max_seen = 0;
  int unsigned n_end_full_wait = 0;  // frame ends taken after the full EndWaitMax cycles
  bit start_taken_q = 1'b0;  // a start was taken in the last cycle
  // The port also assumes that a frame end is taken before the next validated frame's result
  // arrives (ValResTaken_A of jice_inl_result), which the per-request bound alone does not give
  // (a wait of 3 or 4 cycles on the frame end of a long validated frame whose short successor's
  // result follows 4 cycles later). With keep_up (the default; +end_wait_literal clears it) a
  // frame end is refused only while the core stand-in's next validated result is at least 2
  // cycles away; without it the waits follow the per-request bound alone.
  jice_tb_inl_core core;  // the core stand-in: when the next validated result arrives
  bit keep_up = 1'b1;
  int unsigned n_end_kept_up = 0;  // frame ends taken early to keep up
  start_rsp_t start_q[$];
  end_rsp_t end_q[$];
  open_t open_q[$];  // validated frames past their start
  jice_tb_inl_sa replaced[int];  // receive state replaced by a key-load write, per context
  int unsigned n_marked = 0;  // frame ends checked against a replaced state
  int unsigned n_start_req = 0;
  int unsigned n_end_req = 0;
  bit start_req_ready = 1'b1;
  bit start_hold = 1'b0;  // announced in this cycle: no start taken in the next
  bit end_req_ready = 1'b1;
  longint unsigned last_start_due = 0;
  longint unsigned last_end_due = 0;

  function new(virtual jice_tb_inl_if vif_i);
    vif = vif_i;
    foreach (sa[i]) sa[i] = new();
    foreach (hpow[i]) hpow[i] = '0;
  endfunction

  // The reset sweep: every context empty
  function void reset();
    foreach (sa[i]) sa[i] = new();
    foreach (hpow[i]) hpow[i] = '0;
    start_q.delete();
    end_q.delete();
    open_q.delete();
    replaced.delete();
    start_hold    = 1'b0;
    start_taken_q = 1'b0;
    end_wait      = 0;
    end_budget    = 0;
  endfunction

  // Key-load write of context ctx: the validated frames of the context past their start are
  // marked and keep the replaced receive state (next PN and window)
  function void mark_frames(int unsigned ctx);
    bit any;
    any = 1'b0;
    foreach (open_q[i]) begin
      if (open_q[i].ctx == ctx && !open_q[i].marked) begin
        open_q[i].marked = 1'b1;
        any              = 1'b1;
      end
    end
    if (any) replaced[ctx] = sa[ctx].copy();
  endfunction

  function void zeroize(int unsigned ctx);
    mark_frames(ctx);
    sa[ctx]   = new();
    hpow[ctx] = '0;
  endfunction

  function void install(int unsigned ctx, key_size_e size, bit [255:0] key, bit [63:0] sci,
                        policy_t policy, bit [31:0] window, bit [31:0] init_pn = 32'd1);
    jice_ref_gcm g;
    mark_frames(ctx);
    sa[ctx]           = new();
    sa[ctx].tx_next   = {1'b0, (init_pn == 0) ? 32'd1 : init_pn};
    sa[ctx].rx_next   = sa[ctx].tx_next;
    sa[ctx].installed = 1'b1;
    sa[ctx].key_size  = size;
    sa[ctx].key       = jice_ref_aes::key_used(key, size);
    sa[ctx].sci       = sci;
    sa[ctx].policy    = policy;
    sa[ctx].window    = window;
    g = jice_ref_gcm::get(sa[ctx].key, size);
    for (int unsigned i = 0; i < GhashLanes; i++) begin
      hpow[ctx][i] = jice_ref_gf128::pow(g.h, i + 1);
    end
  endfunction

  // The answer is due a fixed number of cycles after the take; it stays behind an earlier one
  // that the port has not taken yet (responses in request order)
  function longint unsigned due(longint unsigned lat, longint unsigned last);
    longint unsigned d;
    d = jice_tb_inl_util::cycle + lat;
    return (d < last) ? last : d;
  endfunction

  // Refusals of an offered frame end: a budget drawn when it is first offered, at most
  // EndWaitMax cycles
  function void end_refusal();
    if (!vif.end_req_valid) begin
      end_wait      = 0;
      end_req_ready = 1'b1;
      return;
    end
    if (end_wait == 0) begin
      if (end_stall_full) end_budget = SpecEndWaitMax;
      else if (jice_tb_inl_util::chance(pct_end_stall))
        end_budget = $urandom_range(SpecEndWaitMax, 1);
      else end_budget = 0;
    end
    end_req_ready = (end_wait >= end_budget);
    // refusing now moves the take to the next cycle at the earliest: the register must be free
    // in the cycle the next validated result arrives
    if (!end_req_ready && keep_up && core != null &&
        jice_tb_inl_util::cycle + 2 > core.next_validate_due()) begin
      end_req_ready = 1'b1;
      n_end_kept_up++;
    end
  endfunction

  function void drive();
    start_req_ready = !start_hold;
    if (start_pipe && (start_taken_q || start_q.size() != 0)) start_req_ready = 1'b0;
    start_hold = jice_tb_inl_util::chance(pct_start_hold);
    end_refusal();
    vif.start_req_ready = start_req_ready;
    vif.start_hold      = start_hold;
    vif.end_req_ready   = end_req_ready;
    vif.start_rsp_valid = (start_q.size() != 0) && (start_q[0].due <= jice_tb_inl_util::cycle);
    if (start_q.size() != 0) begin
      vif.start_rsp     = start_q[0].rsp;
      vif.start_rsp_ctx = start_q[0].ctx;
    end
    vif.end_rsp_valid = (end_q.size() != 0) && (end_q[0].due <= jice_tb_inl_util::cycle);
    if (end_q.size() != 0) vif.end_rsp = end_q[0].rsp;
  endfunction

  function void sample ();
    start_taken_q = vif.start_req_valid && start_req_ready;
    if (vif.start_req_valid && start_req_ready) on_start(vif.start_req);
    if (vif.end_req_valid && end_req_ready) begin
      if (end_wait > end_wait_max_seen) end_wait_max_seen = end_wait;
      if (end_wait == SpecEndWaitMax) n_end_full_wait++;
      end_wait = 0;
      on_end(vif.end_req);
    end else if (vif.end_req_valid) begin
      end_wait++;
    end
    if (vif.start_rsp_valid && vif.start_rsp_ready) void'(start_q.pop_front());
    if (vif.end_rsp_valid && vif.end_rsp_ready) void'(end_q.pop_front());
  endfunction

  function void on_start(jice_inl_start_req_t req);
    start_rsp_t    r;
    jice_tb_inl_sa s;
    bit            use_pn;
    n_start_req++;
    if (int'(req.ctx) >= SpecNumContexts) begin
      jice_tb_inl_util::fail($sformatf("frame start request for context %0d out of range", req.ctx
                             ));
      return;
    end
    s                = sa[req.ctx];
    r.rsp            = '0;
    r.rsp.pn         = (req.dir == 1'b0) ? 64'(s.tx_next[31:0]) : 64'(req.pn);
    r.rsp.iv         = s.ctx_err ? '0 : {s.sci, r.rsp.pn[31:0]};
    r.rsp.ctx_err    = s.ctx_err && !s.ecc_only;
    r.rsp.no_key     = !s.installed;
    // raw flags: the port applies their precedence (a context without a key has no policy)
    r.rsp.policy_fail = !s.policy.allow_inline || (req.dir == 1'b0 && !s.policy.allow_encrypt) ||
                        (req.dir == 1'b1 && !s.policy.allow_decrypt);
    r.rsp.pn_exhaust = (req.dir == 1'b0) && s.tx_next[32];
    r.ctx.ecc_error  = s.ctx_err;
    r.ctx.installed  = s.installed && !s.ctx_err;
    r.ctx.key_size   = jice_key_size_e'(s.key_size);  // the specification's code
    // with a context error the key and H powers stay in the record: the port must not use them
    r.ctx.key        = s.installed ? s.key : '0;
    r.ctx.hpow       = s.installed ? hpow[req.ctx] : '0;
    use_pn = (req.dir == 1'b0) && s.installed && !s.ctx_err && !s.tx_next[32] &&
             s.policy.allow_inline && s.policy.allow_encrypt;
    if (use_pn) s.tx_next = s.tx_next + 33'd1;
    if (req.dir == 1'b1 && s.installed && !s.ctx_err && !r.rsp.policy_fail) begin
      open_q.push_back('{ctx: req.ctx, marked: 1'b0});
    end
    r.due          = due(start_latency, last_start_due);
    last_start_due = r.due;
    start_q.push_back(r);
  endfunction

  function void on_end(jice_inl_end_req_t req);
    end_rsp_t      r;
    jice_tb_inl_sa s;
    bit            marked;
    n_end_req++;
    marked = 1'b0;
    if (open_q.size() == 0) begin
      jice_tb_inl_util::fail($sformatf("frame end of context %0d without a validated frame", req.ctx
                             ));
    end else begin
      if (open_q[0].ctx != req.ctx) begin
        jice_tb_inl_util::fail(
          $sformatf("frame end of context %0d, next validated frame: %0d", req.ctx, open_q[0].ctx));
      end
      marked = open_q[0].marked;
      void'(open_q.pop_front());
    end
    s = sa[req.ctx];
    if (marked) begin
      // started before a key-load write: the replaced state serves it
      n_marked++;
      s = replaced[req.ctx];
    end
    r.rsp.replay_ok = s.replay_ok(req.pn);
    if (req.ok && r.rsp.replay_ok) s.replay_update(req.pn);
    r.due        = due(end_latency, last_end_due);
    last_end_due = r.due;
    end_q.push_back(r);
  endfunction

  function bit quiet();
    return (start_q.size() == 0) && (end_q.size() == 0);
  endfunction

endclass : jice_tb_inl_ctx
