// Key-load agent of the context store test: presents the queued requests one at a time (stable
// until taken), takes each response with random backpressure and checks it (doc/ctx.rst,
// "Key-load operations"; doc/programming.rst, "Key-load port"):
// * op, context and status: KLR_BAD_OP for op 6 and 7, KLR_BAD_CTX for a context not below
//   NumContexts (every operation but zeroize all), KLR_BAD_SIZE for a key size not built, then
//   KLR_BAD_PN (32-bit PNs, initial PN of 2^32 or more) and KLR_BAD_WINDOW (XPN, window above
//   2^30) for an install; a request refused there answers in the cycle after it was taken and
//   changes nothing;
// * PN operations (set transmit PN, set lowest acceptable PN, read): the state after the
//   operation (max of the old value and the set value, at least 1), KLR_BAD_PN for a set of
//   2^32 or more on a context of 32-bit PNs, KLR_ECC_ERR for an uncorrectable PN word, the
//   response 3 cycles after its R slot, no key purge; the test runs them with no frame of the
//   context in flight;
// * the R slot of a PN operation, install or zeroize one: the first cycle from its idle cycle on
//   (PN operation and zeroize one t + 3, install X + 3) two cycles after a cycle in which no
//   frame start or frame end was taken (the C stage empty in the cycle before the slot);
// * the cycle of the response: install and zeroize one max(W + 4, R + 4, D + 3, E + 3), W
//   their R slot (the write; X the last lent-slot result of the install); zeroize all
//   max(t + N + 6, R + 4, D + 3, E + 3); t the request cycle, R the last release of a job that
//   read the context before W (zeroize all: any job that read in or before t + 1), D the last
//   result of a frame with crypto work of the context (zeroize all: of any context) that
//   started before W (zeroize all: in or before t), E the last frame end of such a validated
//   frame;
// * the key purge pulse: one cycle, in the cycle before the response of every operation that
//   answers KLR_OK, and in the last cycle of the reset sweep, at no other time;
// * the reset sweep ("Context store", "Key-load operations"): kl_busy high for NumContexts + 4
//   cycles after reset, no request taken and no response in it, one key purge pulse in its
//   last cycle; after it the RAM output, the free response registers and the working registers
//   are zero (no key from before the reset);
// * after a zeroize: the holding registers (RAM output, response registers, working
//   registers) hold none of the erased key or H bits.
// The versions of the model are created when a request is taken and closed at its response.
class jice_tb_ctx_kl;

  typedef struct {
    kl_req_t    req;
    kl_status_e exp;
  } op_t;

  virtual jice_tb_ctx_if vif;
  jice_tb_ctx_model model;
  jice_tb_ctx_fmt fmt;
  jice_tb_ctx_inl inl;
  jice_tb_ctx_slots slots;
  op_t ops[$];
  bit busy = 1'b0;  // a request taken, response not yet seen
  bit rsp_seen = 1'b0;
  op_t cur;
  longint t_req;
  longint t_rsp;
  jice_tb_ctx_version cur_ver[$];  // versions the current operation writes
  jice_tb_ctx_version erased[$];  // versions it replaces
  int unsigned ready_pct = 70;
  bit check_time = 1'b1;
  longint last_latency;
  longint t_purge = -1;  // the key purge pulse of the current operation
  int unsigned n_purge = 0;
  longint unsigned n_ops = 0;
  longint unsigned n_refused = 0;
  longint unsigned n_pn_ops = 0;
  // Reset sweep: running from reset until kl_busy falls
  bit sweep = 1'b1;
  longint t_sweep_start = -1;
  longint t_sweep_purge = -1;
  int unsigned n_sweep_purge = 0;
  longint unsigned n_sweeps = 0;

  function new(virtual jice_tb_ctx_if vif_i, jice_tb_ctx_model model_i, jice_tb_ctx_fmt fmt_i,
               jice_tb_ctx_inl inl_i, jice_tb_ctx_slots slots_i);
    vif   = vif_i;
    model = model_i;
    fmt   = fmt_i;
    inl   = inl_i;
    slots = slots_i;
  endfunction

  function bit idle();
    return !sweep && !busy && ops.size() == 0;
  endfunction

  // A reset: queued requests and the operation under way are dropped; a new sweep follows
  function void reset();
    ops.delete();
    busy          = 1'b0;
    rsp_seen      = 1'b0;
    sweep         = 1'b1;
    t_sweep_start = -1;
    t_sweep_purge = -1;
    n_sweep_purge = 0;
  endfunction

  // Cycle t of the reset sweep (kl_busy high since reset), or its first cycle after
  function void sample_sweep(longint t);
    if (vif.kl_busy) begin
      if (t_sweep_start < 0) t_sweep_start = t;
      if (vif.key_purge) begin
        t_sweep_purge = t;
        n_sweep_purge++;
      end
      if (vif.kl_rsp_valid || (vif.kl_req_valid && vif.kl_req_ready)) begin
        jice_tb_report::fail($sformatf("reset sweep: key-load response or request in cycle %0d", t
                             ));
      end
      return;
    end
    sweep = 1'b0;
    n_sweeps++;
    $display("INFO: reset sweep %0d: %0d cycles, key purge in cycle %0d of it", n_sweeps,
             t - t_sweep_start, t_sweep_purge - t_sweep_start);
    if (t_sweep_start < 0 || t - t_sweep_start != NumContexts + 4) begin
      jice_tb_report::fail(
        $sformatf(
        "reset sweep: %0d cycles, the specification gives %0d", t - t_sweep_start, NumContexts + 4
        ));
    end
    if (n_sweep_purge != 1 || t_sweep_purge != t - 1) begin
      jice_tb_report::fail($sformatf(
                           "reset sweep: %0d key purge pulses, last in cycle %0d, sweep end %0d",
                           n_sweep_purge,
                           t_sweep_purge,
                           t
                           ));
    end
    if (!is_zero_key_word(
        vif.probe_ram_out
      ) || vif.probe_key != '0 || vif.probe_hpow != '0 ||
        (!vif.probe_rsp_valid && vif.probe_rsp != '0) ||
        (!vif.probe_start_valid && vif.probe_start_ctx != '0)) begin
      jice_tb_report::fail({
                           "reset sweep: the RAM output, a free response register or a ",
                           "working register is not zero after the sweep"
                           });
    end
    if ((!vif.probe_skid_valid && vif.probe_skid != '0) || vif.probe_scrub_valid ||
        vif.probe_scrub != '0) begin
      jice_tb_report::fail(
        "reset sweep: the free skid register or the ECC write-back register is not zero");
    end
  endfunction

  // The request on the design's port (its struct type), field by field with the specification's
  // codes
  static function jice_kl_req_t to_port(kl_req_t r);
    jice_kl_req_t p;
    p.op            = jice_kl_op_e'(r.op);
    p.ctx           = r.ctx;
    p.key_size      = jice_key_size_e'(r.key_size);
    p.key           = r.key;
    p.xpn           = r.xpn;
    p.sci           = r.sci;
    p.ssci          = r.ssci;
    p.salt          = r.salt;
    p.replay_window = r.replay_window;
    p.next_pn       = r.next_pn;
    p.policy        = r.policy;
    return p;
  endfunction

  // Status the specification gives a request
  static function kl_status_e expected(kl_req_t r);
    if (r.op > KL_READ_PN) return KLR_BAD_OP;
    if (r.op == KL_ZERO_ALL) return KLR_OK;
    if (int'(r.ctx) >= NumContexts) return KLR_BAD_CTX;
    if (r.op != KL_INSTALL) return KLR_OK;  // a PN operation's status follows its PN word
    if (r.key_size == 2'd3 || !KeySizes[r.key_size]) return KLR_BAD_SIZE;
    if (!r.xpn && r.next_pn[63:32] != 0) return KLR_BAD_PN;
    if (r.xpn && r.replay_window > XpnMaxWindow) return KLR_BAD_WINDOW;
    return KLR_OK;
  endfunction

  static function bit is_pn_op(kl_req_t r);
    return (r.op == KL_SET_TX_PN) || (r.op == KL_SET_RX_PN) || (r.op == KL_READ_PN);
  endfunction

  function void push(kl_req_t r);
    op_t o;
    o.req = r;
    o.exp = expected(r);
    ops.push_back(o);
  endfunction

  // Rising edge: request and response of cycle t (before the other agents sample, so that a
  // job released in the response cycle counts as running past it)
  function void sample (longint t);
    if (sweep) begin
      sample_sweep(t);
      if (sweep) return;
    end
    if (vif.key_purge) begin
      if (!busy || rsp_seen || (vif.kl_req_valid && vif.kl_req_ready)) begin
        jice_tb_report::fail($sformatf("key purge pulse in cycle %0d outside an operation", t));
      end
      t_purge = t;
      n_purge++;
    end
    if (vif.kl_req_valid && vif.kl_req_ready) begin
      cur   = ops.pop_front();
      busy  = 1'b1;
      t_req = t;
      rsp_seen = 1'b0;
      t_purge  = -1;
      n_purge  = 0;
      taken(t);
    end
    if (busy && !rsp_seen && vif.kl_rsp_valid) begin
      rsp_seen = 1'b1;
      t_rsp    = t;
      responded(t);
    end
    if (busy && rsp_seen && vif.kl_rsp_valid && vif.kl_rsp_ready) begin
      busy = 1'b0;
    end
  endfunction

  function void taken(longint t);
    cur_ver.delete();
    erased.delete();
    if (cur.exp == KLR_OK && is_pn_op(cur.req)) begin
      pn_op(model.current(cur.req.ctx));
      return;
    end
    if (cur.exp != KLR_OK) return;
    if (cur.req.op == KL_ZERO_ALL) begin
      model.zero_all_t.push_back(t);
      for (int unsigned c = 0; c < NumContexts; c++) begin
        erased.push_back(model.current(c));
        cur_ver.push_back(model.add(c, t));
      end
    end else begin
      jice_tb_ctx_version v;
      erased.push_back(model.current(cur.req.ctx));
      v = model.add(cur.req.ctx, t);
      if (cur.req.op == KL_INSTALL) begin
        v.set_install(cur.req);
        model.thr_check(v, v.tx_next);
      end
      cur_ver.push_back(v);
    end
  endfunction

  // A PN operation on the current version v (no frame of the context in flight): its status and
  // the state after it, which the response must carry
  bit [64:0] exp_tx;
  bit [64:0] exp_rx;
  bit        exp_xpn;

  function void pn_op(jice_tb_ctx_version v);
    bit [64:0] val;
    val = (cur.req.next_pn == 0) ? 65'd1 : 65'(cur.req.next_pn);
    if (model.pn_bad[cur.req.ctx]) begin
      cur.exp = KLR_ECC_ERR;
    end else if (cur.req.op != KL_READ_PN && !v.xpn && cur.req.next_pn[63:32] != 0) begin
      cur.exp = KLR_BAD_PN;
    end else begin
      if (cur.req.op == KL_SET_TX_PN && val > v.tx_next) v.tx_next = val;
      if (cur.req.op == KL_SET_RX_PN && val > v.rx_lowest) v.rx_lowest = val;
      if (cur.req.op == KL_SET_TX_PN) model.thr_check(v, v.tx_next);
    end
    exp_xpn = (cur.exp == KLR_OK) ? v.xpn : 1'b0;
    exp_tx  = (cur.exp == KLR_OK) ? v.tx_next : '0;
    exp_rx  = (cur.exp == KLR_OK) ? v.rx_lowest : '0;
  endfunction

  // The R slot of a key-load operation whose slot is w0 on an idle engine: the first cycle from
  // w0 on two cycles after a cycle in which no frame start or end was taken
  function longint r_slot(longint w0);
    longint w;
    w = w0;
    while (inl.took(w - 2)) w++;
    return w;
  endfunction

  function void responded(longint t);
    longint exp_t;
    longint r;
    longint d;
    longint e;
    longint w;
    int     c;
    n_ops++;
    if (t <= t_sweep_purge) begin
      jice_tb_report::fail("key-load response before the key purge of the reset sweep");
    end
    if (KlOpBits'(vif.kl_rsp.op) != KlOpBits'(cur.req.op) ||
        KlStatusBits'(vif.kl_rsp.status) != KlStatusBits'(cur.exp) ||
        (cur.req.op != KL_ZERO_ALL && vif.kl_rsp.ctx != cur.req.ctx)) begin
      jice_tb_report::fail($sformatf(
                           {
                             "key load op %0d ctx %0d: response op %0d ctx %0d status %0d, ",
                             "expected status %0d"
                           },
                           cur.req.op,
                           cur.req.ctx,
                           vif.kl_rsp.op,
                           vif.kl_rsp.ctx,
                           vif.kl_rsp.status,
                           cur.exp
                           ));
    end
    foreach (cur_ver[i]) cur_ver[i].respond = t;
    last_latency = t - t_req;
    r            = -1;
    d            = -1;
    e            = -1;
    if (is_pn_op(cur.req) && int'(cur.req.ctx) < NumContexts && cur.req.op <= KL_READ_PN) begin
      n_pn_ops++;
      exp_t = r_slot(t_req + 3) + 3;
      if (n_purge != 0) jice_tb_report::fail("key purge pulse for a PN operation");
      if (vif.kl_rsp.xpn != exp_xpn || vif.kl_rsp.tx_next_pn != exp_tx ||
          vif.kl_rsp.rx_lowest_pn != exp_rx) begin
        jice_tb_report::fail($sformatf(
                             {
                               "key load op %0d ctx %0d: PN state xpn %0d tx %017h lowest %017h, ",
                               "expected xpn %0d tx %017h lowest %017h"
                             },
                             cur.req.op,
                             cur.req.ctx,
                             vif.kl_rsp.xpn,
                             vif.kl_rsp.tx_next_pn,
                             vif.kl_rsp.rx_lowest_pn,
                             exp_xpn,
                             exp_tx,
                             exp_rx
                             ));
      end
    end else if (cur.exp != KLR_OK) begin
      n_refused++;
      exp_t = t_req + 1;
      if (n_purge != 0) jice_tb_report::fail("key purge pulse for a refused request");
      if (vif.kl_rsp.xpn || vif.kl_rsp.tx_next_pn != 0 || vif.kl_rsp.rx_lowest_pn != 0) begin
        jice_tb_report::fail("key load: PN state in the response of a refused request");
      end
    end else begin
      if (n_purge != 1 || t_purge != t - 1) begin
        jice_tb_report::fail($sformatf(
                             "key load op %0d: %0d purge pulses, last in cycle %0d, response %0d",
                             cur.req.op,
                             n_purge,
                             t_purge,
                             t
                             ));
      end
      c = (cur.req.op == KL_ZERO_ALL) ? -1 : int'(cur.req.ctx);
      // The write W: zeroize all from the cycle after the request, zeroize one three cycles
      // after it, an install three cycles after its last lent-slot result; the frames of the
      // context (zeroize all: of any context) that started before it
      if (cur.req.op == KL_ZERO_ALL) begin
        r     = fmt.last_release(-1, 0, t_req + 1);
        d     = inl.last_done(-1, t_req);
        e     = inl.last_end(-1, t_req);
        exp_t = t_req + NumContexts + 6;
      end else if (cur.req.op == KL_ZERO_ONE) begin
        w     = r_slot(t_req + 3);
        r     = fmt.last_release(c, cur_ver[0].idx, w - 1);
        d     = inl.last_done(c, w - 1);
        e     = inl.last_end(c, w - 1);
        exp_t = w + 4;
      end else begin
        w     = r_slot(slots.last_result + 3);
        r     = fmt.last_release(c, cur_ver[0].idx, w - 1);
        d     = inl.last_done(c, w - 1);
        e     = inl.last_end(c, w - 1);
        exp_t = w + 4;
      end
      if (r >= 0 && r + 4 > exp_t) exp_t = r + 4;
      if (d >= 0 && d + 3 > exp_t) exp_t = d + 3;
      if (e >= 0 && e + 3 > exp_t) exp_t = e + 3;
    end
    if (check_time && t != exp_t) begin
      jice_tb_report::fail($sformatf(
                           {
                             "key load op %0d ctx %0d taken in cycle %0d: response in cycle %0d, ",
                             "the specification gives %0d (last job release %0d, frame result ",
                             "%0d, frame end %0d)"
                           },
                           int'(cur.req.op),
                           int'(cur.req.ctx),
                           t_req,
                           t,
                           exp_t,
                           r,
                           d,
                           e
                           ));
    end
    if (cur.exp == KLR_OK && cur.req.op != KL_INSTALL && !is_pn_op(cur.req)) check_purged();
  endfunction

  // No holding register of the store keeps a key or H of an erased version
  function void check_purged();
    bit zero_all;
    zero_all = (cur.req.op == KL_ZERO_ALL);
    if (vif.probe_key != '0 || vif.probe_hpow != '0) begin
      jice_tb_report::fail("zeroize: the install working registers are not zero");
    end
    if (!vif.probe_rsp_valid && vif.probe_rsp != '0) begin
      jice_tb_report::fail("zeroize: the empty formatter response register is not zero");
    end
    if (!vif.probe_start_valid && vif.probe_start_ctx != '0) begin
      jice_tb_report::fail("zeroize: the empty inline start response register is not zero");
    end
    if (!vif.probe_skid_valid && vif.probe_skid != '0) begin
      jice_tb_report::fail("zeroize: the empty formatter skid register is not zero");
    end
    if (!vif.probe_scrub_valid && vif.probe_scrub != '0) begin
      jice_tb_report::fail("zeroize: the empty ECC write-back register is not zero");
    end
    if (zero_all && (!is_zero_key_word(
        vif.probe_ram_out
      ) || vif.probe_rsp != '0 || vif.probe_start_ctx != '0)) begin
      jice_tb_report::fail({
                           $sformatf(
                             {
                               "zeroize all: the RAM output (%0d) or a response register ",
                               "(%0d %0d) is not zero"
                             },
                             !is_zero_key_word(
                               vif.probe_ram_out
                             ),
                             vif.probe_rsp != '0,
                             vif.probe_start_ctx != '0
                           ),
                           $sformatf(" %h", vif.probe_ram_out)
                           });
    end
    if (zero_all && (vif.probe_skid != '0 || vif.probe_scrub != '0)) begin
      jice_tb_report::fail("zeroize all: the skid or the ECC write-back register is not zero");
    end
    foreach (erased[i]) begin
      if (!erased[i].installed) continue;
      if (vif.probe_ram_out[255:0] == erased[i].key ||
          vif.probe_ram_out[256+:128] == erased[i].hpow[0] ||
          vif.probe_rsp.key == erased[i].key || vif.probe_rsp.hpow[0] == erased[i].hpow[0] ||
          vif.probe_start_ctx.key == erased[i].key ||
          vif.probe_start_ctx.hpow[0] == erased[i].hpow[0] ||
          vif.probe_skid.key == erased[i].key || vif.probe_skid.hpow[0] == erased[i].hpow[0] ||
          vif.probe_scrub[255:0] == erased[i].key ||
          vif.probe_scrub[256+:128] == erased[i].hpow[0]) begin
        jice_tb_report::fail(
          $sformatf("zeroize: a holding register still holds the key or H of %s", erased[i].name()
          ));
      end
    end
  endfunction

  // Falling edge: the request at the head and the response ready
  function void drive(longint t);
    vif.kl_req_valid <= !busy && (ops.size() != 0);
    vif.kl_req       <= (!busy && ops.size() != 0) ? to_port(ops[0].req) : '0;
    vif.kl_rsp_ready <= ($urandom_range(99) < ready_pct);
  endfunction

endclass : jice_tb_ctx_kl
