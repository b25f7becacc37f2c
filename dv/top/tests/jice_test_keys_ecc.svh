// top_keys_ecc: SECDED errors in the context store's RAMs, injected through the test backdoor of
// the store's specification (section "ECC"; jice_ecc_bind flips stored bits, in the flop or
// the ASAP7 macro mapping that the build has), with look-aside jobs and inline frames of clean
// contexts running between them.
//   1. Single-bit errors in several code words of a look-aside context's key word (key, H^1,
//      SCI, a check bit): every job of the context is exact (model without error); the first
//      job's read corrects the word and the store writes it back, so CTX_ECC_CORR counts one
//      for it and nothing for the jobs after it.
//   2. Single-bit errors in an inline context's key word and PN word: every frame exact; the
//      first frame's key read and PN read correct and write back both words, so CTX_ECC_CORR
//      counts two for it and nothing for the frames after it.
//   3. A double-bit error in one code word of a look-aside context's key word: its jobs end with
//      ST_CTX_ERR (the model's prediction for a context whose word is uncorrectable), jobs of
//      other contexts run, IRQ_STATUS.CTX_ECC is set (W1C), CTX_ECC_CORR does not move; a new
//      install of the context rewrites the word and its jobs run again.
//   4. The same on an inline context: its frames leave flagged CTX_ERR alone (inline model), its
//      jobs end ST_CTX_ERR; a new install clears it.
//   5. A double-bit error in code word 0 of an inline context's PN word: protect frames leave
//      flagged CTX_ERR alone and consume no PN, look-aside jobs of the context (clean key word)
//      run exact, IRQ_STATUS.CTX_ECC is set, CTX_ECC_CORR does not move; a new install rewrites
//      the word (its read of the replaced word finds the error and sets CTX_ECC once more) and
//      protect frames run again from its initial PN, CTX_ECC clear. (Frame ends on such a word,
//      REPLAY_FAIL without an update, are not predicted by the inline model and not sent.)
//   6. A double-bit error in code word 3 of the key word of the first and of the last context:
//      jobs end with ST_CTX_ERR, and CTX_ECC_ERR names the context, the key word and code word 3.
// After every uncorrectable case CTX_ECC_ERR holds the first event (valid, word, code word,
// context, as the register map and the store's ECC section give them) until the W1C of
// IRQ_STATUS.CTX_ECC, and reads not valid after it.
// Expected counter values come from the specification's counting rule, never from the design.
class jice_test_keys_ecc extends jice_test_keys_base;

  // Context word layout (context store specification, "Context word layout" and "ECC")
  localparam int unsigned Q = SpecGhashLanes;
  localparam int unsigned KeyDataBits = 256 + 128 * Q + 114;  // U
  localparam int unsigned CheckLsb = KeyDataBits;  // check bits of code word i at U + 8 i
  localparam int unsigned SciLsb = 256 + 128 * Q;  // the IV base (SCI || 0^32)
  localparam int unsigned PnCheckLsb = 163;

  localparam bit [7:0] CtxClean = 8'd0;  // look-aside, never corrupted
  localparam bit [7:0] CtxCorr = 8'd1;  // look-aside, single-bit errors
  localparam bit [7:0] CtxUncorr = 8'd2;  // look-aside, double-bit error
  localparam bit [7:0] CtxInlCorr = 8'd4;  // inline, single-bit errors
  localparam bit [7:0] CtxInlUncorr = 8'd5;  // inline, double-bit error
  localparam bit [7:0] CtxInlClean = 8'd6;  // inline, never corrupted
  localparam bit [7:0] CtxInlPn = 8'd7;  // inline, double-bit error in the PN word

  bit [31:0] corr_count;  // CTX_ECC_CORR as the specification's rule gives it

  function new(jice_env env);
    super.new("top_keys_ecc", env);
    max_cycles = 4_000_000;
    corr_count = '0;
  endfunction

  virtual task body();
    if (!jice_ecc_probe::present) begin
      jice_env_report::error({name, ": the RAM backdoor (jice_ecc_bind) is not in the build"});
      return;
    end
    la_ctx.delete();
    la_ctx.push_back(CtxClean);
    inl_ctx.delete();
    inl_ctx.push_back(CtxInlClean);
    bring_up(SpecNumQueues, 5);
    env.slv.set_random(30, 80);
    env.snk.set_backpressure(85);
    install_keys(3);
    new_sa(CtxInlCorr);
    new_sa(CtxInlUncorr);
    new_sa(CtxInlClean);
    new_sa(CtxInlPn);
    check_counter("after the installs");
    single_key();
    single_inline();
    double_key();
    double_inline();
    double_pn();
    first_last();
    drain();
    finish_inline(name);
    check_counter("at the end");
    env.sw.check_irq();
    jice_env_report::info(
      $sformatf("%s: %0d bits flipped, CTX_ECC_CORR %0d", name, jice_ecc_probe::flips, corr_count));
  endtask

  // CTX_ECC_CORR against the count of the specification's rule
  task check_counter(string what);
    env.sw.wait_all();
    repeat (30) @(posedge env.rst_vif.clk);
    env.apb.read_check(jice_regmap_pkg::RegCtxEccCorr, corr_count, '1, {
                       name, ": CTX_ECC_CORR ", what});
  endtask

  // IRQ_STATUS.CTX_ECC against exp, and with it CTX_ECC_ERR (the first uncorrectable event:
  // PN word pn_word, code word cw, context c), then cleared (W1C): CTX_ECC_ERR not valid after it
  task check_ecc_irq(bit exp, string what, bit pn_word = 1'b0, int unsigned cw = 0,
                     int unsigned c = 0);
    bit [31:0] v;
    bit [31:0] cap;
    repeat (30) @(posedge env.rst_vif.clk);
    cap = '0;
    if (exp) begin
      cap[jice_regmap_pkg::CtxEccErrValidLsb] = 1'b1;
      cap[jice_regmap_pkg::CtxEccErrPnWordLsb] = pn_word;
      cap[jice_regmap_pkg::CtxEccErrCodeWordLsb+:jice_regmap_pkg::CtxEccErrCodeWordWidth] = 5'(cw);
      cap[jice_regmap_pkg::CtxEccErrCtxLsb+:jice_regmap_pkg::CtxEccErrCtxWidth] = 8'(c);
    end
    // not valid: the fields keep their last value, only VALID is checked
    env.apb.read_check(jice_regmap_pkg::RegCtxEccErr, cap,
                       exp ? '1 : (32'd1 << jice_regmap_pkg::CtxEccErrValidLsb), {
                       name, ": CTX_ECC_ERR ", what});
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    if (v[jice_regmap_pkg::IrqStatusCtxEccLsb] != exp) begin
      jice_env_report::error($sformatf(
                             "%s: IRQ_STATUS.CTX_ECC is %0d %s, expected %0d",
                             name,
                             v[jice_regmap_pkg::IrqStatusCtxEccLsb],
                             what,
                             exp
                             ));
    end
    env.apb.write(jice_regmap_pkg::RegIrqStatus, 32'd1 << jice_regmap_pkg::IrqStatusCtxEccLsb);
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    if (v[jice_regmap_pkg::IrqStatusCtxEccLsb]) begin
      jice_env_report::error({name, ": IRQ_STATUS.CTX_ECC still set after its W1C write"});
    end
    env.apb.read_check(jice_regmap_pkg::RegCtxEccErr, '0,
                       32'd1 << jice_regmap_pkg::CtxEccErrValidLsb, {
                       name, ": CTX_ECC_ERR after the W1C of CTX_ECC ", what});
  endtask

  // 6. A double-bit error in code word 3 of the key word of the first and the last context
  task first_last();
    int unsigned bits[$];
    int unsigned c;
    for (int unsigned n = 0; n < 2; n++) begin
      c = (n == 0) ? 0 : SpecNumContexts - 1;
      if (c != CtxClean) install_keys(1, c);
      quiet(8'(c));
      bits = '{64 * 3 + 1, 64 * 3 + 40};  // both in code word 3 (key bits 255:192)
      jice_ecc_probe::flip(1'b0, 8'(c), bits);
      env.sb.set_ctx_err(8'(c), 1'b1);
      jobs_on(8'(c), SpecNumQueues, ST_CTX_ERR);
      check_counter($sformatf("after jobs on ctx %0d with a double-bit error", c));
      check_ecc_irq(1'b1, $sformatf("after reads of the uncorrectable key word of ctx %0d", c),
                    1'b0, 3, c);
      install_keys(1, c);
      jobs_on(8'(c), SpecNumQueues, ST_OK);
      check_ecc_irq(1'b0, $sformatf("after the new install of ctx %0d", c));
    end
  endtask

  // A job of every kind in turn (i) on ctx, with the status it must end with
  function jice_job kind_job(int unsigned i, bit [7:0] ctx, jice_status_e exp);
    jice_job j;
    j = new_job(
      i % SpecNumQueues,
      ctx,
      1'b0,
      (i % 3 == 0) ? 20 : 12,
      $urandom_range(
        80
      ),
      (i % 4 == 2) ? 0 : $urandom_range(
        600, 1
      ),
      16,
      i % 4 == 2,
      1'b0
    );
    if (i % 4 == 1) make_decrypt(j);
    j.expect_status(exp);
    return j;
  endfunction

  // Jobs on ctx over every queue, each followed by a job of the clean context; wait for all
  task jobs_on(bit [7:0] ctx, int unsigned n, jice_status_e exp);
    for (int unsigned i = 0; i < n; i++) begin
      post_job(kind_job(i, ctx, exp), 1'b1);
      if (ctx != CtxClean) post_job(kind_job(i + 1, CtxClean, ST_OK), 1'b1);
    end
    env.sw.wait_all();
  endtask

  // Frames on an inline context, with the flags they must leave with, between frames of the
  // clean inline context; wait for all of them
  task frames_on(bit [7:0] ctx, int unsigned n, flags_t exp);
    for (int unsigned i = 0; i < n; i++) begin
      send(good_frame(ctx, 300), exp);
      send(good_frame(CtxInlClean, 300), '0);
      while (env.src.pending() > 4) @(posedge env.rst_vif.clk);
    end
    env.wait_frames();
  endtask

  // Wait until no job of ctx is outstanding (the flip then lands between its jobs)
  task quiet(bit [7:0] ctx);
    env.sw.wait_all();
  endtask

  // 1. Single-bit errors in four code words of a look-aside key word and one check bit
  task single_key();
    int unsigned bits[$];
    int unsigned n;
    quiet(CtxCorr);
    bits = '{10, 200, 256 + 77, SciLsb + 5, CheckLsb + 8 * 1 + 2};
    jice_ecc_probe::flip(1'b0, CtxCorr, bits);
    n = 4 * SpecNumQueues;
    jobs_on(CtxCorr, 1, ST_OK);
    corr_count += 1;  // the first read corrects the word, which is then written back
    check_counter("after a job on a key word with single-bit errors");
    jobs_on(CtxCorr, n, ST_OK);
    check_counter("after jobs on the written-back key word");
    check_ecc_irq(1'b0, "after single-bit errors only");
  endtask

  // 2. Single-bit errors in an inline context's key word and PN word
  task single_inline();
    int unsigned kbits[$];
    int unsigned pbits[$];
    int unsigned n;
    env.sa_busy[CtxInlCorr] = 1'b1;
    env.wait_frames_ctx(CtxInlCorr);
    kbits = '{77, 256 + 128 + 9};
    pbits = '{40, PnCheckLsb + 9};  // code word 0 data bit, code word 1 check bit
    jice_ecc_probe::flip(1'b0, CtxInlCorr, kbits);
    jice_ecc_probe::flip(1'b1, CtxInlCorr, pbits);
    env.sa_busy[CtxInlCorr] = 1'b0;
    n = 12;
    frames_on(CtxInlCorr, 1, '0);
    // the first frame start corrects the key word and the first PN read both PN code words;
    // both words are written back, one count each
    corr_count += 2;
    check_counter("after a frame on words with single-bit errors");
    frames_on(CtxInlCorr, n, '0);
    check_counter("after frames on the written-back words");
  endtask

  // 3. A double-bit error in one code word of a look-aside key word
  task double_key();
    int unsigned bits[$];
    quiet(CtxUncorr);
    bits = '{130, 150};  // both in code word 2
    jice_ecc_probe::flip(1'b0, CtxUncorr, bits);
    env.sb.set_ctx_err(CtxUncorr, 1'b1);
    jobs_on(CtxUncorr, 2 * SpecNumQueues, ST_CTX_ERR);
    jobs_on(CtxClean, SpecNumQueues, ST_OK);
    check_counter("after jobs on a key word with a double-bit error");
    check_ecc_irq(1'b1, "after reads of an uncorrectable key word", 1'b0, 2, CtxUncorr);
    // a new install rewrites the word
    install_keys(1, CtxUncorr);
    jobs_on(CtxUncorr, SpecNumQueues, ST_OK);
    check_ecc_irq(1'b0, "after the new install");
  endtask

  // 4. A double-bit error in an inline context's key word: frames CTX_ERR, jobs ST_CTX_ERR
  task double_inline();
    int unsigned bits[$];
    env.sa_busy[CtxInlUncorr] = 1'b1;
    env.wait_frames_ctx(CtxInlUncorr);
    quiet(CtxInlUncorr);
    bits = '{256 + 64 + 3, 256 + 64 + 60};  // both in code word 5 (H^1 bits 127:64)
    jice_ecc_probe::flip(1'b0, CtxInlUncorr, bits);
    env.inl_model.ctx_err[CtxInlUncorr] = 1'b1;
    env.sb.set_ctx_err(CtxInlUncorr, 1'b1);
    env.sa_busy[CtxInlUncorr] = 1'b0;
    frames_on(CtxInlUncorr, 8, flags_t'(1 << jice_ref_inline::EsCtxErr));
    jobs_on(CtxInlUncorr, SpecNumQueues, ST_CTX_ERR);
    check_counter("after frames on a key word with a double-bit error");
    check_ecc_irq(1'b1, "after frame starts on an uncorrectable key word", 1'b0, 5, CtxInlUncorr);
    new_sa(CtxInlUncorr);
    frames_on(CtxInlUncorr, 4, '0);
    check_ecc_irq(1'b0, "after the new install of the inline context");
  endtask

  // 5. A double-bit error in code word 0 of an inline context's PN word: protect frames only
  task double_pn();
    int unsigned bits[$];
    env.sa_busy[CtxInlPn] = 1'b1;
    env.wait_frames_ctx(CtxInlPn);
    quiet(CtxInlPn);
    bits = '{3, 50};  // both in code word 0 (rx_lowest bits 3 and 50)
    jice_ecc_probe::flip(1'b1, CtxInlPn, bits);
    // the inline model's uncorrectable-context flag gives a protect start CTX_ERR alone
    env.inl_model.ctx_err[CtxInlPn] = 1'b1;
    env.sa_busy[CtxInlPn] = 1'b0;
    protect_on(CtxInlPn, 6, flags_t'(1 << jice_ref_inline::EsCtxErr));
    // the key word is clean: look-aside jobs of the context are not affected
    jobs_on(CtxInlPn, SpecNumQueues, ST_OK);
    check_counter("after protect starts on a PN word with a double-bit error");
    check_ecc_irq(1'b1, "after protect starts on an uncorrectable PN word", 1'b1, 0, CtxInlPn);
    // the install's write reads the PN word it replaces (for the replaced receive state): a read
    // of the uncorrectable word, which sets CTX_ECC again and leaves no replaced state
    new_sa(CtxInlPn);
    check_ecc_irq(1'b1, "after the install that read the replaced uncorrectable PN word", 1'b1, 0,
                  CtxInlPn);
    protect_on(CtxInlPn, 4, '0);
    check_ecc_irq(1'b0, "after protect frames on the rewritten PN word");
  endtask

  // Protect frames on ctx with the flags they must leave with, between good frames of the clean
  // inline context; wait for all of them
  task protect_on(bit [7:0] ctx, int unsigned n, flags_t exp);
    for (int unsigned i = 0; i < n; i++) begin
      send(protect_frame(ctx, 2'($urandom_range(2)), 0, 20, $urandom_range(300, 1)), exp);
      send(good_frame(CtxInlClean, 300), '0);
      while (env.src.pending() > 4) @(posedge env.rst_vif.clk);
    end
    env.wait_frames();
  endtask

endclass : jice_test_keys_ecc
