// top_keys_policy: the usage policy of the programming model. Contexts are installed with
// policies that forbid one thing each: decryption, encryption (and GMAC), look-aside use,
// jobs with text (gmac_only), some queues, inline use; one allows everything and one gets a
// random policy. Every context then gets jobs of every kind (encryption and decryption with and
// without text, GMAC) on every queue, and inline frames in both directions. The reference
// model predicts each outcome from the policy (ST_POLICY, no crypto work, no tag written) and
// the test states its own expectation from the specification for every job, which the
// scoreboard compares with the model. Precedence: a malformed descriptor on a forbidding
// context ends ST_MALFORMED, a zeroized context with a forbidding policy ST_NO_KEY, a read error
// on a forbidding context ST_POLICY. Inline frames that the policy forbids leave flagged
// POLICY_FAIL (inline model). A context's policy is then changed by a new install while its
// jobs run (each job uses one of the two policies). The test fails unless jobs ended with
// ST_POLICY and with ST_OK, and frames with POLICY_FAIL and without a flag.
class jice_test_keys_policy extends jice_test_keys_base;

  typedef enum int unsigned {
    POL_ALL,
    POL_NO_DECRYPT,
    POL_NO_ENCRYPT,
    POL_NO_LOOKASIDE,
    POL_GMAC_ONLY,
    POL_SOME_QUEUES,
    POL_NO_INLINE,
    POL_RANDOM
  } pol_kind_e;

  jice_policy_t pol_of[int unsigned];

  localparam int unsigned PolicyWaitCycles = 20_000;  // bound on the wait for a denied job

  function new(jice_env env);
    super.new("top_keys_policy", env);
    max_cycles = 4_000_000;
  endfunction

  // The policy of each kind
  static function jice_policy_t make_policy(pol_kind_e k);
    jice_policy_t p;
    p = jice_policy_all();
    case (k)
      POL_NO_DECRYPT:   p.allow_decrypt = 1'b0;
      POL_NO_ENCRYPT:   p.allow_encrypt = 1'b0;
      POL_NO_LOOKASIDE: p.allow_lookaside = 1'b0;
      POL_GMAC_ONLY:    p.gmac_only = 1'b1;
      POL_SOME_QUEUES:  p.queues = (SpecNumQueues > 2) ? 8'b1010_0101 : 8'b0000_0001;
      POL_NO_INLINE:    p.allow_inline = 1'b0;
      POL_RANDOM: begin
        p.queues          = 8'($urandom());
        p.gmac_only       = $urandom_range(1);
        p.allow_inline    = $urandom_range(1);
        p.allow_lookaside = $urandom_range(3) != 0;
        p.allow_decrypt   = $urandom_range(1);
        p.allow_encrypt   = $urandom_range(1);
      end
      default: ;
    endcase
    return p;
  endfunction

  // Whether the programming model lets the job run under p (test's own reading)
  static function bit allows(jice_policy_t p, int unsigned q, bit dir, bit gmac,
                             int unsigned text_len);
    bit decrypt;
    decrypt = dir && !gmac;
    if (!p.allow_lookaside || !p.queues[q]) return 1'b0;
    if (decrypt ? !p.allow_decrypt : !p.allow_encrypt) return 1'b0;
    return !(p.gmac_only && text_len != 0);
  endfunction

  virtual task body();
    ctx_range(la_ctx, 0, POL_RANDOM + 1);
    bring_up(SpecNumQueues, 6);
    env.slv.set_random(30, 80);
    env.snk.set_backpressure(85);
    // one context per policy kind, for both paths
    for (int unsigned k = 0; k <= POL_RANDOM; k++) begin
      jice_policy_t p;
      p = make_policy(pol_kind_e'(k));
      install_policy(8'(k), p);
    end
    // a zeroized context whose last policy forbade everything
    install_policy(8'(POL_RANDOM + 1), '0);
    zeroize_sa(8'(POL_RANDOM + 1));
    pol_of[POL_RANDOM+1] = '0;
    jice_env_report::info($sformatf("%s: random policy 0x%04h", name, pol_of[POL_RANDOM]));
    fork
      every_kind();
      policy_frames(4);
    join
    drain();
    precedence();
    drain();
    change_under_traffic(8'(POL_NO_DECRYPT));
    finish_inline(name);
    env.sw.check_irq();
    check_outcomes();
  endtask

  task install_policy(bit [7:0] ctx, jice_policy_t p);
    setup_sa(ctx, jice_env::rand_key_size(), '0, 32'd1, p);
    pol_of[ctx] = p;
  endtask

  // One job of each kind on every queue and on every policy context, with the test's intent
  task every_kind();
    for (int unsigned c = 0; c <= POL_RANDOM + 1; c++) begin
      for (int unsigned q = 0; q < SpecNumQueues; q++) begin
        for (int unsigned kind = 0; kind < 5; kind++) begin
          jice_job j;
          j = kind_job(q, 8'(c), kind);
          post_job(j);
        end
      end
      foreach (env.sw.qs[q]) env.sw.doorbell(q);
    end
  endtask

  // kind 0 encryption with text, 1 decryption with text, 2 GMAC, 3 tag check (decryption
  // without text), 4 encryption without text
  function jice_job kind_job(int unsigned q, bit [7:0] ctx, int unsigned kind);
    jice_job j;
    bit      txt;
    txt = (kind == 0 || kind == 1);
    j = new_job(q, ctx, 1'b0, 12, $urandom_range(64, 1), txt ? $urandom_range(300, 1) : 0, 16,
                kind == 2, $urandom_range(1) == 1);
    if (kind == 1 || kind == 3) make_decrypt(j);
    intent(j);
    return j;
  endfunction

  // The status the specification gives the job (no bus error, a legal descriptor)
  function void intent(jice_job j);
    if (!env.ctxs.installed[j.ctx]) j.expect_status(ST_NO_KEY);
    else if (!allows(pol_of[j.ctx], j.q, j.dir, j.gmac, j.text.size())) j.expect_status(ST_POLICY);
    else j.expect_status(ST_OK);
  endfunction

  // Frames of both directions on every policy context
  task policy_frames(int unsigned per_ctx);
    for (int unsigned c = 0; c <= POL_RANDOM + 1; c++) begin
      for (int unsigned i = 0; i < 2 * per_ctx; i++) begin
        jice_inl_frame f;
        flags_t        exp;
        f   = (i % 2 == 0) ? protect_frame(8'(c), 2'($urandom_range(2)), 0, 20,
                                           $urandom_range(200, 1)) :
            validate_frame(8'(c), 2'($urandom_range(1)), 0, 28, $urandom_range(200, 1),
                           32'(env.inl_model.rx_next_pn[c]));
        exp = '0;
        if (!env.inl_model.installed[c]) exp = FlagNoKey;
        else if (!pol_of[c].allow_inline || (i % 2 == 0 && !pol_of[c].allow_encrypt) ||
                 (i % 2 == 1 && !pol_of[c].allow_decrypt))
          exp = FlagPolicy;
        send(f, exp);
        while (env.src.pending() > 4) @(posedge env.rst_vif.clk);
      end
    end
  endtask

  // Precedence on forbidding contexts: a malformed descriptor (tag length) and a read error on
  // the AAD
  task precedence();
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      jice_job j;
      // decryption on the context that forbids it, with a malformed tag length: ST_MALFORMED
      j = kind_job(q, 8'(POL_NO_DECRYPT), 1);
      j.mal = MAL_TAG_LEN;
      j.mal_variant = $urandom_range(12);
      j.expect_status(ST_MALFORMED, MAL_TAG_LEN);
      post_job(j);
      // encryption on the context that forbids look-aside use, AAD read error: ST_POLICY
      j = kind_job(q, 8'(POL_NO_LOOKASIDE), 0);
      j.err_phase = ERR_AAD;
      j.expect_status(ST_POLICY);
      post_job(j);
      // the same on a context that allows it: ST_RD_ERR
      j = kind_job(q, 8'(POL_ALL), 0);
      j.err_phase = ERR_AAD;
      j.expect_status(ST_RD_ERR);
      post_job(j);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
  endtask

  // A new install lifts the policy of ctx while its jobs run: each job uses one policy. Jobs
  // go on being posted until 2 per queue followed the install's response, so that both policies
  // are seen whatever the queue count and the install's duration; the step fails unless its own
  // jobs ended both ST_POLICY (old policy) and ST_OK (new policy, posted after the response).
  task change_under_traffic(bit [7:0] ctx);
    int unsigned n_policy;
    int unsigned n_ok;
    bit          installed;
    int unsigned after_install;
    n_policy      = status_total(jice_ref_spec::ST_POLICY);
    n_ok          = status_total(jice_ref_spec::ST_OK);
    installed     = 1'b0;
    after_install = 0;
    fork
      begin
        int unsigned i;
        i = 0;
        while (i < 6 * SpecNumQueues || after_install < 2 * SpecNumQueues) begin
          jice_job j;
          j = kind_job(i % SpecNumQueues, ctx, 1);
          j.has_intent = 1'b0;
          post_job(j);
          if (installed) after_install++;
          i++;
          repeat ($urandom_range(60)) @(posedge env.rst_vif.clk);
        end
        foreach (env.sw.qs[q]) env.sw.doorbell(q);
      end
      begin
        // install once a job has ended under the old policy (bounded wait)
        int unsigned waited;
        waited = 0;
        repeat (400) @(posedge env.rst_vif.clk);
        while (!policy_rose(
          n_policy
        ) && waited < PolicyWaitCycles) begin
          @(posedge env.rst_vif.clk);
          waited++;
        end
        install_policy(ctx, jice_policy_all());
        installed = 1'b1;
      end
    join
    drain();
    n_policy = status_total(jice_ref_spec::ST_POLICY) - n_policy;
    n_ok     = status_total(jice_ref_spec::ST_OK) - n_ok;
    jice_env_report::info(
      $sformatf(
      "%s: policy change under traffic: %0d jobs ST_POLICY, %0d ST_OK", name, n_policy, n_ok));
    if (n_policy == 0 || n_ok == 0) begin
      jice_env_report::error(
        {name, ": the jobs around the policy change must end both with ", "ST_POLICY and with ST_OK"
        });
    end
  endtask

  // A job ended ST_POLICY since the count was n
  function bit policy_rose(int unsigned n);
    return status_total(jice_ref_spec::ST_POLICY) > n;
  endfunction

  // Jobs the scoreboard has checked so far that ended with st
  function int unsigned status_total(jice_ref_spec::status_e st);
    return env.sb.status_count.exists(int'(st)) ? env.sb.status_count[int'(st)] : 0;
  endfunction

  function void check_outcomes();
    int unsigned n_policy;
    int unsigned n_ok;
    n_policy = env.sb.status_count.exists(int'(jice_ref_spec::ST_POLICY)) ?
        env.sb.status_count[int'(jice_ref_spec::ST_POLICY)] : 0;
    n_ok = env.sb.status_count.exists(int'(jice_ref_spec::ST_OK)) ?
        env.sb.status_count[int'(jice_ref_spec::ST_OK)] : 0;
    jice_env_report::info($sformatf(
                          "%s: %0d jobs ST_POLICY, %0d ST_OK; %0d frames POLICY_FAIL",
                          name,
                          n_policy,
                          n_ok,
                          env.inl_sb.flag_count[jice_ref_inline::EsPolicyFail]
                          ));
    if (n_policy == 0 || n_ok == 0) begin
      jice_env_report::error({name, ": jobs must end both with ST_POLICY and with ST_OK"});
    end
    if (env.inl_sb.flag_count[jice_ref_inline::EsPolicyFail] == 0 || env.inl_sb.good_count == 0)
    begin
      jice_env_report::error(
        {name, ": frames must leave both with POLICY_FAIL and without a", " flag"});
    end
  endfunction

endclass : jice_test_keys_policy
