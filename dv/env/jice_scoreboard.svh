// Scoreboard of the look-aside jobs.
//
// add() predicts every posted job with the reference model (jice_ref_engine) from the memory
// image as posted. Key-load operations are kept as a timeline of key versions per context: each
// operation that the port accepts (key_op_begin before its request is offered, key_op_end after
// its response is taken) creates one version (key, key size, modes, policy; zero for a
// zeroize). The programming model says a job's context read returns the version of the last
// write before it;
// the write of an operation lies between its request and its response. The read lies after the
// job's posting and before its first output or tag write (that write carries crypto work, which
// needs the key), or before its completion record write when it wrote neither. check()
// therefore admits exactly the versions that a read in that window can return: a job whose
// output or completion was written before a request uses the version before it, a job posted
// after a response uses that response's version or a later one, and a job in between may use
// either. Each admitted version gives one predicted outcome, computed wholly with that version;
// the job must match one of them completely (a job never mixes keys). check() then compares,
// for the matching outcome, the record, the output bytes, the written tag or the untouched tag
// buffer, the guard bytes around every buffer, and that every data and tag write got its write
// response before the completion record was written. It also keeps the interrupt status bits
// that the completions must have raised.
class jice_scoreboard;

  // One key version of a context: the state a job on it computes with, and the cycles that
  // bound the write that made it (the operation's request and response)
  typedef struct {
    jice_key_state_t        state;
    jice_ref_spec::policy_t policy;
    bit                     ctx_err;  // uncorrectable ECC error in the key word
    longint unsigned        req_cycle;  // before the request was offered
    longint unsigned        rsp_cycle;  // after the response was taken (NotYet meanwhile)
    longint unsigned        serial;  // 0: the state before every operation still recorded
  } key_version_t;

  // One key-load operation in progress
  typedef struct {
    jice_kl_op_e            op;
    bit [7:0]               ctx;
    jice_key_state_t        state;
    jice_ref_spec::policy_t policy;
    bit                     traffic;  // jobs were outstanding when it began
  } key_op_t;

  localparam longint unsigned NotYet = '1;
  // kinds of the last answered key-load operation of a context
  localparam int unsigned OpNone = 0;
  localparam int unsigned OpInstall = 1;
  localparam int unsigned OpZeroize = 2;
  // IRQ_STATUS bits of the register map: ERR (a completion with an error status), AUTH (a tag
  // mismatch); bits 0..NumQueues-1 are the queues' CPL bits
  localparam int unsigned IrqErrBit = 8;
  localparam int unsigned IrqAuthBit = 9;

  jice_ref_cfg cfg;
  jice_axi_mem mem;
  jice_axi_slave slv;
  jice_mem_alloc alloc;
  jice_ref_ctx_table ctxs;
  jice_ref_engine eng;
  jice_coverage cov;

  jice_job pending[SpecNumQueues][$];
  longint unsigned post_serial[SpecNumQueues][$];  // version of cands[0], beside pending
  // beside pending: the key-load operation whose response came before the job's posting with no
  // operation of its context in progress then (OpNone: none, or one was in progress)
  int unsigned post_after[SpecNumQueues][$];
  int unsigned last_op[int unsigned];  // per context: the last answered operation (OpInstall..)
  key_version_t hist[int unsigned][$];  // key versions by context, oldest first
  key_op_t key_ops[longint unsigned];  // operations in progress, by serial
  longint unsigned serials;

  // Interrupt status bits the completions so far must have set (IRQ_STATUS layout), and bits
  // whose value the specification leaves open (a completion write that failed)
  bit [31:0] exp_irq;
  bit [31:0] irq_open;

  // Statistics
  int unsigned posted;
  int unsigned checked;
  int unsigned failed;
  int unsigned status_count[int unsigned];
  int unsigned ambiguous;  // jobs with more than one admitted key version of different outcome
  int unsigned took_older;  // of those, jobs that matched the oldest admitted version
  int unsigned took_newer;  // of those, jobs that matched a newer one
  int unsigned narrowed;  // jobs whose versions were cut by a request or response before them
  int unsigned cut_by_request;  // jobs that wrote before a request: the version before it only
  int unsigned cut_by_response;  // jobs posted after a response: its version or a later one
  int unsigned new_after_install;  // jobs posted after an install's response (its key only)
  int unsigned no_key_after_zeroize;  // jobs posted after a zeroize's response (no key only)
  int unsigned ordered;  // data and tag write bursts acknowledged before their completion record
  int unsigned guards;  // buffers whose guard bytes were checked
  int unsigned dropped;  // jobs a flush dropped
  // Performance records
  longint unsigned cpl_cycles[$];  // start of every completion record write
  longint unsigned out_beats;  // W beats of output data
  longint unsigned out_first;  // first output W beat
  longint unsigned out_last;  // last output W beat
  longint tag_after_out[$];  // tag AW cycle minus the job's last output W beat

  localparam bit [7:0] StaleFill = 8'hee;  // completion slot content before the job
  localparam int unsigned PhaseByte = jice_ref_spec::CplPhaseBit / 8;
  localparam int unsigned PhaseBitInByte = jice_ref_spec::CplPhaseBit % 8;

  // The content of a completion slot before its job: StaleFill bytes with the PHASE bit
  // opposite to the one the job's record carries, so the slot never reads as completed
  static function jice_ref_bytes_t stale_record(bit phase);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < jice_ref_spec::CplBytes; i++) b.push_back(StaleFill);
    b[PhaseByte] = (StaleFill & ~(8'd1 << PhaseBitInByte)) | (8'(!phase) << PhaseBitInByte);
    return b;
  endfunction

  // The PHASE bit of a slot's record word is the opposite of phase (the slot is not complete)
  static function bit is_stale_phase(jice_ref_bytes_t rec, bit phase);
    return (rec.size() > PhaseByte) && (rec[PhaseByte][PhaseBitInByte] != phase);
  endfunction

  static function bit is_stale(const ref jice_ref_bytes_t rec, input bit phase);
    jice_ref_bytes_t s;
    s = stale_record(phase);
    if (rec.size() != s.size()) return 1'b0;
    foreach (s[i]) if (rec[i] != s[i]) return 1'b0;
    return 1'b1;
  endfunction

  function new(jice_ref_cfg cfg, jice_axi_mem mem, jice_axi_slave slv, jice_mem_alloc alloc,
               jice_ref_ctx_table ctxs, jice_coverage cov);
    this.cfg   = cfg;
    this.mem   = mem;
    this.slv   = slv;
    this.alloc = alloc;
    this.ctxs  = ctxs;
    this.cov   = cov;
    this.eng   = new(cfg, mem, ctxs);
    exp_irq    = '0;
    irq_open   = '0;
    posted     = 0;
    checked    = 0;
    failed     = 0;
    ambiguous  = 0;
    took_older = 0;
    took_newer = 0;
    narrowed   = 0;
    cut_by_request       = 0;
    cut_by_response      = 0;
    new_after_install    = 0;
    no_key_after_zeroize = 0;
    ordered    = 0;
    guards     = 0;
    dropped    = 0;
    serials    = 0;
    perf_clear();
  endfunction

  function void perf_clear();
    cpl_cycles.delete();
    tag_after_out.delete();
    out_beats = 0;
    out_first = '1;
    out_last  = 0;
  endfunction

  function void perf_output(const ref jice_axi_wr_rec recs[$]);
    foreach (recs[k]) begin
      out_beats += recs[k].beats;
      if (recs[k].w_first < out_first) out_first = recs[k].w_first;
      if (recs[k].w_last > out_last) out_last = recs[k].w_last;
    end
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (pending[i]) n += pending[i].size();
    return n;
  endfunction

  function int unsigned outstanding_q(int unsigned q);
    return pending[q].size();
  endfunction

  // Jobs of a context still waiting for their completion
  function int unsigned outstanding_ctx(bit [7:0] ctx);
    int unsigned n;
    n = 0;
    foreach (pending[i]) foreach (pending[i][k]) if (pending[i][k].desc.ctx == ctx) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------------------------
  // The job's outcome with one key version of its context
  function jice_ref_result predict_with(jice_job j, bit [7:0] qid, key_version_t v);
    jice_ref_result         r;
    bit                     inst;
    jice_key_size_e         size;
    bit [255:0]             key;
    jice_ref_spec::policy_t pol;
    bit                     err;
    int unsigned            c;
    jice_ref_spec::mode_use_t modes;
    c    = int'(j.desc.ctx);
    inst = ctxs.installed[c];
    size = ctxs.key_size[c];
    key  = ctxs.key[c];
    pol  = ctxs.policy[c];
    err  = ctxs.ctx_err[c];
    ctxs.installed[c] = v.state.installed;
    ctxs.key_size[c]  = v.state.key_size;
    ctxs.key[c]       = v.state.key;
    ctxs.policy[c]    = v.policy;
    ctxs.ctx_err[c]   = v.ctx_err;
    modes             = ctxs.mode_use[c];
    ctxs.mode_use[c]  = v.state.modes;
    r = eng.run_job(qid, 16'(j.idx), j.desc_addr, j.cpl_addr);
    r.phase = j.cpl_phase;
    ctxs.mode_use[c]  = modes;
    ctxs.installed[c] = inst;
    ctxs.key_size[c]  = size;
    ctxs.key[c]       = key;
    ctxs.policy[c]    = pol;
    ctxs.ctx_err[c]   = err;
    return r;
  endfunction

  // The context's state now (every answered operation applied), as the base version
  function key_version_t current_version(bit [7:0] ctx);
    key_version_t v;
    v.state.installed = ctxs.installed[ctx];
    v.state.key_size  = ctxs.key_size[ctx];
    v.state.key       = ctxs.key[ctx];
    v.state.modes     = ctxs.mode_use[ctx];
    v.policy          = ctxs.policy[ctx];
    v.ctx_err         = ctxs.ctx_err[ctx];
    v.req_cycle       = 0;
    v.rsp_cycle       = 0;
    v.serial          = 0;
    return v;
  endfunction

  // Serial of the newest answered version of a context (0: the base)
  function longint unsigned answered_serial(bit [7:0] ctx);
    longint unsigned sn;
    sn = 0;
    if (hist.exists(int'(ctx))) begin
      foreach (hist[int'(ctx)][k])
      if (hist[int'(ctx)][k].rsp_cycle != NotYet) sn = hist[int'(ctx)][k].serial;
    end
    return sn;
  endfunction

  // A job was written to its ring slot (before the doorbell): predicted with the context's
  // answered state (cands[0], which the tests use as the job's expected outcome)
  function void add(jice_job j);
    jice_ref_result r;
    int unsigned    after_op;
    j.cands.delete();
    j.key_size = ctxs.key_size[j.desc.ctx];
    r = predict_with(j, 8'(j.q), current_version(j.desc.ctx));
    j.cands.push_back(r);
    if (j.has_intent) begin
      if (r.status != j.intent_status || (r.status == jice_ref_spec::ST_MALFORMED
          && r.detail != j.intent_detail)) begin
        jice_env_report::error($sformatf(
                               {
                                 "test and model disagree on %s: test means %s/%s, ",
                                 "model predicts %s/%s"
                               },
                               j.sprint(),
                               j.intent_status.name(),
                               j.intent_detail.name(),
                               r.status.name(),
                               r.detail.name()
                               ));
      end
    end
    pending[j.q].push_back(j);
    post_serial[j.q].push_back(answered_serial(j.desc.ctx));
    after_op = OpNone;
    if (!in_progress(j.desc.ctx) && last_op.exists(int'(j.desc.ctx))) begin
      after_op = last_op[int'(j.desc.ctx)];
    end
    post_after[j.q].push_back(after_op);
    posted++;
    jice_env_report::debug($sformatf("post %s idx %0d: %s", j.sprint(), j.idx, r.sprint()));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Key-load operations
  // ---------------------------------------------------------------------------------------------
  // A new version of ctx, written between now and the operation's response
  function void push_version(bit [7:0] ctx, jice_key_state_t s, jice_ref_spec::policy_t pol,
                             longint unsigned sn);
    key_version_t v;
    if (!hist.exists(int'(ctx))) hist[int'(ctx)].push_back(current_version(ctx));
    v.state     = s;
    v.policy    = pol;
    v.ctx_err   = 1'b0;
    v.req_cycle = slv.now;
    v.rsp_cycle = NotYet;
    v.serial    = sn;
    hist[int'(ctx)].push_back(v);
  endfunction

  // An accepted key-load operation is about to be offered (call it in request order, while the
  // port's request lock is held): s and pol are the state it leaves (zero for a zeroize). Returns
  // the operation's serial for key_op_end.
  function longint unsigned key_op_begin(jice_kl_op_e op, bit [7:0] ctx, jice_key_state_t s,
                                         jice_ref_spec::policy_t pol);
    key_op_t o;
    serials++;
    o.op      = op;
    o.ctx     = ctx;
    o.state   = s;
    o.policy  = pol;
    o.traffic = outstanding() != 0;
    key_ops[serials] = o;
    if (op == KL_ZERO_ALL) begin
      for (int unsigned c = 0; c < SpecNumContexts; c++) push_version(8'(c), s, pol, serials);
    end else begin
      push_version(ctx, s, pol, serials);
    end
    return serials;
  endfunction

  // Forget the versions of a context that no pending job can see any more
  function void prune(bit [7:0] ctx);
    if (!hist.exists(int'(ctx))) return;
    foreach (hist[int'(ctx)][k]) if (hist[int'(ctx)][k].rsp_cycle == NotYet) return;
    if (outstanding_ctx(ctx) == 0) hist.delete(int'(ctx));
  endfunction

  function void answer_version(bit [7:0] ctx, longint unsigned sn);
    if (!hist.exists(int'(ctx))) return;
    foreach (hist[int'(ctx)][k]) begin
      if (hist[int'(ctx)][k].serial == sn) hist[int'(ctx)][k].rsp_cycle = slv.now;
    end
  endfunction

  // The operation's response was taken: its state holds for every job posted from now on
  function void key_op_end(longint unsigned sn);
    key_op_t o;
    if (!key_ops.exists(sn)) begin
      jice_env_report::error($sformatf("scoreboard: key-load operation %0d never began", sn));
      return;
    end
    o = key_ops[sn];
    key_ops.delete(sn);
    if (o.op == KL_ZERO_ALL) begin
      for (int unsigned c = 0; c < SpecNumContexts; c++) begin
        answer_version(8'(c), sn);
        apply_state(8'(c), o.state, o.policy);
        prune(8'(c));
      end
    end else begin
      answer_version(o.ctx, sn);
      apply_state(o.ctx, o.state, o.policy);
      prune(o.ctx);
    end
    if (cov != null && o.traffic) cov.sample_key_op(o.op, o.state.key_size);
  endfunction

  // A key-load operation of ctx was requested and not yet answered
  function bit in_progress(bit [7:0] ctx);
    if (!hist.exists(int'(ctx))) return 1'b0;
    foreach (hist[int'(ctx)][k]) if (hist[int'(ctx)][k].rsp_cycle == NotYet) return 1'b1;
    return 1'b0;
  endfunction

  function void apply_state(bit [7:0] ctx, jice_key_state_t s, jice_ref_spec::policy_t pol);
    last_op[int'(ctx)]  = s.installed ? OpInstall : OpZeroize;
    ctxs.installed[ctx] = s.installed;
    ctxs.key_size[ctx]  = s.key_size;
    ctxs.key[ctx]       = s.key;
    ctxs.mode_use[ctx]  = s.modes;
    ctxs.policy[ctx]    = pol;
    ctxs.ctx_err[ctx]   = 1'b0;
  endfunction

  // The key word of ctx got (err = 1) or lost an uncorrectable ECC error now, outside any
  // key-load operation (error injection): a version of the present state with the flag, written
  // in this cycle
  function void set_ctx_err(bit [7:0] ctx, bit err);
    key_version_t v;
    if (!hist.exists(int'(ctx))) hist[int'(ctx)].push_back(current_version(ctx));
    v           = current_version(ctx);
    v.ctx_err   = err;
    v.req_cycle = slv.now;
    v.rsp_cycle = slv.now;
    v.serial    = ++serials;
    hist[int'(ctx)].push_back(v);
    ctxs.ctx_err[ctx] = err;
  endfunction

  // Outcomes of the versions a job's context read may have returned: the read lies after the
  // posting and before read_by (the job's first output or tag write, else its completion record
  // write); version k is written after its request and is replaced by version k + 1 no later
  // than that one's response
  function void admitted(jice_job j, int unsigned q, longint unsigned ps, longint unsigned read_by,
                         ref jice_ref_result outs[$], ref longint unsigned sns[$],
                         output bit cut_req, output bit cut_rsp);
    int unsigned c;
    int unsigned n;
    outs.delete();
    sns.delete();
    cut_req = 1'b0;
    cut_rsp = 1'b0;
    c = int'(j.desc.ctx);
    if (!hist.exists(c)) begin
      outs.push_back(j.cands[0]);
      sns.push_back(ps);
      return;
    end
    n = hist[c].size();
    for (int unsigned k = 0; k < n; k++) begin
      key_version_t v;
      bit           after_req;
      bit           before_next;
      v = hist[c][k];
      after_req   = (v.serial == 0) || (v.req_cycle < read_by);
      before_next = (k + 1 == n) || (hist[c][k+1].rsp_cycle > j.post_cycle);
      if (after_req && before_next) begin
        outs.push_back((v.serial == ps) ? j.cands[0] : predict_with(j, 8'(q), v));
        sns.push_back(v.serial);
      end
      if (!after_req) cut_req = 1'b1;
      if (!before_next) cut_rsp = 1'b1;
    end
    if (outs.size() < n) narrowed++;
    if (cut_req) cut_by_request++;
    if (cut_rsp) cut_by_response++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one completion
  // ---------------------------------------------------------------------------------------------
  function bit record_ok(jice_ref_result r, const ref jice_ref_bytes_t rec, input bit report,
                         string what);
    jice_ref_bytes_t exp;
    bit              ok;
    ok = 1'b1;
    if (r.cpl_err) begin
      // the record write failed: the slot keeps its old content
      ok = is_stale(rec, r.phase);
      if (!ok && report) begin
        jice_env_report::error($sformatf(
                               {
                                 "%s: completion write had an error response ",
                                 "but the slot changed: %s"
                               },
                               what,
                               jice_ref_util::to_hex(
                                 rec
                               )
                               ));
      end
      return ok;
    end
    exp = r.cpl_bytes();
    foreach (exp[i]) begin
      if (r.cpl_byte_known(i) && rec[i] != exp[i]) ok = 1'b0;
    end
    if (!ok && report) begin
      jice_env_report::error($sformatf(
                             "%s: completion record %s, expected %s (%s)",
                             what,
                             jice_ref_util::to_hex(
                               rec
                             ),
                             jice_ref_util::to_hex(
                               exp
                             ),
                             r.sprint()
                             ));
    end
    return ok;
  endfunction

  function bit data_ok(jice_job j, jice_ref_result r, input bit report, string what);
    bit          ok;
    int unsigned ofs;
    ok = 1'b1;
    if (r.out_defined) begin
      ofs = 0;
      foreach (r.out_addr[s]) begin
        for (int unsigned i = 0; i < r.out_len[s]; i++) begin
          bit [7:0] got;
          got = mem.read_byte(r.out_addr[s] + i);
          if (got != r.out_bytes[ofs+i]) begin
            if (ok && report) begin
              jice_env_report::error($sformatf(
                                     {
                                       "%s: output byte %0d (segment %0d at 0x%0h) ",
                                       "is %02h, expected %02h"
                                     },
                                     what,
                                     ofs + i,
                                     s,
                                     r.out_addr[s] + i,
                                     got,
                                     r.out_bytes[ofs+i]
                                     ));
            end
            ok = 1'b0;
          end
        end
        ofs += r.out_len[s];
      end
    end
    if (r.tag_write) begin
      jice_ref_bytes_t got;
      got = mem.read_bytes(j.tag_addr, r.tag_bytes.size());
      if (!jice_ref_util::bytes_equal(got, r.tag_bytes)) begin
        if (report) begin
          jice_env_report::error($sformatf(
                                 "%s: tag %s, expected %s",
                                 what,
                                 jice_ref_util::to_hex(
                                   got
                                 ),
                                 jice_ref_util::to_hex(
                                   r.tag_bytes
                                 )
                                 ));
        end
        ok = 1'b0;
      end
    end else if (r.tag_unchanged()) begin
      jice_ref_bytes_t got;
      got = mem.read_bytes(j.tag_addr, j.tag_init.size());
      if (!jice_ref_util::bytes_equal(got, j.tag_init)) begin
        if (report) begin
          jice_env_report::error($sformatf(
                                 "%s (%s): tag buffer changed to %s from %s",
                                 what,
                                 r.status.name(),
                                 jice_ref_util::to_hex(
                                   got
                                 ),
                                 jice_ref_util::to_hex(
                                   j.tag_init
                                 )
                                 ));
        end
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // The writes of a job's completion record, and the cycle the first of them started (the
  // present cycle when none was seen)
  function longint unsigned take_record(jice_job j, ref jice_axi_wr_rec cpl_w[$]);
    longint unsigned cpl_start;
    slv.take_writes(j.cpl_addr, j.cpl_addr + jice_ref_spec::CplBytes, cpl_w);
    if (cpl_w.size() == 0) return slv.now;
    cpl_start = cpl_w[0].aw_cycle;
    foreach (cpl_w[k]) begin
      if (cpl_w[k].aw_cycle < cpl_start) cpl_start = cpl_w[k].aw_cycle;
      if (cpl_w[k].w_first < cpl_start) cpl_start = cpl_w[k].w_first;
    end
    return cpl_start;
  endfunction

  // The output and tag writes of a job (taken from the bus log), and the earliest cycle any of
  // them started (limit when there was none): a write of output or tag carries crypto work, so
  // the job's context read lies before it
  function longint unsigned take_job_writes(jice_job j, longint unsigned limit,
                                            ref jice_axi_wr_rec data_w[$],
                                            ref jice_axi_wr_rec tag_w[$]);
    longint unsigned first;
    data_w.delete();
    tag_w.delete();
    foreach (j.out_bufs[b]) begin
      if (j.out_bufs[b].len != 0) begin
        slv.take_writes(j.out_bufs[b].addr, j.out_bufs[b].addr + j.out_bufs[b].len, data_w);
      end
    end
    if (j.tag_len != 0) slv.take_writes(j.tag_addr, j.tag_addr + j.tag_len, tag_w);
    first = limit;
    foreach (data_w[k]) begin
      if (data_w[k].aw_cycle < first) first = data_w[k].aw_cycle;
      if (data_w[k].w_first < first) first = data_w[k].w_first;
    end
    foreach (tag_w[k]) begin
      if (tag_w[k].aw_cycle < first) first = tag_w[k].aw_cycle;
      if (tag_w[k].w_first < first) first = tag_w[k].w_first;
    end
    return first;
  endfunction

  // Guards, and write responses of data and tag before the completion record write
  function void common_checks(jice_job j, jice_ref_result r, string what,
                              const ref jice_axi_wr_rec cpl_w[$], input longint unsigned cpl_start,
                              ref jice_axi_wr_rec data_w[$], ref jice_axi_wr_rec tag_w[$]);
    longint unsigned bad;
    foreach (j.bufs[b]) begin
      int unsigned n;
      guards++;
      n = alloc.guard_damage(j.bufs[b].addr, j.bufs[b].len, bad);
      if (n != 0) begin
        jice_env_report::error($sformatf(
                               "%s: %0d guard bytes changed around buffer 0x%0h+%0d (first 0x%0h)",
                               what,
                               n,
                               j.bufs[b].addr,
                               j.bufs[b].len,
                               bad
                               ));
      end
    end
    perf_output(data_w);
    if (tag_w.size() != 0 && data_w.size() != 0) begin
      longint unsigned last_w;
      last_w = 0;
      foreach (data_w[k]) if (data_w[k].w_last > last_w) last_w = data_w[k].w_last;
      tag_after_out.push_back(longint'(tag_w[0].aw_cycle) - longint'(last_w));
    end
    foreach (tag_w[k]) data_w.push_back(tag_w[k]);
    if (cpl_w.size() == 0) begin
      jice_env_report::error($sformatf("%s: no completion record write seen", what));
      return;
    end
    cpl_cycles.push_back(cpl_start);
    foreach (data_w[k]) begin
      ordered++;
      if (!data_w[k].b_done || data_w[k].b_cycle >= cpl_start) begin
        jice_env_report::error($sformatf(
                               {
                                 "%s: completion write (cycle %0d) before the write ",
                                 "response of data at 0x%0h (B %s %0d)"
                               },
                               what,
                               cpl_start,
                               data_w[k].addr,
                               jice_env_report::pick(
                                 data_w[k].b_done, "at", "not yet, now"
                               ),
                               data_w[k].b_done ? data_w[k].b_cycle : slv.now
                               ));
      end
    end
  endfunction

  // The completion record rec was read for descriptor idx of queue q
  function void check(int unsigned q, bit [15:0] idx, jice_ref_bytes_t rec);
    jice_job         j;
    jice_ref_result  r;
    jice_ref_result  outs[$];
    longint unsigned sns[$];
    jice_axi_wr_rec  cpl_w[$];
    jice_axi_wr_rec  data_w[$];
    jice_axi_wr_rec  tag_w[$];
    longint unsigned cpl_start;
    longint unsigned read_by;
    longint unsigned ps;
    bit              cut_req;
    bit              cut_rsp;
    int unsigned     after_op;
    string           what;
    int              match;
    bit              differ;
    int unsigned     errs_before;
    if (pending[q].size() == 0) begin
      jice_env_report::error($sformatf(
                             "completion of queue %0d index %0d without a posted job", q, idx));
      return;
    end
    j  = pending[q].pop_front();
    ps = post_serial[q].pop_front();
    after_op = post_after[q].pop_front();
    what = $sformatf("%s (q %0d idx %0d)", j.sprint(), q, j.idx);
    errs_before = jice_env_report::errors;
    if (16'(j.idx) != idx) begin
      jice_env_report::error($sformatf("%s: completion for index %0d out of order", what, idx));
    end
    cpl_start = take_record(j, cpl_w);
    read_by   = take_job_writes(j, cpl_start, data_w, tag_w);
    admitted(j, q, ps, read_by, outs, sns, cut_req, cut_rsp);
    // the first admitted outcome that matches completely
    match = -1;
    foreach (outs[c]) begin
      if (match < 0 && record_ok(outs[c], rec, 1'b0, what) && data_ok(j, outs[c], 1'b0, what))
        match = c;
    end
    differ = 1'b0;
    foreach (outs[c]) begin
      if (!outcome_equal(outs[c], outs[0])) differ = 1'b1;
    end
    if (differ) begin
      ambiguous++;
      if (match == 0) took_older++;
      else if (match > 0) took_newer++;
    end
    if (match < 0) begin
      if (outs.size() > 1) begin
        jice_env_report::error($sformatf(
                               "%s: matches none of the %0d key versions it may have read %s",
                               what,
                               outs.size(),
                               "(a mix of keys, or a version outside its window?)"
                               ));
      end
      // report the differences against the last outcome whose record matches, else the first
      match = 0;
      foreach (outs[c]) if (record_ok(outs[c], rec, 1'b0, what)) match = c;
      r = outs[match];
      void'(record_ok(r, rec, 1'b1, what));
      void'(data_ok(j, r, 1'b1, what));
    end
    r = outs[match];
    if (hist.exists(int'(j.desc.ctx))) begin
      foreach (hist[int'(j.desc.ctx)][k]) begin
        if (hist[int'(j.desc.ctx)][k].serial == sns[match]) begin
          j.key_size = hist[int'(j.desc.ctx)][k].state.key_size;
        end
      end
    end
    // a job posted after an operation's response that used the state the operation left (the
    // new key in the cipher, or no key)
    if (sns[match] == ps && jice_env_report::errors == errs_before) begin
      if (after_op == OpInstall && (r.status == jice_ref_spec::ST_OK ||
                                    r.status == jice_ref_spec::ST_AUTH_FAIL)) begin
        new_after_install++;
      end
      if (after_op == OpZeroize && r.status == jice_ref_spec::ST_NO_KEY) no_key_after_zeroize++;
    end
    common_checks(j, r, what, cpl_w, cpl_start, data_w, tag_w);
    if (jice_env_report::errors != errs_before) failed++;
    checked++;
    if (!status_count.exists(int'(r.status))) status_count[int'(r.status)] = 0;
    status_count[int'(r.status)]++;
    // interrupt bits this completion must raise (IRQ_STATUS layout)
    if (r.cpl_err) begin
      // the failed record write counts as an error (ERR_INFO reports ST_WR_ERR)
      irq_open[q]        = 1'b1;
      exp_irq[IrqErrBit] = 1'b1;
    end else begin
      if (r.status == jice_ref_spec::ST_DESC_RD_ERR) irq_open[q] = 1'b1;
      else if (r.irq) exp_irq[q] = 1'b1;
      if (r.status == jice_ref_spec::ST_AUTH_FAIL) exp_irq[IrqAuthBit] = 1'b1;
      else if (r.status != jice_ref_spec::ST_OK) exp_irq[IrqErrBit] = 1'b1;
    end
    if (cov != null) cov.sample_job(j, r, rec);
    jice_env_report::debug($sformatf("checked %s: %s", what, r.sprint()));
    j.release_job(mem);
    prune(j.desc.ctx);
  endfunction

  // Two outcomes that no completion can tell apart
  static function bit outcome_equal(jice_ref_result a, jice_ref_result b);
    if (a.status != b.status || a.detail != b.detail || a.tag_write != b.tag_write) return 1'b0;
    if (a.out_defined != b.out_defined) return 1'b0;
    if (a.out_defined && !jice_ref_util::bytes_equal(a.out_bytes, b.out_bytes)) return 1'b0;
    return !a.tag_write || jice_ref_util::bytes_equal(a.tag_bytes, b.tag_bytes);
  endfunction

  // A job that a queue flush dropped before the engine took it: it must have left no trace (no
  // output, no tag, guards intact, its completion slot untouched)
  function void check_dropped(int unsigned q, jice_job j);
    string           what;
    jice_axi_wr_rec  w[$];
    longint unsigned bad;
    jice_ref_bytes_t tag_now;
    what = $sformatf("%s (q %0d idx %0d, dropped by a flush)", j.sprint(), q, j.idx);

    if (pending[q].size() == 0 || pending[q][0] != j) begin
      jice_env_report::error($sformatf("%s: not the oldest job of its queue", what));
      return;
    end
    void'(pending[q].pop_front());
    void'(post_serial[q].pop_front());
    void'(post_after[q].pop_front());
    foreach (j.out_bufs[b]) begin
      for (int unsigned i = 0; i < j.out_bufs[b].len; i++) begin
        if (mem.read_byte(j.out_bufs[b].addr + i) != jice_job::OutFill) begin
          jice_env_report::error($sformatf(
                                 "%s: output byte at 0x%0h written", what, j.out_bufs[b].addr + i));
          break;
        end
      end
      if (j.out_bufs[b].len != 0) begin
        slv.take_writes(j.out_bufs[b].addr, j.out_bufs[b].addr + j.out_bufs[b].len, w);
      end
    end
    tag_now = mem.read_bytes(j.tag_addr, j.tag_init.size());
    if (!jice_ref_util::bytes_equal(j.tag_init, tag_now)) begin
      jice_env_report::error($sformatf("%s: tag buffer written", what));
    end
    foreach (j.bufs[b]) begin
      if (alloc.guard_damage(j.bufs[b].addr, j.bufs[b].len, bad) != 0) begin
        jice_env_report::error($sformatf("%s: guard bytes changed at 0x%0h", what, bad));
      end
    end
    slv.take_writes(j.cpl_addr, j.cpl_addr + jice_ref_spec::CplBytes, w);
    if (w.size() != 0) jice_env_report::error($sformatf("%s: writes to its buffers or slot", what));
    checked++;
    dropped++;
    j.release_job(mem);
    prune(j.desc.ctx);
  endfunction

  // Forget every job in flight (after a reset)
  function void drop_all();
    foreach (pending[i]) begin
      foreach (pending[i][k]) pending[i][k].release_job(mem);
      pending[i].delete();
      post_serial[i].delete();
      post_after[i].delete();
    end
    hist.delete();
    key_ops.delete();
    last_op.delete();
    exp_irq  = '0;
    irq_open = '0;
  endfunction

  function void report();
    string s;
    s = "";
    foreach (status_count[k]) begin
      jice_ref_spec::status_e st;
      st = jice_ref_spec::status_e'(k);
      s  = {s, $sformatf(" %s=%0d", st.name(), status_count[k])};
    end
    jice_env_report::info(
      $sformatf(
      "scoreboard: %0d posted, %0d checked, %0d with errors;%s", posted, checked, failed, s));
    s = $sformatf({"scoreboard: %0d jobs between a key-load request and its response ",
                   "(%0d took the older version, %0d a newer one), %0d with versions cut by ",
                   "the timeline, %0d dropped by flushes"}, ambiguous, took_older, took_newer,
                  narrowed, dropped);
    s = {s, $sformatf(", %0d buffers guard-checked, %0d write bursts acknowledged before", guards,
                      ordered)};
    jice_env_report::info({s, " their completion record"});
    jice_env_report::info($sformatf(
                          {
                            "scoreboard: key versions cut for %0d jobs written before a ",
                            "request and %0d posted after a response; %0d jobs posted after ",
                            "an install's response ran with its key, %0d posted after a ",
                            "zeroize's response ended ST_NO_KEY"
                          },
                          cut_by_request,
                          cut_by_response,
                          new_after_install,
                          no_key_after_zeroize
                          ));
    if (outstanding() != 0) begin
      jice_env_report::error($sformatf("%0d jobs never completed", outstanding()));
    end
  endfunction

endclass : jice_scoreboard
