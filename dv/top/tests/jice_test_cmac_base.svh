// Base of the AES-CMAC top-level tests (programming model, "AES-CMAC jobs"): CMAC job helpers
// whose expected MAC (verify) comes from the reference model's CMAC under the context's current
// key, installs with the POLICY modes (GCM only, GCM and CMAC, CMAC only), random CMAC jobs of
// every message form and MAC length, bus errors drawn among the phases a CMAC job has (the
// message and list reads, the expected MAC read, the MAC write, the descriptor and the
// completion record), and a queue drain.
class jice_test_cmac_base extends jice_test_err_base;

  function new(string name, jice_env env);
    super.new(name, env);
  endfunction

  // Install ctx with the given modes and a policy that allows everything else
  task install_modes(bit [7:0] ctx, jice_key_size_e ks, bit [255:0] key,
                     jice_ref_spec::mode_use_t modes);
    jice_sa_t sa;
    sa       = jice_sa_default();
    sa.modes = modes;
    env.install_sa(ctx, ks, key, sa);
  endtask

  // A CMAC job on a message of msg_len random bytes; verify (dir 1) expects the model's MAC of
  // the context's current key, one bit flipped when forge is set
  function jice_job cmac_job(int unsigned q, bit [7:0] ctx, bit dir, int unsigned msg_len,
                             int unsigned mac_len, bit gather = 1'b0, bit forge = 1'b0);
    jice_job j;
    j         = new($sformatf("%s-cmac", name));
    j.q       = q;
    j.ctx     = ctx;
    j.cmac    = 1'b1;
    j.dir     = dir;
    j.gather  = gather;
    j.tag_len = mac_len;
    j.text    = jice_job::rand_bytes(msg_len);
    if (dir) set_expected_mac(j, forge);
    return j;
  endfunction

  // The expected MAC of a verify job from the model, under the current key of its context
  function void set_expected_mac(jice_job j, bit forge = 1'b0);
    jice_ref_cmac c;
    c = jice_ref_cmac::get(env.ctxs.key[j.ctx], env.ctxs.key_size[j.ctx]);
    j.tag_in = c.gen_mac(j.text, (j.tag_len >= 1 && j.tag_len <= 16) ? j.tag_len : 16);
    if (forge) begin
      int unsigned b;
      b = $urandom_range(j.tag_in.size() - 1);
      j.tag_in[b] = j.tag_in[b] ^ (8'd1 << $urandom_range(7));
    end
  endfunction

  // A message length: the forms of SP 800-38B in turn with random lengths (empty, one partial
  // block, one complete block, several ending complete or partial), up to max
  static function int unsigned rand_msg_len(int unsigned max = 9216);
    int unsigned n;
    case ($urandom_range(
      9
    ))
      0: n = 0;
      1: n = $urandom_range(15, 1);
      2: n = 16;
      3: n = 16 * $urandom_range(8, 2);
      4, 5: n = $urandom_range(128, 17);
      6, 7: n = $urandom_range(1024, 129);
      default: n = $urandom_range(max, 1025);
    endcase
    return (n > max) ? max : n;
  endfunction

  // A random CMAC job: generate or verify (one verify in eight forged), every MAC length,
  // compact or gather, aligned or not
  function jice_job rand_cmac_job(int unsigned nq, int unsigned nctx, int unsigned max_len = 9216);
    jice_job j;
    bit      dir;
    dir = $urandom_range(1);
    j = cmac_job($urandom_range(nq - 1), 8'($urandom_range(nctx - 1)), dir, rand_msg_len(max_len),
                 $urandom_range(16, 1), $urandom_range(1), dir && ($urandom_range(7) == 0));
    j.aligned  = ($urandom_range(4) == 0);
    j.irq      = ($urandom_range(4) == 0);
    j.max_segs = $urandom_range(MaxListEntries, 1);
    return j;
  endfunction

  // The bus error phases a job has; a CMAC job has no IV, AAD or output
  function bit cmac_phase_applies(jice_job j, jice_err_phase_e p);
    if (j.cmac && (p == ERR_IV || p == ERR_AAD || p == ERR_OUT_WR)) return 1'b0;
    return phase_applies(j, p);
  endfunction

  // A random bus error among the job's phases (ERR_NONE when none could be injected)
  function jice_err_phase_e cmac_rand_error(jice_job j);
    jice_err_phase_e cands[$];
    jice_err_phase_e p;
    for (int unsigned i = 1; i <= 9; i++) begin
      if (cmac_phase_applies(j, jice_err_phase_e'(i))) cands.push_back(jice_err_phase_e'(i));
    end
    p = cands[$urandom_range(cands.size()-1)];
    if (!inject(
        j,
        p,
        $urandom_range(
          2
        ),
        $urandom_range(
          1
        ) ? jice_ref_spec::AxiRespSlv : jice_ref_spec::AxiRespDec,
        $urandom_range(
          2)
      )) begin
      return ERR_NONE;
    end
    return p;
  endfunction

  // Ring and poll one queue until every job posted to it has completed
  task drain(int unsigned q);
    int unsigned idle;
    idle = 0;
    env.sw.doorbell(q);
    while (env.sw.qs[q].cpl_seen != env.sw.qs[q].prod) begin
      int unsigned got;
      env.sw.poll(q, got);
      if (got == 0) begin
        repeat (env.sw.poll_gap) @(env.apb_vif.cb);
        idle += env.sw.poll_gap + 8;
        if (idle > env.sw.wait_timeout) begin
          jice_env_report::error($sformatf("queue %0d: jobs did not complete", q));
          env.sw.report_queues();
          return;
        end
      end else begin
        idle = 0;
      end
    end
  endtask

endclass : jice_test_cmac_base
