// Scoreboard of the look-aside jobs.
//
// add() predicts every posted job with the reference model (jice_ref_engine) from the memory
// image as posted: status, detail, output bytes, tag and completion record. While a key install
// or zeroize of the job's context is in progress, the job may run with the old or the new key
// state, so it gets one predicted outcome per state; it must match one of them completely
// (never a mix of keys). check() takes the completion record the software read for (queue,
// index) and compares, for the matching outcome: the record, the output bytes, the written tag
// or the untouched tag buffer, the guard bytes around every buffer of the job, and that every
// data and tag write of the job got its write response before the completion record was
// written. It also keeps the interrupt status bits that the completions must have raised.
class jice_scoreboard;

  jice_ref_cfg cfg;
  jice_axi_mem mem;
  jice_axi_slave slv;
  jice_mem_alloc alloc;
  jice_ref_ctx_table ctxs;
  jice_ref_engine eng;
  jice_coverage cov;

  jice_job pending[SpecNumQueues][$];
  jice_key_state_t installing[int unsigned][$];  // key states of installs in progress, by ctx

  // Interrupt status bits the completions so far must have set (IRQ_STATUS layout), and bits
  // whose value the specification leaves open (a completion write that failed)
  bit [31:0] exp_irq;
  bit [31:0] irq_open;

  // Statistics
  int unsigned posted;
  int unsigned checked;
  int unsigned failed;
  int unsigned status_count[int unsigned];
  int unsigned ambiguous;  // jobs predicted with more than one key state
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
    ordered    = 0;
    guards     = 0;
    dropped    = 0;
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
  function jice_ref_result predict_with(jice_job j, bit [7:0] qid, jice_key_state_t s);
    jice_ref_result  r;
    bit              inst;
    jice_key_size_e  size;
    bit [255:0]      key;
    int unsigned     c;
    c    = int'(j.desc.ctx) % 256;
    inst = ctxs.installed[c];
    size = ctxs.key_size[c];
    key  = ctxs.key[c];
    ctxs.installed[c] = s.installed;
    ctxs.key_size[c]  = s.key_size;
    ctxs.key[c]       = s.key;
    r = eng.run_job(qid, 16'(j.idx), j.desc_addr, j.cpl_addr);
    ctxs.installed[c] = inst;
    ctxs.key_size[c]  = size;
    ctxs.key[c]       = key;
    return r;
  endfunction

  function jice_key_state_t current_state(bit [7:0] ctx);
    jice_key_state_t s;
    s.installed = ctxs.installed[ctx];
    s.key_size  = ctxs.key_size[ctx];
    s.key       = ctxs.key[ctx];
    return s;
  endfunction

  // A job was written to its ring slot (before the doorbell)
  function void add(jice_job j);
    jice_ref_result r;
    j.cands.delete();
    j.key_size = ctxs.key_size[j.desc.ctx];
    r = predict_with(j, 8'(j.q), current_state(j.desc.ctx));
    j.cands.push_back(r);
    if (installing.exists(int'(j.desc.ctx))) begin
      foreach (installing[int'(j.desc.ctx)][k]) begin
        j.cands.push_back(predict_with(j, 8'(j.q), installing[int'(j.desc.ctx)][k]));
      end
    end
    if (j.has_intent) begin
      if (r.status != j.intent_status || (r.status == ST_MALFORMED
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
    posted++;
    jice_env_report::debug($sformatf("post %s idx %0d: %s", j.sprint(), j.idx, r.sprint()));
  endfunction

  // A key-load request on ctx starts: jobs in flight on ctx may see the new state
  function void install_begin(bit [7:0] ctx, jice_key_state_t s);
    installing[int'(ctx)].push_back(s);
    foreach (pending[i]) begin
      foreach (pending[i][k]) begin
        if (pending[i][k].desc.ctx == ctx) begin
          pending[i][k].cands.push_back(predict_with(pending[i][k], 8'(i), s));
        end
      end
    end
  endfunction

  // The response came: the new state holds for every job posted from now on
  function void install_end(bit [7:0] ctx, jice_key_state_t s, bit ok);
    if (installing.exists(int'(ctx)) && installing[int'(ctx)].size() != 0) begin
      void'(installing[int'(ctx)].pop_front());
      if (installing[int'(ctx)].size() == 0) installing.delete(int'(ctx));
    end
    if (ok) begin
      ctxs.installed[ctx] = s.installed;
      ctxs.key_size[ctx]  = s.key_size;
      ctxs.key[ctx]       = s.key;
    end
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
      foreach (rec[i]) if (rec[i] != StaleFill) ok = 1'b0;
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

  // Guards, and write responses of data and tag before the completion record write
  function void common_checks(jice_job j, jice_ref_result r, string what);
    jice_axi_wr_rec  data_w[$];
    jice_axi_wr_rec  cpl_w[$];
    longint unsigned bad;
    longint unsigned cpl_start;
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
    foreach (j.out_bufs[b]) begin
      if (j.out_bufs[b].len != 0) begin
        slv.take_writes(j.out_bufs[b].addr, j.out_bufs[b].addr + j.out_bufs[b].len, data_w);
      end
    end
    perf_output(data_w);
    if (j.tag_len != 0) begin
      jice_axi_wr_rec tag_w[$];
      slv.take_writes(j.tag_addr, j.tag_addr + j.tag_len, tag_w);
      if (tag_w.size() != 0 && data_w.size() != 0) begin
        longint unsigned last_w;
        last_w = 0;
        foreach (data_w[k]) if (data_w[k].w_last > last_w) last_w = data_w[k].w_last;
        tag_after_out.push_back(longint'(tag_w[0].aw_cycle) - longint'(last_w));
      end
      foreach (tag_w[k]) data_w.push_back(tag_w[k]);
    end
    slv.take_writes(j.cpl_addr, j.cpl_addr + CplBytes, cpl_w);
    if (cpl_w.size() == 0) begin
      jice_env_report::error($sformatf("%s: no completion record write seen", what));
      return;
    end
    cpl_start = cpl_w[0].aw_cycle;
    foreach (cpl_w[k]) begin
      if (cpl_w[k].aw_cycle < cpl_start) cpl_start = cpl_w[k].aw_cycle;
      if (cpl_w[k].w_first < cpl_start) cpl_start = cpl_w[k].w_first;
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
    jice_job        j;
    jice_ref_result r;
    string          what;
    int             match;
    int unsigned    errs_before;
    if (pending[q].size() == 0) begin
      jice_env_report::error($sformatf(
                             "completion of queue %0d index %0d without a posted job", q, idx));
      return;
    end
    j = pending[q].pop_front();
    what = $sformatf("%s (q %0d idx %0d)", j.sprint(), q, j.idx);
    errs_before = jice_env_report::errors;
    if (16'(j.idx) != idx) begin
      jice_env_report::error($sformatf("%s: completion for index %0d out of order", what, idx));
    end
    // the first predicted outcome that matches completely
    match = -1;
    foreach (j.cands[c]) begin
      if (match < 0 && record_ok(j.cands[c], rec, 1'b0, what) && data_ok(j, j.cands[c], 1'b0, what))
        match = c;
    end
    if (j.cands.size() > 1) ambiguous++;
    if (match < 0) begin
      if (j.cands.size() > 1) begin
        jice_env_report::error(
          $sformatf("%s: matches none of the %0d key states (a mix of keys?)", what, j.cands.size()
          ));
      end
      // report the differences against the first outcome whose record matches, else the first
      match = 0;
      foreach (j.cands[c]) if (record_ok(j.cands[c], rec, 1'b0, what)) match = c;
      r = j.cands[match];
      void'(record_ok(r, rec, 1'b1, what));
      void'(data_ok(j, r, 1'b1, what));
    end
    r = j.cands[match];
    common_checks(j, r, what);
    if (jice_env_report::errors != errs_before) failed++;
    checked++;
    if (!status_count.exists(int'(r.status))) status_count[int'(r.status)] = 0;
    status_count[int'(r.status)]++;
    // interrupt bits this completion must raise (IRQ_STATUS layout)
    if (r.cpl_err) begin
      // the failed record write counts as an error (ERR_INFO reports ST_WR_ERR)
      irq_open[q] = 1'b1;
      exp_irq[8]  = 1'b1;
    end else begin
      if (r.status == ST_DESC_RD_ERR) irq_open[q] = 1'b1;
      else if (r.irq) exp_irq[q] = 1'b1;
      if (r.status == ST_AUTH_FAIL) exp_irq[9] = 1'b1;
      else if (r.status != ST_OK) exp_irq[8] = 1'b1;
    end
    if (cov != null) cov.sample_job(j, r);
    jice_env_report::debug($sformatf("checked %s: %s", what, r.sprint()));
    j.release_job(mem);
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
    slv.take_writes(j.cpl_addr, j.cpl_addr + CplBytes, w);
    if (w.size() != 0) jice_env_report::error($sformatf("%s: writes to its buffers or slot", what));
    checked++;
    dropped++;
    j.release_job(mem);
  endfunction

  // Forget every job in flight (after a reset)
  function void drop_all();
    foreach (pending[i]) begin
      foreach (pending[i][k]) pending[i][k].release_job(mem);
      pending[i].delete();
    end
    installing.delete();
    exp_irq  = '0;
    irq_open = '0;
  endfunction

  function void report();
    string s;
    s = "";
    foreach (status_count[k]) begin
      jice_status_e st;
      st = jice_status_e'(k);
      s  = {s, $sformatf(" %s=%0d", st.name(), status_count[k])};
    end
    jice_env_report::info(
      $sformatf(
      "scoreboard: %0d posted, %0d checked, %0d with errors;%s", posted, checked, failed, s));
    s = $sformatf("scoreboard: %0d jobs around key installs, %0d dropped by flushes", ambiguous,
                  dropped);
    s = {s, $sformatf(", %0d buffers guard-checked, %0d write bursts acknowledged before", guards,
                      ordered)};
    jice_env_report::info({s, " their completion record"});
    if (outstanding() != 0) begin
      jice_env_report::error($sformatf("%0d jobs never completed", outstanding()));
    end
  endfunction

endclass : jice_scoreboard
