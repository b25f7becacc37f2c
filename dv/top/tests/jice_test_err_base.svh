// Base of the error and flush tests: bus error injection on the first, a middle or the last beat
// of any phase of a job, random error jobs for random traffic, and the end-of-test check that the
// engine is idle with every resource free.
//
// Injection: the test asks for a phase (jice_err_phase_e), a position (first, middle, last beat
// of the phase's buffer: the descriptor, the chosen list, the IV, the AAD or text stream over all
// its segments, the expected tag, the output stream, the tag or the completion record) and a
// response (SLVERR or DECERR). inject() puts a one-byte error range inside that bus word before
// the job is posted, so the reference model predicts the job from the memory as the engine will
// see it; the range is the job's own (err_addr, err_len) and leaves with the job when its
// completion has been checked. The job's err_phase is set after posting (coverage), so the
// driver does not add an error range of its own.
//
// check_engine_idle(): STATUS.IDLE set and KEYLOAD_BUSY clear; per queue Q_STATUS.BUSY clear
// and Q_CONS = Q_CPL = PROD; BUS_STALE zero and IRQ_STATUS.STALE clear; and the idle outputs of
// every unit through jice_test_idle_probe. The RTL has no output for the GHASH accumulator sets
// (a look-ahead holding an open hash still reads idle), so tests follow their errors with jobs
// of every block count residue whose tags would be wrong if a set or lane were left dirty.
class jice_test_err_base extends jice_test_base;

  localparam int unsigned PosFirst = 0;
  localparam int unsigned PosMiddle = 1;
  localparam int unsigned PosLast = 2;
  localparam bit [11:0] RegBusStale = 12'h074;
  localparam int unsigned IrqStaleBit = 11;

  int unsigned injected[jice_err_phase_e];  // errors injected per phase
  jice_job err_jobs[$];  // jobs with an injected error since the last ERR_INFO check

  function new(string name, jice_env env);
    super.new(name, env);
  endfunction

  static function string pos_name(int unsigned pos);
    case (pos)
      PosFirst:  return "first";
      PosMiddle: return "middle";
      default:   return "last";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Where a phase reads or writes
  // ---------------------------------------------------------------------------------------------
  // Segments of stream k (0 AAD, 1 text, 2 output) of a built job, in stream order
  function void stream_segs(jice_job j, int unsigned k, ref longint unsigned addr[$],
                            ref int unsigned len[$]);
    int unsigned total;
    addr.delete();
    len.delete();
    total = (k == 0) ? j.aad.size() : j.text.size();
    if (total == 0) return;
    if (!j.gather) begin
      addr.push_back(j.seg0_addr[k]);
      len.push_back(total);
      return;
    end
    for (int unsigned e = 0; e < j.list_len[k]; e++) begin
      longint unsigned ent;
      bit [63:0]       lw;
      ent = j.list_addr[k] + jice_ref_spec::ListEntryBytes * e;
      addr.push_back(env.mem.read_u64(ent + jice_ref_spec::ListPtrOffset));
      lw = env.mem.read_u64(ent + jice_ref_spec::ListLenOffset);
      len.push_back(int'(lw & jice_ref_spec::ListLenMask));
    end
  endfunction

  // A byte of the first, a middle or the last bus word of the segments
  static function longint unsigned pick_beat(const ref longint unsigned addr[$],
                                             const ref int unsigned len[$], input int unsigned pos);
    longint unsigned beats[$];
    foreach (addr[s]) jice_axi_mem::beat_bytes(addr[s], len[s], beats);
    if (beats.size() == 0) return 0;
    case (pos)
      PosFirst:  return beats[0];
      PosMiddle: return beats[beats.size()/2];
      default:   return beats[$];
    endcase
  endfunction

  // The list a list-phase error goes to: the lists the job has, picked by sel
  static function int unsigned pick_list(jice_job j, int unsigned sel);
    int unsigned have[$];
    for (int unsigned k = 0; k < 3; k++) if (j.list_len[k] != 0) have.push_back(k);
    if (have.size() == 0) return 3;
    return have[sel%have.size()];
  endfunction

  // Does the phase exist for this job (before it is posted to queue q)?
  function bit phase_applies(jice_job j, jice_err_phase_e p);
    case (p)
      ERR_DESC, ERR_CPL_WR: return 1'b1;
      ERR_LIST:             return j.gather && (j.aad.size() != 0 || j.text.size() != 0);
      ERR_IV:               return j.iv.size() > jice_ref_spec::IvInlineBytes;
      ERR_AAD:              return j.aad.size() != 0;
      ERR_TEXT, ERR_OUT_WR: return j.text.size() != 0;
      ERR_TAG_RD:           return j.dir && !j.gmac;
      ERR_TAG_WR:           return !j.dir || j.gmac;
      default:              return 1'b0;
    endcase
  endfunction

  // Put a one-byte error range in the chosen beat of phase p of the built job j, which is the
  // next job posted to its queue. Returns 0 when the phase does not apply.
  function bit inject(jice_job j, jice_err_phase_e p, int unsigned pos, bit [1:0] resp,
                      int unsigned list_sel = 0);
    longint unsigned addr[$];
    int unsigned     len[$];
    longint unsigned slot;
    longint unsigned b;
    bit              wr;
    int unsigned     k;
    if (!phase_applies(j, p)) return 1'b0;
    slot = longint'(env.sw.qs[j.q].prod) & ((64'd1 << env.sw.qs[j.q].ring_log2) - 1);
    wr   = 1'b0;
    case (p)
      ERR_DESC: begin
        addr.push_back(env.sw.qs[j.q].dbase + slot * jice_ref_spec::DescBytes);
        len.push_back(jice_ref_spec::DescBytes);
      end
      ERR_LIST: begin
        k = pick_list(j, list_sel);
        addr.push_back(j.list_addr[k]);
        len.push_back(jice_ref_spec::ListEntryBytes * j.list_len[k]);
      end
      ERR_IV: begin
        addr.push_back(j.iv_addr);
        len.push_back(j.iv.size());
      end
      ERR_AAD: stream_segs(j, 0, addr, len);
      ERR_TEXT: stream_segs(j, 1, addr, len);
      ERR_TAG_RD: begin
        addr.push_back(j.tag_addr);
        len.push_back(j.tag_len);
      end
      ERR_OUT_WR: begin
        stream_segs(j, 2, addr, len);
        wr = 1'b1;
      end
      ERR_TAG_WR: begin
        addr.push_back(j.tag_addr);
        len.push_back(j.tag_len);
        wr = 1'b1;
      end
      default: begin
        addr.push_back(env.sw.qs[j.q].cbase + slot * jice_ref_spec::CplBytes);
        len.push_back(jice_ref_spec::CplBytes);
        wr = 1'b1;
      end
    endcase
    b = pick_beat(addr, len, pos);
    if (wr) env.mem.add_wr_err(b, 1, resp);
    else env.mem.add_rd_err(b, 1, resp);
    j.err_addr  = b;
    j.err_len   = 1;
    j.err_write = wr;
    j.err_resp  = resp;
    j.err_where = pos;
    if (!injected.exists(p)) injected[p] = 0;
    injected[p]++;
    return 1'b1;
  endfunction

  // Post a job with its injected error: the phase is recorded after posting, for coverage
  task post_err(jice_job j, jice_err_phase_e p);
    env.sw.post(j);
    j.err_phase = p;
    err_jobs.push_back(j);
  endtask

  // The status the test means an injected error to cause, or 0 when it depends on the rest of
  // the job (a failed completion record write leaves the job's own status)
  static function bit phase_intent(jice_err_phase_e p, output jice_status_e st);
    case (p)
      ERR_DESC:               st = ST_DESC_RD_ERR;
      ERR_OUT_WR, ERR_TAG_WR: st = ST_WR_ERR;
      ERR_CPL_WR:             st = ST_OK;
      default:                st = ST_RD_ERR;
    endcase
    return p != ERR_CPL_WR;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // ERR_INFO after a batch of error jobs: VALID, and the status, queue and index of one of the
  // error jobs (the first to complete; with several queues in flight the test does not know
  // which). A failed completion record write is reported as ST_WR_ERR.
  // ---------------------------------------------------------------------------------------------
  task check_err_info_any(string what);
    bit [31:0] info;
    bit [31:0] idx;
    bit        found;
    repeat (20) @(env.apb_vif.cb);
    env.apb.read(jice_sw::RegErrInfo, info);
    env.apb.read(jice_sw::RegErrIdx, idx);
    found = 1'b0;
    foreach (err_jobs[i]) begin
      jice_job     j;
      bit [7:0]    st;
      j  = err_jobs[i];
      st = j.cands[0].cpl_err ? 8'(jice_ref_spec::ST_WR_ERR) : 8'(j.cands[0].status);
      if (info[7:0] == st && info[23:16] == 8'(j.q) && idx[15:0] == 16'(j.idx) &&
          info[15:8] == 8'(j.cands[0].detail)) begin
        found = 1'b1;
      end
    end
    if (err_jobs.size() != 0 && (!info[31] || !found)) begin
      jice_env_report::error($sformatf(
                             "%s: ERR_INFO 0x%08h ERR_IDX %0d names none of the %0d error jobs",
                             what,
                             info,
                             idx[15:0],
                             err_jobs.size()
                             ));
    end
    err_jobs.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Idle at the end of a test
  // ---------------------------------------------------------------------------------------------
  task check_engine_idle(string what);
    bit [31:0] v;
    string     busy;
    // the crypto core's idle flag is registered and the clock gates run a few cycles on
    repeat (300) @(posedge env.rst_vif.clk);
    if (!jice_test_idle_probe::present) begin
      jice_env_report::error(
        $sformatf("%s: the idle probe (jice_idle_bind) is not in the build: cannot check", what));
    end else begin
      busy = jice_test_idle_probe::busy_units();
      if (busy != "") jice_env_report::error($sformatf("%s: not idle:%s", what, busy));
      if (jice_test_idle_probe::rd_stale != 0 || jice_test_idle_probe::wr_stale != 0) begin
        jice_env_report::error($sformatf(
                               "%s: %0d stale R and %0d stale B responses dropped",
                               what,
                               jice_test_idle_probe::rd_stale,
                               jice_test_idle_probe::wr_stale
                               ));
      end
    end
    env.apb.read(jice_sw::RegStatus, v);
    if (!v[0] || v[1]) begin
      jice_env_report::error($sformatf("%s: STATUS 0x%0h (IDLE or KEYLOAD_BUSY)", what, v));
    end
    env.apb.read_check(RegBusStale, 32'h0, '1, "BUS_STALE");
    env.apb.read(jice_sw::RegIrqStatus, v);
    if (v[IrqStaleBit]) jice_env_report::error($sformatf("%s: IRQ_STATUS.STALE set", what));
    foreach (env.sw.qs[q]) begin
      if (env.sw.qs[q].enabled) begin
        bit [31:0] st;
        env.apb.read(jice_sw::qreg(q, jice_sw::QStatus), st);
        if (st[0]) jice_env_report::error($sformatf("%s: queue %0d Q_STATUS.BUSY set", what, q));
        env.apb.read_check(jice_sw::qreg(q, jice_sw::QCons), 32'(env.sw.qs[q].prod), 32'hffff,
                           $sformatf("Q_CONS of queue %0d at the end", q));
        env.apb.read_check(jice_sw::qreg(q, jice_sw::QCpl), 32'(env.sw.qs[q].prod), 32'hffff,
                           $sformatf("Q_CPL of queue %0d at the end", q));
      end
    end
    jice_env_report::info($sformatf("%s: engine idle, queues drained, no stale responses", what));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Jobs after the errors: back to back on the given queues, text and AAD of 1 to 2q + 1 blocks
  // with partial last blocks, so that every accumulator set and lane of GHASH starts a hash; a
  // set or lane left dirty by an error job gives a wrong tag
  // ---------------------------------------------------------------------------------------------
  task accumulator_sweep(int unsigned nq, int unsigned nctx);
    int unsigned n;
    n = 2 * SpecGhashLanes + 1;
    for (int unsigned i = 0; i < 2 * n; i++) begin
      jice_job j;
      int unsigned blocks;
      blocks = 1 + i % n;
      j = new_job(i % nq, 8'(i % nctx), 1'b0, (i % 3 == 0) ? 20 : 12, 16 * (i % 3) + 5,
                  16 * blocks - (i % 16), 16);
      if (i % 4 == 1) make_decrypt(j);
      j.expect_status(ST_OK);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sw.wait_all();
  endtask

  // A random error job for random traffic: phase, position and response at random among the
  // phases that the job has; returns the phase (ERR_NONE if none was drawn)
  function jice_err_phase_e rand_error(jice_job j);
    jice_err_phase_e cands[$];
    jice_err_phase_e p;
    int unsigned     pos;
    bit [1:0]        resp;
    int unsigned     list_sel;
    for (int unsigned i = 1; i <= 9; i++) begin
      if (phase_applies(j, jice_err_phase_e'(i))) cands.push_back(jice_err_phase_e'(i));
    end
    p        = cands[$urandom_range(cands.size() - 1)];
    pos      = $urandom_range(2);
    resp     = $urandom_range(1) ? jice_ref_spec::AxiRespSlv : jice_ref_spec::AxiRespDec;
    list_sel = $urandom_range(2);
    if (!inject(j, p, pos, resp, list_sel)) return ERR_NONE;
    return p;
  endfunction

endclass : jice_test_err_base
