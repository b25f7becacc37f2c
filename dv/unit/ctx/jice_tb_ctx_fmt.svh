// Formatter stand-in of the context store test: job tags, context reads and their responses,
// and the tag vector of the install interlock, written from the interface contract of
// doc/ctx.rst ("Install interlock timing"): bit t of ctx_busy_tags in cycle X is set when tag
// t's context read was taken before X, the tag was not released before X, and in cycle X - 1
// ctx_busy_all was set or the tag's context equalled ctx_busy_query (a registered compare).
// A job allocates the lowest free tag, presents its read from the next cycle on (in allocation
// order, the read stable until taken), takes its response with random backpressure, holds its
// tag for a random time and releases it (one release per cycle). Each response is checked
// against the versions the model allows for the read's cycle and must equal one of them whole;
// the job keeps the version it got, for the interlock checks of the key-load agent. A context
// the test gave an uncorrectable key word (doc/ctx.rst, "ECC") must answer with a record that has
// ecc_error set and nothing else, and a zero policy. read_script queues directed jobs.
class jice_tb_ctx_fmt;

  typedef struct {
    bit                 busy;      // tag allocated
    int unsigned        ctx;
    longint             rd_cycle;  // context read taken, -1 before
    bit                 got;       // response taken
    jice_tb_ctx_version ver;       // the version it returned
    longint             release_at;
  } tag_t;

  // A finished job: its context, the version it used, the cycles of its read and its release
  typedef struct {
    int unsigned ctx;
    int unsigned idx;
    longint      rd_cycle;
    longint      done;
  } done_t;

  localparam int unsigned HistoryMax = 4096;

  virtual jice_tb_ctx_if vif;
  done_t history[$];
  jice_tb_ctx_model model;
  tag_t tags[MaxJobs];
  int unsigned req_q[$];  // tags whose read is not yet taken, in order
  int unsigned rd_q[$];  // tags whose read is taken, response pending
  bit [MaxJobs-1:0] read_q;
  bit [MaxJobs-1:0] match_q;
  // Traffic
  bit enable = 1'b0;
  int unsigned alloc_pct = 50;
  int unsigned ready_pct = 70;
  int unsigned hold_max = 40;
  int unsigned long_pct = 3;  // jobs held up to long_max cycles
  int unsigned long_max = 600;
  int unsigned hot[$];  // contexts to read; all when empty
  int unsigned read_script[$];  // directed jobs, one context each, allocated even when disabled
  // Statistics
  longint unsigned n_reads = 0;
  longint unsigned n_two_ver = 0;  // reads with two allowed versions
  longint unsigned n_new_in_window = 0;  // of those, reads that returned the new version
  longint unsigned n_ecc_record = 0;  // records of an uncorrectable key word

  function new(virtual jice_tb_ctx_if vif_i, jice_tb_ctx_model model_i);
    vif   = vif_i;
    model = model_i;
    reset();
  endfunction

  function void reset();
    foreach (tags[i]) begin
      tags[i].busy     = 1'b0;
      tags[i].rd_cycle = -1;
      tags[i].got      = 1'b0;
      tags[i].ver      = null;
    end
    req_q.delete();
    rd_q.delete();
    read_q  = '0;
    match_q = '0;
  endfunction

  function int unsigned pick_ctx();
    if (hot.size() == 0) return $urandom_range(NumContexts - 1);
    return hot[$urandom_range(hot.size()-1)];
  endfunction

  function bit idle();
    foreach (tags[i]) if (tags[i].busy) return 1'b0;
    return read_script.size() == 0;
  endfunction

  // Rising edge: the handshakes and the tag events of cycle t
  function void sample (longint t);
    bit [MaxJobs-1:0] read_d;
    bit [MaxJobs-1:0] match_d;
    bit               released;
    read_d = read_q;
    if (vif.ctx_req_valid && vif.ctx_req_ready) begin
      int unsigned tg;
      tg = req_q.pop_front();
      if (vif.ctx_req != CtxIdxWidth'(tags[tg].ctx)) begin
        jice_tb_report::fail("formatter stand-in: request context changed while waiting");
      end
      tags[tg].rd_cycle = t;
      read_d[tg]        = 1'b1;
      rd_q.push_back(tg);
      n_reads++;
    end
    if (vif.ctx_rsp_valid && vif.ctx_rsp_ready) begin
      check_rsp(t);
    end
    // Release of one job whose time has come
    released = 1'b0;
    foreach (tags[i]) begin
      if (!released && tags[i].busy && tags[i].got && tags[i].release_at <= t) begin
        release_job(i, t);
        read_d[i] = 1'b0;
        released  = 1'b1;
      end
    end
    // Allocation of a new job (its read is presented from the next cycle)
    if ((read_script.size() != 0) || (enable && ($urandom_range(99) < alloc_pct))) begin
      for (int unsigned i = 0; i < MaxJobs; i++) begin
        if (!tags[i].busy) begin
          tags[i].busy     = 1'b1;
          tags[i].ctx      = (read_script.size() != 0) ? read_script.pop_front() : pick_ctx();
          tags[i].rd_cycle = -1;
          tags[i].got      = 1'b0;
          tags[i].ver      = null;
          req_q.push_back(i);
          break;
        end
      end
    end
    // The registered compare of cycle t against the query of cycle t
    foreach (tags[i]) begin
      match_d[i] = vif.busy_all || (CtxIdxWidth'(tags[i].ctx) == vif.busy_query);
    end
    read_q  = read_d;
    match_q = match_d;
  endfunction

  function void check_rsp(longint t);
    int unsigned        tg;
    jice_tb_ctx_version vs[$];
    bit                 hit;
    if (rd_q.size() == 0) begin
      jice_tb_report::fail("formatter stand-in: context response without a read");
      return;
    end
    tg = rd_q.pop_front();
    if (model.key_bad[tags[tg].ctx]) begin
      jice_ctx_t exp;
      exp           = '0;
      exp.ecc_error = 1'b1;
      if (vif.ctx_rsp != exp || vif.ctx_rsp_policy != '0) begin
        jice_tb_report::fail($sformatf(
                             {
                               "context read of ctx %0d (uncorrectable key word): the record is ",
                               "not ecc_error alone (ecc_error %0d installed %0d key %064h)"
                             },
                             tags[tg].ctx,
                             vif.ctx_rsp.ecc_error,
                             vif.ctx_rsp.installed,
                             vif.ctx_rsp.key
                             ));
      end
      n_ecc_record++;
      tags[tg].ver        = null;
      tags[tg].got        = 1'b1;
      tags[tg].release_at = t + $urandom_range(hold_max);
      return;
    end
    model.allowed(tags[tg].ctx, tags[tg].rd_cycle, vs);
    hit = 1'b0;
    if (vs.size() == 2) n_two_ver++;
    for (int i = vs.size() - 1; i >= 0 && !hit; i--) begin
      if (vif.ctx_rsp == vs[i].record() && vif.ctx_rsp_policy == vs[i].policy) begin
        hit         = 1'b1;
        tags[tg].ver = vs[i];
        if (vs.size() == 2 && i == 1) n_new_in_window++;
      end
    end
    if (!hit) begin
      jice_tb_report::fail($sformatf(
                           {
                             "context read of ctx %0d taken in cycle %0d: response matches none ",
                             "of %0d allowed versions (newest %s; key %064h, got installed %0d ",
                             "key %064h)"
                           },
                           tags[tg].ctx,
                           tags[tg].rd_cycle,
                           vs.size(),
                           vs[$].name(),
                           vs[$].key,
                           vif.ctx_rsp.installed,
                           vif.ctx_rsp.key
                           ));
      tags[tg].ver = vs[$];
    end
    tags[tg].got = 1'b1;
    if ($urandom_range(99) < long_pct) begin
      tags[tg].release_at = t + $urandom_range(long_max);
    end else begin
      tags[tg].release_at = t + $urandom_range(hold_max);
    end
  endfunction

  // A job ends: no key-load operation may have answered while it held a version older than
  // that operation's (the interlock); the release joins the history of its version
  function void release_job(int unsigned i, longint t);
    jice_tb_ctx_version nv;
    done_t              d;
    if (tags[i].ver != null) begin
      if (tags[i].ver.idx + 1 < model.versions[tags[i].ctx].size()) begin
        nv = model.versions[tags[i].ctx][tags[i].ver.idx+1];
        if (nv.respond >= 0 && nv.respond <= t) begin
          jice_tb_report::fail($sformatf(
                               {
                                 "interlock: the operation of %s answered in cycle %0d while a ",
                                 "job with %s (read in cycle %0d) ran until cycle %0d"
                               },
                               nv.name(),
                               nv.respond,
                               tags[i].ver.name(),
                               tags[i].rd_cycle,
                               t
                               ));
        end
      end
      d.ctx      = tags[i].ctx;
      d.idx      = tags[i].ver.idx;
      d.rd_cycle = tags[i].rd_cycle;
      d.done     = t;
      history.push_back(d);
      if (history.size() > HistoryMax) void'(history.pop_front());
    end
    tags[i].busy = 1'b0;
    tags[i].got  = 1'b0;
  endfunction

  // Latest release of a job of context c (any context: c < 0) that either got a version older
  // than idx or read in or before cycle rd_by (-1 when none)
  function longint last_release(int c, int unsigned idx, longint rd_by);
    longint r;
    r = -1;
    foreach (history[i]) begin
      if ((c < 0 || history[i].ctx == c) &&
          (history[i].idx < idx || history[i].rd_cycle <= rd_by) && history[i].done > r) begin
        r = history[i].done;
      end
    end
    return r;
  endfunction

  // Falling edge: the request at the head, the response ready and the tag vector
  function void drive(longint t);
    vif.ctx_req_valid <= (req_q.size() != 0);
    vif.ctx_req       <= (req_q.size() != 0) ? CtxIdxWidth'(tags[req_q[0]].ctx) : '0;
    vif.ctx_rsp_ready <= ($urandom_range(99) < ready_pct);
    vif.busy_tags     <= read_q & match_q;
  endfunction

endclass : jice_tb_ctx_fmt
