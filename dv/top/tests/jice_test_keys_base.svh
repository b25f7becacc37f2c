// Base of the key lifecycle tests: look-aside traffic on a set of contexts across every queue
// (random jobs of every kind, the scoreboard admitting per job only the key versions its
// context read may have returned), good inline frames on a second set of contexts (protected
// and validated, each predicted with one key state: the key operations of these contexts go
// through jice_env::inline_key_op, between their frames), key-load helpers that record whether
// work was waiting, and the checks that the key tests share: the context store probe is in the
// build, and the scoreboard saw jobs between a request and its response.
class jice_test_keys_base extends jice_test_inline_base;

  bit [7:0] la_ctx[$];  // contexts of the look-aside jobs
  bit [7:0] inl_ctx[$];  // contexts of the inline frames
  int unsigned la_max_len;  // longest AAD and text of a random job
  bit la_stop;  // the look-aside thread stops posting
  bit frames_stop;  // the frame thread stops queuing
  int unsigned la_posted;
  int unsigned frames_queued;
  int unsigned key_ops_done;

  function new(string name, jice_env env);
    super.new(name, env);
    la_max_len    = 2048;
    la_stop       = 1'b0;
    frames_stop   = 1'b0;
    la_posted     = 0;
    frames_queued = 0;
    key_ops_done  = 0;
  endfunction

  // Contexts first..first+n-1 (within the configuration)
  static function void ctx_range(ref bit [7:0] list[$], input int unsigned first,
                                 input int unsigned n);
    list.delete();
    for (int unsigned c = first; c < first + n && c < SpecNumContexts; c++) list.push_back(8'(c));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Look-aside traffic
  // ---------------------------------------------------------------------------------------------
  // A random job on ctx (as jice_test_base::rand_job, on a given context)
  function jice_job la_job(int unsigned q, bit [7:0] ctx, int unsigned max_len);
    jice_job     j;
    int unsigned kind;
    int unsigned tags[$] = '{4, 8, 12, 13, 14, 15, 16};
    int unsigned iv_len;
    kind   = $urandom_range(99);
    iv_len = ($urandom_range(1) == 0) ? 12 : $urandom_range(64, 1);
    j = new_job(q, ctx, 1'b0, iv_len, rand_len(max_len), rand_len(max_len),
                tags[$urandom_range(tags.size() - 1)], kind >= 85, $urandom_range(1) == 1);
    j.aligned  = ($urandom_range(4) == 0);
    j.max_segs = $urandom_range(MaxListEntries, 1);
    if (j.gmac) j.text.delete();
    if (kind >= 45 && kind < 85) make_decrypt(j, kind >= 80);
    return j;
  endfunction

  // Post a job (waiting for ring space) and ring its doorbell now and then
  task post_job(jice_job j, bit ring = 1'b0);
    if (env.sw.space(j.q) == 0) env.sw.wait_space(j.q);
    j.build(env.mem, env.alloc);
    env.sw.post(j);
    la_posted++;
    if (ring || $urandom_range(2) == 0) env.sw.doorbell(j.q);
  endtask

  // Random jobs on la_ctx across every queue until n are posted or la_stop; completions are
  // polled as the rings fill and at random
  task la_traffic(int unsigned n, int unsigned gap_max = 200);
    for (int unsigned i = 0; i < n && !la_stop; i++) begin
      jice_job j;
      j = la_job($urandom_range(SpecNumQueues - 1), la_ctx[$urandom_range(la_ctx.size()-1)],
                 la_max_len);
      post_job(j);
      if ($urandom_range(7) == 0) begin
        foreach (env.sw.qs[q]) begin
          int unsigned got;
          env.sw.doorbell(q);
          env.sw.poll(q, got);
        end
      end
      repeat ($urandom_range(gap_max)) @(posedge env.rst_vif.clk);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Inline frames
  // ---------------------------------------------------------------------------------------------
  // A new security association on an inline context: random key size, window and initial PN
  task new_sa(bit [7:0] ctx, jice_policy_t pol = jice_policy_all());
    bit [31:0] window;
    window = ($urandom_range(1) == 0) ? 32'd0 : 32'($urandom_range(16, 1));
    setup_sa(ctx, jice_env::rand_key_size(), window, 32'($urandom_range(1000, 1)), pol);
    key_ops_done++;
  endtask

  // A good frame on ctx: protected, or protected by the peer and validated in order
  function jice_inl_frame good_frame(bit [7:0] ctx, int unsigned max_user = 600);
    bit [1:0]    mode;
    int unsigned ofs;
    int unsigned aad;
    int unsigned user;
    mode = 2'($urandom_range(2));
    ofs  = (mode == jice_ref_inline::ModeConfOfs) ? $urandom_range(50) : 0;
    aad  = ($urandom_range(1) == 0) ? 20 : 28;
    user = $urandom_range(max_user, 1);
    if ($urandom_range(1) == 0) return protect_frame(ctx, mode, ofs, aad, user);
    return validate_frame(ctx, mode, ofs, aad, user, 32'(env.inl_model.rx_next_pn[ctx]));
  endfunction

  // Good frames on the free contexts of inl_ctx until n are queued or frames_stop
  task frame_traffic(int unsigned n, int unsigned gap_max = 300);
    while (frames_queued < n && !frames_stop) begin
      bit [7:0] ctx;
      ctx = inl_ctx[$urandom_range(inl_ctx.size()-1)];
      if (env.ctx_free(ctx) && env.inl_model.installed[ctx]) begin
        send(good_frame(ctx));
        frames_queued++;
      end
      while (env.src.pending() > 4) @(posedge env.rst_vif.clk);
      repeat ($urandom_range(gap_max, 1)) @(posedge env.rst_vif.clk);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  function bit ctx_probe_ok();
    if (!jice_ctx_probe::present) begin
      jice_env_report::error({
                             name,
                             ": the context store probe (jice_ctx_bind) is not in the",
                             " build: the test cannot see the store's state"
                             });
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Jobs landed between a key-load request and its response with outcomes that differ by
  // version (else the ordering check never had a choice to make)
  function void check_windows();
    jice_env_report::info($sformatf(
                          "%s: %0d jobs across a key-load operation (%0d old, %0d new version)",
                          name,
                          env.sb.ambiguous,
                          env.sb.took_older,
                          env.sb.took_newer
                          ));
    if (env.sb.ambiguous == 0) begin
      jice_env_report::error({
                             name,
                             ": no job completed with more than one admissible key",
                             " version: the ordering check was not exercised"
                             });
    end
  endfunction

  // Every posted job completed, every frame left
  task drain();
    env.sw.wait_all();
    env.wait_frames();
  endtask

endclass : jice_test_keys_base
