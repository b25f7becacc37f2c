// top_errors: SLVERR and DECERR on every job phase (descriptor fetch, list entry, IV, AAD, text,
// expected tag, output write, tag write, completion write), each on the first, a middle and the
// last beat of the phase's buffer, with each response; then random traffic on every queue with
// errors injected at random phases, beats and responses; then jobs of every block count residue.
//
// Directed part: each error job runs beside a clean job on another queue and is followed by a
// clean job on its own queue posted at the same time (its hash fills while the error job drains).
// The reference model predicts every job from the memory and its error ranges as posted; the
// error job must end with that status (the programming model's precedence), ERR_INFO and
// ERR_IDX must name it, the interrupt bits must be those of the completions, and the other jobs
// must be correct. A DECERR job fails every beat of the bursts that touch the error (but for the
// descriptor prefetch, whose burst carries other descriptors, and list reads, which read ahead),
// a SLVERR job the erroneous beat only. Random part: errors on about a third of the jobs, beat
// errors only (jobs of other queues are in flight). End: the engine is idle with every read ID,
// reorder-buffer beat, job tag and queue free (jice_test_err_base::check_engine_idle).
// +err_jobs=N sets the number of random jobs.
class jice_test_errors extends jice_test_err_base;

  int unsigned n_random;
  int unsigned n_ctx;

  function new(jice_env env);
    super.new("top_errors", env);
    n_random = 120;
    n_ctx    = 4;
    void'($value$plusargs("err_jobs=%d", n_random));
    max_cycles = 1_500_000 + 8_000 * longint'(n_random);
  endfunction

  // The error job of a phase; variant 0..5 varies its form (compact or gather, direction)
  function jice_job phase_job(jice_err_phase_e p, int unsigned variant);
    jice_job j;
    case (p)
      ERR_LIST: begin
        j = new_job(0, 8'd1, 1'b0, 12, 64, 200, 16, 1'b0, 1'b1);
        j.aad_segs  = '{20, 20, 24};
        j.text_segs = '{50, 50, 100};
        j.out_segs  = '{64, 64, 72};
      end
      ERR_IV: j = new_job(0, 8'd1, 1'b0, 40 + variant, 30, 100);
      ERR_TAG_RD: begin
        j = new_job(0, 8'd2, 1'b0, 12, 30, 100, (variant % 2 == 0) ? 12 : 16);
        make_decrypt(j);
      end
      ERR_TAG_WR: begin
        if (variant % 2 == 0) j = new_job(0, 8'd3, 1'b0, 12, 30, 100, 13);
        else j = new_job(0, 8'd3, 1'b0, 12, 64, 0, 16, 1'b1);
      end
      ERR_AAD, ERR_TEXT, ERR_OUT_WR: begin
        j = new_job(0, 8'd0, 1'b0, 12, 70, 300, 16, 1'b0, variant % 2 == 1);
        if (variant >= 4) make_decrypt(j);
      end
      default: j = new_job(0, 8'd0, 1'b0, 12, 70, 300);
    endcase
    return j;
  endfunction

  virtual task body();
    bring_up(SpecNumQueues, 4);
    env.slv.set_random(30, 80);
    install_keys(n_ctx);
    directed();
    random_errors();
    jice_env_report::info("jobs of every block count after the errors");
    accumulator_sweep(SpecNumQueues, n_ctx);
    env.sw.check_irq();
    report_injected();
    check_engine_idle("top_errors");
  endtask

  // Every phase x position x response, one error job at a time
  task directed();
    for (int unsigned p = 1; p <= 9; p++) begin
      for (int unsigned pos = PosFirst; pos <= PosLast; pos++) begin
        for (int unsigned r = 0; r < 2; r++) begin
          jice_job         e;
          jice_job         side;
          jice_job         next;
          jice_err_phase_e ph;
          jice_status_e    st;
          bit [1:0]        resp;
          ph   = jice_err_phase_e'(p);
          resp = (r == 0) ? jice_ref_spec::AxiRespSlv : jice_ref_spec::AxiRespDec;
          jice_env_report::info(
            $sformatf(
            "error phase %s, %s beat, %s", ph.name(), pos_name(pos), (r == 0) ? "SLVERR" : "DECERR"
            ));
          e = phase_job(ph, 2 * pos + r);
          env.mem.whole_burst = (r == 1) && !(ph inside {ERR_DESC, ERR_LIST});
          side   = rand_job(2, n_ctx, 1500);
          side.q = 1;
          next   = new_job(0, 8'd1, 1'b0, 12, 33, 257);
          if ($urandom_range(1)) make_decrypt(next);
          if (phase_intent(ph, st)) e.expect_status(st);
          next.expect_status(ST_OK);
          e.build(env.mem, env.alloc);
          side.build(env.mem, env.alloc);
          next.build(env.mem, env.alloc);
          if (!inject(e, ph, pos, resp, pos + r)) begin
            jice_env_report::error($sformatf("phase %s does not apply to its job", ph.name()));
          end
          post_err(e, ph);
          env.sw.post(next);
          env.sw.post(side);
          env.sw.wait_all();
          // ERR_INFO names the error job with the model's status (a failed completion record
          // write is reported as ST_WR_ERR)
          if (e.cands.size() != 0) begin
            jice_ref_spec::status_e exp;
            exp = e.cands[0].cpl_err ? jice_ref_spec::ST_WR_ERR : e.cands[0].status;
            env.sw.check_err_info(jice_status_e'(int'(exp)), jice_mal_e'(int'(e.cands[0].detail)),
                                  0, 16'(e.idx));
          end
          err_jobs.delete();
          env.sw.check_irq();
        end
      end
    end
    env.mem.whole_burst = 1'b0;
  endtask

  // Random jobs on every queue, about a third with an error
  task random_errors();
    int unsigned n_err;
    jice_env_report::info($sformatf("%0d random jobs with random errors", n_random));
    env.mem.whole_burst = 1'b0;
    n_err = 0;
    for (int unsigned i = 0; i < n_random; i++) begin
      jice_job         j;
      jice_err_phase_e p;
      jice_status_e    st;
      j = rand_job(SpecNumQueues, n_ctx, 3000);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      p = ERR_NONE;
      if ($urandom_range(99) < 33) p = rand_error(j);
      if (p != ERR_NONE) begin
        if (phase_intent(p, st)) j.expect_status(st);
        post_err(j, p);
        n_err++;
      end else begin
        env.sw.post(j);
      end
      if ($urandom_range(3) == 0) env.sw.doorbell(j.q);
    end
    env.sw.wait_all();
    check_err_info_any("random errors");
    env.sw.check_irq();
    jice_env_report::info($sformatf(
                          "random traffic: %0d jobs, %0d with an injected error", n_random, n_err));
  endtask

  function void report_injected();
    string s;
    s = "errors injected per phase:";
    foreach (injected[p]) s = {s, $sformatf(" %s=%0d", p.name(), injected[p])};
    jice_env_report::info(s);
    jice_env_report::info(env.slv.stall_report());
  endfunction

endclass : jice_test_errors
