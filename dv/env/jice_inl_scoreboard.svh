// Scoreboard of the inline stream port.
//
// predict() runs every frame through the reference model (jice_ref_inline) when the test queues
// it, in ingress order, so the model's PN and replay state follow the frames as the port keeps
// them; the expected frame waits in order. egress() takes each frame the sink saw and checks it
// against the oldest expected one: every byte and the length (the null beat only where nothing
// is left), the status word of the last beat (the model's flags, and the frame's context and
// direction from its sideband word, on every frame), and, for a frame with vector values, that the
// model agrees with the vector and the egress with both. Every frame that the source offered
// without a pause of its own must leave without a pause (continuity, inline port specification,
// "Egress"), also when the port held tready low inside it; at a configuration with the iterative
// AES, every such frame up to InlFrameBytes (longer ones may leave with gaps). Per frame it
// records the first-beat latency (first ingress beat to first egress beat) and, for a protected
// frame with its ICV, the cycles from the egress beat of the last payload byte to the beat of the
// last ICV byte. The expected register counters follow the
// frames' flags (register map: INL_PROTECTED, INL_VALIDATED, INL_ICV_FAIL, INL_REPLAY_FAIL,
// INL_ERR).
class jice_inl_scoreboard;

  typedef jice_ref_inline::flags_t flags_t;

  // One measured frame
  typedef struct {
    int unsigned     id;
    bit              dir;
    bit [1:0]        mode;
    jice_key_size_e  key_size;
    int unsigned     bytes;
    flags_t          flags;
    longint unsigned first_latency;  // first ingress beat to first egress beat
    int              icv_gap;  // egress beat of the last payload byte to that of the last ICV
                               // byte; -1 when the frame has no ICV
    longint unsigned icv_after_ingress;  // last ingress beat to the egress beat of the last ICV
                                         // byte (protect with ICV)
    longint unsigned out_first;  // cycles of the first and the last egress beat
    longint unsigned out_last;
    int unsigned     out_beats;  // egress beats of the frame
  } perf_t;

  jice_ref_inline model;
  jice_inl_coverage cov;
  jice_inl_frame exp_q[$];
  int unsigned ctx_open[int unsigned];  // frames of a context queued and not yet out
  bit check_continuity = 1'b1;
  bit keep_perf = 1'b0;  // record perf_t of every frame
  perf_t perf[$];

  // Expected register counters (wrapping)
  bit [31:0] cnt_protected;
  bit [31:0] cnt_validated;
  bit [31:0] cnt_icv_fail;
  bit [31:0] cnt_replay_fail;
  bit [31:0] cnt_err;

  // Statistics
  int unsigned predicted;
  int unsigned checked;
  int unsigned failed;
  int unsigned vec_checked;
  int unsigned continuity_checked;
  int unsigned continuity_stalled;  // of them, frames the port stalled at its ingress
  int unsigned flag_count[8];
  int unsigned good_count;
  longint unsigned egress_bytes;

  function new(jice_ref_inline model, jice_inl_coverage cov);
    this.model = model;
    this.cov   = cov;
    predicted  = 0;
    checked    = 0;
    failed     = 0;
    vec_checked = 0;
    continuity_checked = 0;
    continuity_stalled = 0;
    good_count = 0;
    egress_bytes = 0;
    foreach (flag_count[i]) flag_count[i] = 0;
    clear_counters();
  endfunction

  function void clear_counters();
    cnt_protected   = '0;
    cnt_validated   = '0;
    cnt_icv_fail    = '0;
    cnt_replay_fail = '0;
    cnt_err         = '0;
  endfunction

  function int unsigned outstanding();
    return exp_q.size();
  endfunction

  function int unsigned outstanding_ctx(bit [7:0] ctx);
    return ctx_open.exists(int'(ctx)) ? ctx_open[int'(ctx)] : 0;
  endfunction

  // Predict a frame in ingress order (call it when the frame is queued at the source)
  function void predict(jice_inl_frame f);
    f.key_size  = model.key_size[f.sb.ctx];
    f.exp_flags = model.frame(f.sb, f.ingress, f.exp_egress, f.rx_err, f.keep_err());
    if (f.has_vec) begin
      vec_checked++;
      if (f.exp_flags != f.vec_flags || !jice_ref_util::bytes_equal(
          f.exp_egress, f.vec_egress
        )) begin
        jice_env_report::error($sformatf(
                               "%s: model and vector differ (flags %s / %s, bytes %0d / %0d)",
                               f.sprint(),
                               jice_ref_inline::flags_name(
                                 f.exp_flags
                               ),
                               jice_ref_inline::flags_name(
                                 f.vec_flags
                               ),
                               f.exp_egress.size(),
                               f.vec_egress.size()
                               ));
      end
    end
    if (f.has_intent && f.exp_flags != f.intent_flags) begin
      jice_env_report::error($sformatf(
                             "test and model disagree on %s: test means %s, %s %s",
                             f.sprint(),
                             jice_ref_inline::flags_name(
                               f.intent_flags
                             ),
                             "model predicts",
                             jice_ref_inline::flags_name(
                               f.exp_flags
                             )
                             ));
    end
    if (!ctx_open.exists(int'(f.sb.ctx))) ctx_open[int'(f.sb.ctx)] = 0;
    ctx_open[int'(f.sb.ctx)]++;
    exp_q.push_back(f);
    predicted++;
    jice_env_report::debug($sformatf(
                           "inline predict %s: %s, %0d bytes out",
                           f.sprint(),
                           jice_ref_inline::flags_name(
                             f.exp_flags
                           ),
                           f.exp_egress.size()
                           ));
  endfunction

  function bit bytes_match(string what, const ref jice_ref_bytes_t got,
                           const ref jice_ref_bytes_t exp);
    if (got.size() != exp.size()) begin
      jice_env_report::error($sformatf("%s: %0d bytes, expected %0d", what, got.size(), exp.size()
                             ));
      return 1'b0;
    end
    foreach (got[i]) begin
      if (got[i] != exp[i]) begin
        jice_env_report::error($sformatf(
                               "%s: byte %0d is %02h, expected %02h", what, i, got[i], exp[i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A frame left the egress
  function void egress(jice_inl_egress_t e);
    jice_inl_frame f;
    string         what;
    int unsigned   errs;
    perf_t         p;
    if (exp_q.size() == 0) begin
      jice_env_report::error($sformatf(
                             "inline egress: a frame of %0d bytes (status 0x%05h) %s",
                             e.bytes.size(),
                             e.tuser,
                             "without an ingress frame"
                             ));
      return;
    end
    f    = exp_q.pop_front();
    what = $sformatf("inline egress %s", f.sprint());
    errs = jice_env_report::errors;
    ctx_open[int'(f.sb.ctx)]--;
    void'(bytes_match(what, e.bytes, f.exp_egress));
    // the status word: the model's flags, the frame's context and direction
    if (e.tuser != jice_ref_inline::status(f.sb, f.exp_flags)) begin
      jice_env_report::error($sformatf(
                             "%s: status %s (0x%05h), expected %s (0x%05h)",
                             what,
                             jice_ref_inline::flags_name(
                               flags_t'(e.tuser)
                             ),
                             e.tuser,
                             jice_ref_inline::flags_name(
                               f.exp_flags
                             ),
                             jice_ref_inline::status(
                               f.sb, f.exp_flags
                             )
                             ));
    end
    if (e.null_beat && f.exp_egress.size() != 0) begin
      jice_env_report::error($sformatf("%s: a null beat in a frame with bytes left", what));
    end
    if (f.has_vec) begin
      void'(bytes_match({what, " against the vector"}, e.bytes, f.vec_egress));
      if (flags_t'(e.tuser) != f.vec_flags) begin
        jice_env_report::error($sformatf(
                               "%s: status %s, the vector expects %s",
                               what,
                               jice_ref_inline::flags_name(
                                 flags_t'(e.tuser)
                               ),
                               jice_ref_inline::flags_name(
                                 f.vec_flags
                               )
                               ));
      end
    end
    if (check_continuity && f.src_continuous() &&
        (SpecAesUnrolled || f.ingress.size() <= SpecInlFrameBytes)) begin
      continuity_checked++;
      if (f.in_stalls != 0) continuity_stalled++;
      if (e.pauses != 0) begin
        jice_env_report::error($sformatf(
                               "%s: %0d pauses in the egress of a frame sent without a gap %s",
                               what,
                               e.pauses,
                               $sformatf(
                                 "(%0d cycles of tready low at the ingress)", f.in_stalls
                               )
                               ));
      end
    end
    // counters of the register map
    if (flags_t'(e.tuser) == '0) begin
      good_count++;
      if (f.sb.dir) cnt_validated++;
      else cnt_protected++;
    end
    foreach (flag_count[i]) if (f.exp_flags[i]) flag_count[i]++;
    if (f.exp_flags[jice_ref_inline::EsIcvFail]) cnt_icv_fail++;
    if (f.exp_flags[jice_ref_inline::EsReplayFail]) cnt_replay_fail++;
    if ((f.exp_flags & ~flags_t'((1 << jice_ref_inline::EsIcvFail) |
                                 (1 << jice_ref_inline::EsReplayFail))) != '0) begin
      cnt_err++;
    end
    // measurements
    p.id            = f.id;
    p.dir           = f.sb.dir;
    p.mode          = f.sb.mode;
    p.key_size      = f.key_size;
    p.bytes         = f.ingress.size();
    p.flags         = f.exp_flags;
    p.first_latency = (e.beat_cycle.size() != 0) ? e.beat_cycle[0] - f.in_first : 0;
    p.icv_gap       = -1;
    p.icv_after_ingress = 0;
    p.out_beats     = e.beat_cycle.size();
    p.out_first     = (e.beat_cycle.size() != 0) ? e.beat_cycle[0] : 0;
    p.out_last      = (e.beat_cycle.size() != 0) ? e.beat_cycle[$] : 0;
    if (!f.sb.dir && f.exp_flags == '0 && e.bytes.size() == f.ingress.size() + 16) begin
      int unsigned n;
      int unsigned b_pay;
      int unsigned b_icv;
      n     = f.ingress.size();
      b_pay = (n - 1) / StrbWidth;
      b_icv = (n + 15) / StrbWidth;
      if (b_icv < e.beat_cycle.size()) begin
        p.icv_gap           = int'(e.beat_cycle[b_icv] - e.beat_cycle[b_pay]);
        p.icv_after_ingress = e.beat_cycle[b_icv] - f.in_last;
      end
    end
    if (keep_perf) perf.push_back(p);
    egress_bytes += e.bytes.size();
    if (cov != null) cov.sample_frame(f);
    f.checked = 1'b1;
    if (jice_env_report::errors != errs) begin
      f.failed = 1'b1;
      failed++;
    end
    checked++;
    jice_env_report::debug($sformatf(
                           "%s: checked, %s, latency %0d",
                           what,
                           jice_ref_inline::flags_name(
                             flags_t'(e.tuser)
                           ),
                           p.first_latency
                           ));
  endfunction

  // Forget every frame in flight (reset): the model's state is reset by the caller
  function void drop_all();
    exp_q.delete();
    ctx_open.delete();
    clear_counters();
  endfunction

  function void report();
    string s;
    s = $sformatf("inline scoreboard: %0d predicted, %0d checked, %0d with errors, %0d good",
                  predicted, checked, failed, good_count);
    s = {s, $sformatf("; flags ICV_FAIL=%0d REPLAY_FAIL=%0d NO_KEY=%0d PN_EXHAUST=%0d",
                      flag_count[0], flag_count[1], flag_count[2], flag_count[3])};
    s = {s, $sformatf(" MALFORMED=%0d POLICY_FAIL=%0d CTX_ERR=%0d", flag_count[4],
                      flag_count[5], flag_count[6])};
    jice_env_report::info(s);
    jice_env_report::info($sformatf(
                          "inline scoreboard: %0d egress bytes, %0d frames checked for %s, %0d %s",
                          egress_bytes,
                          continuity_checked,
                          $sformatf(
                            "continuity (%0d stalled at the ingress)", continuity_stalled
                          ),
                          vec_checked,
                          "against vectors"
                          ));
    if (exp_q.size() != 0) begin
      jice_env_report::error(
        $sformatf(
        "inline: %0d frames never left the egress (first: %s)", exp_q.size(), exp_q[0].sprint()));
    end
  endfunction

endclass : jice_inl_scoreboard
