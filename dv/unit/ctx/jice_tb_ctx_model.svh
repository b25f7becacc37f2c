// Versions of every context over time, from the key-load operations the test made (doc/ctx.rst,
// "Key-load operations"). A read taken in cycle t of context c (formatter context read or
// inline frame start) may return: the newest version whose operation was taken before t, if
// that operation had responded by t; otherwise that version or the one before it (the write
// falls between request and response). Never a mix: each read returns one version whole.
// The ECC flags mark a context whose key word (key_bad) or PN word (pn_bad) the test has given
// an uncorrectable error (doc/ctx.rst, "ECC"); the next key-load write of the context clears
// them. zero_all_t holds the request cycles of the zeroize-all operations taken.
class jice_tb_ctx_model;

  jice_tb_ctx_version        versions  [NumContexts] [$];
  bit                        key_bad   [NumContexts];
  bit                        pn_bad    [NumContexts];
  longint                    zero_all_t[          $];
  // PN threshold events (doc/ctx.rst, "PN threshold events"): the thresholds the test drives
  // and the events expected, by context and version, not yet reported
  bit                 [31:0] pn_thresh                    = SpecPnThreshReset;
  bit                 [63:0] xpn_thresh                   = SpecXpnThreshReset;
  typedef struct {
    int unsigned ctx;
    int unsigned idx;
  } event_t;
  event_t          events  [$];
  longint unsigned n_events     = 0;

  function new();
    reset();
  endfunction

  // Reset: every context at its zero version
  function void reset();
    zero_all_t.delete();
    events.delete();
    for (int unsigned c = 0; c < NumContexts; c++) begin
      jice_tb_ctx_version v;
      key_bad[c] = 1'b0;
      pn_bad[c]  = 1'b0;
      versions[c].delete();
      v         = new(c, 0, -2);
      v.respond = -1;
      versions[c].push_back(v);
    end
  endfunction

  // A PN of version v that reaches its suite's threshold raises the version's one event
  function void thr_check(jice_tb_ctx_version v, bit [64:0] pn);
    event_t e;
    if (!v.installed || v.warned) return;
    if (v.xpn ? (pn < 65'(xpn_thresh)) : (pn < 65'(pn_thresh))) return;
    v.warned = 1'b1;
    e.ctx    = v.ctx;
    e.idx    = v.idx;
    events.push_back(e);
  endfunction

  // The store reported context c: an expected event of c, of any of its versions
  function bit event_seen(int unsigned c);
    foreach (events[i]) begin
      if (events[i].ctx == c) begin
        events.delete(i);
        n_events++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Events of current versions not reported (those of replaced versions may be dropped: an
  // install or zeroize clears the context's pending event)
  function int unsigned events_missing();
    int unsigned n;
    event_t      keep[$];
    n = 0;
    foreach (events[i]) begin
      if (events[i].idx == current(events[i].ctx).idx) begin
        n++;
        keep.push_back(events[i]);
      end
    end
    events = keep;
    return n;
  endfunction

  function jice_tb_ctx_version current(int unsigned c);
    return versions[c][$];
  endfunction

  // A key-load operation taken in cycle t: install or zeroize one context (a new version)
  function jice_tb_ctx_version add(int unsigned c, longint t);
    jice_tb_ctx_version v;
    key_bad[c] = 1'b0;
    pn_bad[c]  = 1'b0;
    v = new(c, versions[c].size(), t);
    versions[c].push_back(v);
    return v;
  endfunction

  // The versions a read of context c taken in cycle t may return (one or two, newest last)
  function void allowed(int unsigned c, longint t, ref jice_tb_ctx_version vs[$]);
    int i;
    vs.delete();
    i = versions[c].size() - 1;
    while (i > 0 && versions[c][i].accept >= t) i--;
    if (i > 0 && (versions[c][i].respond < 0 || versions[c][i].respond > t)) begin
      vs.push_back(versions[c][i-1]);
    end
    vs.push_back(versions[c][i]);
  endfunction

  // A validated frame whose start was taken in cycle t_start and whose end in cycle t_end
  // crosses a zeroize all (its start before or in the request cycle, its end after it): its
  // frame end fails, as the store keeps no receive state of erased contexts
  function bit crosses_zero_all(longint t_start, longint t_end);
    foreach (zero_all_t[i]) begin
      if (t_start <= zero_all_t[i] && zero_all_t[i] < t_end) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Frame end of a frame that used version v, taken in cycle t: 0 the version is current (the
  // end may update it), 1 a newer version was written for sure (stale), 2 undecided (a newer
  // operation was taken but has not responded: its write may or may not have happened)
  function int unsigned end_staleness(jice_tb_ctx_version v, longint t);
    jice_tb_ctx_version vs[$];
    allowed(v.ctx, t, vs);
    if (vs[$].idx == v.idx) return 0;
    if (vs.size() == 2 && vs[0].idx == v.idx) return 2;
    return 1;
  endfunction

endclass : jice_tb_ctx_model
