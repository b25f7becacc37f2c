// Key-load agent of the context store test: presents the queued requests one at a time (stable
// until taken), takes each response with random backpressure and checks it (doc/ctx.rst,
// "Key-load operations"; doc/programming.rst, "Key-load port"):
// * op, context and status: KLR_BAD_OP for op 3, KLR_BAD_CTX for a context not below
//   NumContexts (install, zeroize one), KLR_BAD_SIZE for a key size not built (install); a
//   refused request answers in the cycle after it was taken and changes nothing;
// * the cycle of the response: install max(X + 5, R + 3, D + 2), X the last lent-slot result of
//   the install; zeroize one max(t + 4, R + 3, D + 2); zeroize all max(t + N + 5, R + 3, D + 2);
//   t the request cycle, R the last release of a job that read the context before the write
//   (zeroize all: any job that read in or before t + 1), D the last result of a frame with
//   crypto work of any context that started before the write;
// * after a zeroize: the holding registers (RAM output, response registers, working
//   registers) hold none of the erased key or H bits.
// The versions of the model are created when a request is taken and closed at its response.
class jice_tb_ctx_kl;

  typedef struct {
    jice_kl_req_t    req;
    jice_kl_status_e exp;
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
  longint unsigned n_ops = 0;
  longint unsigned n_refused = 0;

  function new(virtual jice_tb_ctx_if vif_i, jice_tb_ctx_model model_i, jice_tb_ctx_fmt fmt_i,
               jice_tb_ctx_inl inl_i, jice_tb_ctx_slots slots_i);
    vif   = vif_i;
    model = model_i;
    fmt   = fmt_i;
    inl   = inl_i;
    slots = slots_i;
  endfunction

  function bit idle();
    return !busy && ops.size() == 0;
  endfunction

  // Status the specification gives a request
  static function jice_kl_status_e expected(jice_kl_req_t r);
    if (r.op == 2'd3) return KLR_BAD_OP;
    if (r.op == KL_ZERO_ALL) return KLR_OK;
    if (int'(r.ctx) >= NumContexts) return KLR_BAD_CTX;
    if (r.op == KL_ZERO_ONE) return KLR_OK;
    if (r.key_size == 2'd3 || !KeySizes[r.key_size]) return KLR_BAD_SIZE;
    return KLR_OK;
  endfunction

  function void push(jice_kl_req_t r);
    op_t o;
    o.req = r;
    o.exp = expected(r);
    ops.push_back(o);
  endfunction

  // Rising edge: request and response of cycle t (before the other agents sample, so that a
  // job released in the response cycle counts as running past it)
  function void sample (longint t);
    if (vif.kl_req_valid && vif.kl_req_ready) begin
      cur   = ops.pop_front();
      busy  = 1'b1;
      t_req = t;
      rsp_seen = 1'b0;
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
    if (cur.exp != KLR_OK) return;
    if (cur.req.op == KL_ZERO_ALL) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        erased.push_back(model.current(c));
        cur_ver.push_back(model.add(c, t));
      end
    end else begin
      jice_tb_ctx_version v;
      erased.push_back(model.current(cur.req.ctx));
      v = model.add(cur.req.ctx, t);
      if (cur.req.op == KL_INSTALL) begin
        v.set_install(jice_key_size_e'(cur.req.key_size), cur.req.key, cur.req.sci, cur.req.policy,
                      cur.req.replay_window, cur.req.next_pn);
      end
      cur_ver.push_back(v);
    end
  endfunction

  function void responded(longint t);
    longint exp_t;
    longint r;
    longint d;
    int     c;
    n_ops++;
    if (vif.kl_rsp.op != cur.req.op || vif.kl_rsp.status != cur.exp ||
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
    if (cur.exp != KLR_OK) begin
      n_refused++;
      exp_t = t_req + 1;
    end else begin
      c = (cur.req.op == KL_ZERO_ALL) ? -1 : int'(cur.req.ctx);
      // The write: zeroize one and zeroize all in the cycle after the request, an install two
      // cycles after its last lent-slot result; frames of any context that started before it
      if (cur.req.op == KL_ZERO_ALL) begin
        r     = fmt.last_release(-1, 0, t_req + 1);
        d     = inl.last_done(t_req);
        exp_t = t_req + NumContexts + 5;
      end else if (cur.req.op == KL_ZERO_ONE) begin
        r     = fmt.last_release(c, cur_ver[0].idx, -1);
        d     = inl.last_done(t_req);
        exp_t = t_req + 4;
      end else begin
        r     = fmt.last_release(c, cur_ver[0].idx, -1);
        d     = inl.last_done(slots.last_result + 1);
        exp_t = slots.last_result + 5;
      end
      if (r >= 0 && r + 3 > exp_t) exp_t = r + 3;
      if (d >= 0 && d + 2 > exp_t) exp_t = d + 2;
    end
    if (check_time && t != exp_t) begin
      jice_tb_report::fail($sformatf(
                           {
                             "key load op %0d ctx %0d taken in cycle %0d: response in cycle %0d, ",
                             "the specification gives %0d"
                           },
                           cur.req.op,
                           cur.req.ctx,
                           t_req,
                           t,
                           exp_t
                           ));
    end
    if (cur.exp == KLR_OK && cur.req.op != KL_INSTALL) check_purged();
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
    if (zero_all && (vif.probe_ram_out != '0 || vif.probe_rsp != '0 ||
                     vif.probe_start_ctx != '0)) begin
      jice_tb_report::fail("zeroize all: the RAM output or a response register is not zero");
    end
    foreach (erased[i]) begin
      if (!erased[i].installed) continue;
      if (vif.probe_ram_out[255:0] == erased[i].key ||
          vif.probe_ram_out[256+:128] == erased[i].hpow[0] ||
          vif.probe_rsp.key == erased[i].key || vif.probe_rsp.hpow[0] == erased[i].hpow[0] ||
          vif.probe_start_ctx.key == erased[i].key ||
          vif.probe_start_ctx.hpow[0] == erased[i].hpow[0]) begin
        jice_tb_report::fail(
          $sformatf("zeroize: a holding register still holds the key or H of %s", erased[i].name()
          ));
      end
    end
  endfunction

  // Falling edge: the request at the head and the response ready
  function void drive(longint t);
    vif.kl_req_valid <= !busy && (ops.size() != 0);
    vif.kl_req       <= (!busy && ops.size() != 0) ? ops[0].req : '0;
    vif.kl_rsp_ready <= ($urandom_range(99) < ready_pct);
  endfunction

endclass : jice_tb_ctx_kl
