// top_err_next: a read error on the last read of a job while the next job's GHASH accumulator
// fills. On one queue, each error job is followed at once by a good job: the error job ends its
// reads with an SLVERR or DECERR on the last beat of its text (encryption), of its AAD (GMAC,
// no text) or of its expected tag (decryption), with text or AAD of 1 to q + 1 blocks ending in
// a partial block. The error job must end with ST_RD_ERR and the next job with ST_OK (both
// against the model); ERR_INFO names the error job. The test fails unless the design-event
// cover point saw, for each of the three reads, the next job's first GHASH block taken while
// the error job's hash was still in flight (jice_event_coverage, cg_err_next), and ends with
// the engine idle (jice_idle_bind).
class jice_test_err_next extends jice_test_err_base;

  localparam int unsigned KindText = 0;
  localparam int unsigned KindAad = 1;
  localparam int unsigned KindTag = 2;

  function new(jice_env env);
    super.new("top_err_next", env);
    max_cycles = 1_000_000;
  endfunction

  // The error job of a kind, its stream of nblk blocks with a partial last block
  function jice_job err_job(int unsigned kind, int unsigned nblk);
    jice_job j;
    case (kind)
      KindText: j = new_job(0, 8'd0, 1'b0, 12, 20, 16 * nblk - 3, 16);
      KindAad:  j = new_job(0, 8'd1, 1'b0, 12, 16 * nblk - 5, 0, 16, 1'b1);
      default: begin
        j = new_job(0, 8'd2, 1'b0, 12, 20, 16 * nblk - 7, 16);
        make_decrypt(j);
      end
    endcase
    return j;
  endfunction

  virtual task body();
    jice_err_phase_e phases[3] = '{ERR_TEXT, ERR_AAD, ERR_TAG_RD};
    string           names[3] = '{"text", "AAD", "expected tag"};
    int unsigned     seen[3];
    bring_up(1, 4);
    install_keys(3);
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned nblk = 1; nblk <= SpecGhashLanes + 1; nblk++) begin
        for (int unsigned r = 0; r < 2; r++) begin
          jice_job  e;
          jice_job  next;
          bit [1:0] resp;
          resp = (r == 0) ? jice_ref_spec::AxiRespSlv : jice_ref_spec::AxiRespDec;
          e    = err_job(kind, nblk);
          next = new_job(0, 8'(r), 1'b0, 12, 33, 16 * nblk + 1);
          e.expect_status(ST_RD_ERR);
          next.expect_status(ST_OK);
          e.build(env.mem, env.alloc);
          next.build(env.mem, env.alloc);
          if (!inject(e, phases[kind], PosLast, resp)) begin
            jice_env_report::error($sformatf("the %s error does not apply", names[kind]));
          end
          post_err(e, phases[kind]);
          env.sw.post(next);
          env.sw.doorbell(0);
          env.sw.wait_all();
          env.sw.check_err_info(ST_RD_ERR, MAL_NONE, 0, 16'(e.idx));
          err_jobs.delete();
          env.sw.check_irq();  // clears ERR for the next error job
        end
      end
    end
    seen[KindText] = env.ev_cov.n_err[jice_event_coverage::ErrLastText];
    seen[KindAad]  = env.ev_cov.n_err[jice_event_coverage::ErrLastAad];
    seen[KindTag]  = env.ev_cov.n_err[jice_event_coverage::ErrTag];
    foreach (seen[k]) begin
      jice_env_report::info(
        $sformatf(
        "read error on the last %s beat, next hash started in flight: %0d", names[k], seen[k]));
      if (seen[k] == 0) begin
        jice_env_report::error({
                               "no next job's hash started while a job with a read error on ",
                               $sformatf("its last %s beat had its hash in flight", names[k])
                               });
      end
    end
    check_engine_idle("top_err_next");
  endtask

endclass : jice_test_err_next
