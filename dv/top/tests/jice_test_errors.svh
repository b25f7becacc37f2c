// top_errors: SLVERR and DECERR injected at every job phase (descriptor fetch, list read, IV,
// AAD, text, expected tag, output write, tag write, completion write). Each error job runs
// beside a clean job on the other queue and is followed by a clean job on its own queue posted
// at the same time (its hash fills while the error job drains). The error job must end with its
// status, ERR_INFO must name it, the other jobs must be correct, and the engine must be ready
// afterwards: a batch of random jobs closes the test.
class jice_test_errors extends jice_test_base;

  function new(jice_env env);
    super.new("top_errors", env);
    max_cycles = 600_000;
  endfunction

  function jice_job phase_job(jice_err_phase_e p, int unsigned where);
    jice_job j;
    case (p)
      ERR_LIST:   j = new_job(0, 8'd1, 1'b0, 12, 64, 200, 16, 1'b0, 1'b1);
      ERR_IV:     j = new_job(0, 8'd1, 1'b0, 40, 30, 100);
      ERR_TAG_RD: begin
        j = new_job(0, 8'd2, 1'b0, 12, 30, 100, 12);
        make_decrypt(j);
      end
      ERR_TAG_WR: j = new_job(0, 8'd3, 1'b0, 12, 30, 100, 13);
      default:    j = new_job(0, 8'd0, 1'b0, 12, 70, 300);
    endcase
    j.err_phase = p;
    j.err_where = where;
    j.err_resp  = (where % 2 == 0) ? AxiRespSlv : AxiRespDec;
    return j;
  endfunction

  static function jice_status_e phase_status(jice_err_phase_e p);
    case (p)
      ERR_DESC:                       return ST_DESC_RD_ERR;
      ERR_OUT_WR, ERR_TAG_WR:         return ST_WR_ERR;
      ERR_CPL_WR:                     return ST_OK;  // the job itself is done; its record fails
      default:                        return ST_RD_ERR;
    endcase
  endfunction

  virtual task body();
    bring_up(2, 4);
    env.slv.set_random(30, 80);
    install_keys(4);
    for (int unsigned p = 1; p <= 9; p++) begin
      for (int unsigned where = 0; where < 3; where++) begin
        jice_job         e;
        jice_job         side;
        jice_job         next;
        jice_err_phase_e ph;
        ph = jice_err_phase_e'(p);
        if (where != 0 && !(ph inside {ERR_AAD, ERR_TEXT, ERR_OUT_WR})) continue;
        jice_env_report::info($sformatf("error phase %s, place %0d", ph.name(), where));
        e    = phase_job(ph, where);
        // whole-buffer errors fail every beat of the bursts that touch them; the descriptor
        // prefetch burst also carries the next job's descriptor, so it fails by beat only
        env.mem.whole_burst = (ph != ERR_DESC) && (where == 0);
        side = rand_job(2, 4, 1500);
        side.q = 1;
        next = new_job(0, 8'd1, 1'b0, 12, 33, 257);
        if ($urandom_range(1)) make_decrypt(next);
        e.expect_status(phase_status(ph));
        next.expect_status(ST_OK);
        e.build(env.mem, env.alloc);
        side.build(env.mem, env.alloc);
        next.build(env.mem, env.alloc);
        env.sw.post(e);
        env.sw.post(next);
        env.sw.post(side);
        env.sw.wait_all();
        // a failed completion record write is reported as ST_WR_ERR
        env.sw.check_err_info((ph == ERR_CPL_WR) ? ST_WR_ERR : phase_status(ph), MAL_NONE, 0,
                              16'(e.idx));
        env.sw.check_irq();
      end
    end
    env.mem.whole_burst = 1'b0;
    // the engine is ready: random jobs on both queues
    jice_env_report::info("random jobs after the errors");
    for (int unsigned i = 0; i < 30; i++) begin
      jice_job j;
      j = rand_job(2, 4, 3000);
      if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sw.wait_all();
    env.sw.check_irq();
    env.apb.read_check(jice_sw::RegStatus, 32'h1, 32'h1, "STATUS.IDLE after the errors");
  endtask

endclass : jice_test_errors
