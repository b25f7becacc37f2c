// top_inline_errors: every start error and end error of the inline port specification
// ("Errors"), each followed by good frames of the same context that must be unaffected.
// Start errors: MALFORMED from the sideband (MODE 3; CONF_OFFSET in INL_INTEGRITY and INL_CONF;
// AAD_LEN 0, 19, 65, 255; each reserved bit; CTX not below NumContexts where the configuration
// has fewer than 256 contexts), NO_KEY (never installed, after zeroize one, after zeroize all),
// POLICY_FAIL (inline not allowed; protect or validate not allowed), PN_EXHAUST (after PN
// 0xFFFF_FFFF; the state stays exhausted, validation still works, a new install restarts);
// every such frame leaves zeroed at its length and consumes no PN. End errors: protect shorter
// than AAD_LEN (every length 1..AAD_LEN-1: no ICV, the PN consumed), validate shorter than
// AAD_LEN + 16 (every length 1..AAD_LEN+15; 16 bytes leave as the null beat), frames of 16,383
// bytes (good) and 16,384 and 16,400 bytes (MALFORMED), ICV_FAIL and REPLAY_FAIL. The PN
// threshold event (IRQ_STATUS.INL_PN, INL_PN_CTX first event kept, W1C clear, irq_o) and the
// frame counters (at the end, and with +step_counters after each drained step as well) are
// checked against the model.
// CTX_ERR (an uncorrectable context-word error) is covered by top_keys_ecc and top_inline_ecc.
class jice_test_inline_errors extends jice_test_inline_base;

  bit step_counters;  // +step_counters: the frame counters also after each drained step

  function new(jice_env env);
    super.new("top_inline_errors", env);
    max_cycles    = 3_000_000;
    step_counters = $test$plusargs("step_counters");
  endfunction

  // The port has drained: with +step_counters the frame counters are compared too (the register
  // reads and the wait shift the later frames against the egress backpressure pattern)
  task step(string what);
    if (step_counters) drained(what);
    else env.wait_frames();
  endtask

  function void good_pair(bit [7:0] ctx, int unsigned len = 64);
    jice_inl_frame f;
    f = protect_frame(ctx, jice_ref_inline::ModeConf, 0, 20, len);
    send(f, 0);
    // validate at the receive state's next PN: always passes
    f = validate_frame(ctx, jice_ref_inline::ModeConfOfs, 30, 28, len,
                       env.inl_model.rx_next_pn[ctx][31:0]);
    send(f, 0);
  endfunction

  // A frame with a bad sideband word (start error MALFORMED); the sideband is changed after
  // the frame is built
  function void bad_sideband(bit [7:0] ctx, bit dir, string what, bit [1:0] mode, int unsigned ofs,
                             int unsigned aad_len, bit [11:0] reserved, int ctx_override = -1);
    jice_inl_frame f;
    f = protect_frame(ctx, jice_ref_inline::ModeConf, 0, 20, 70);
    f.name           = {name, " ", what};
    f.sb.dir         = dir;
    f.sb.mode        = mode;
    f.sb.conf_offset = 7'(ofs);
    f.sb.aad_len     = 8'(aad_len);
    f.sb.reserved    = reserved;
    if (ctx_override >= 0) f.sb.ctx = 8'(ctx_override);
    send(f, FlagMalformed);
  endfunction

  virtual task body();
    bit [7:0]     c_a;
    bit [7:0]     c_b;
    bit [7:0]     c_pol;
    bit [7:0]     c_exh;
    bit [7:0]     c_none;
    jice_policy_t pol;
    jice_inl_frame f;
    bring_up(1, 4);
    env.snk.set_backpressure(80, 1);
    c_a    = 8'(SpecNumContexts - 1);
    c_b    = 8'(SpecNumContexts - 2);
    c_pol  = 8'(SpecNumContexts - 3);
    c_exh  = 8'(SpecNumContexts - 4);
    c_none = 8'(SpecNumContexts - 5);
    setup_sa(c_a, KEY_128, 32'd2, 32'd10);
    setup_sa(c_b, KEY_256, 32'd0, 32'd1);
    good_pair(c_a);

    // ---- MALFORMED from the sideband: no context request, no PN consumed
    for (int unsigned d = 0; d < 2; d++) begin
      bad_sideband(c_a, d[0], "mode 3", 2'd3, 0, 20, '0);
      bad_sideband(c_a, d[0], "offset in integrity", jice_ref_inline::ModeIntegrity, 30, 20, '0);
      bad_sideband(c_a, d[0], "offset in conf", jice_ref_inline::ModeConf, 1, 20, '0);
      bad_sideband(c_a, d[0], "AAD_LEN 0", jice_ref_inline::ModeConf, 0, 0, '0);
      bad_sideband(c_a, d[0], "AAD_LEN 19", jice_ref_inline::ModeConf, 0, 19, '0);
      bad_sideband(c_a, d[0], "AAD_LEN 65", jice_ref_inline::ModeConfOfs, 0, 65, '0);
      bad_sideband(c_a, d[0], "AAD_LEN 255", jice_ref_inline::ModeIntegrity, 0, 255, '0);
      // bit 0 is not reserved: on a frame's last beat it is RX_ERR (top_inline_upstream)
      for (int unsigned b = 1; b < 12; b++) begin
        bad_sideband(c_a, d[0], $sformatf("reserved bit %0d", b), jice_ref_inline::ModeConf, 0, 20,
                     12'(1 << b));
      end
      if (SpecNumContexts < 256) begin
        bad_sideband(c_a, d[0], "context out of range", jice_ref_inline::ModeConf, 0, 20, '0,
                     SpecNumContexts);
        bad_sideband(c_a, d[0], "context 255", jice_ref_inline::ModeConf, 0, 20, '0, 255);
      end
    end
    good_pair(c_a);

    // ---- NO_KEY: never installed, zeroize one, zeroize all
    f = protect_frame(c_none, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, FlagNoKey);
    peer.install(c_none, KEY_128, jice_env::rand_key(KEY_128), rand_sci());
    f = validate_frame(c_none, jice_ref_inline::ModeConf, 0, 20, 64, 32'd1);
    send(f, FlagNoKey);
    zeroize_sa(c_b);
    f = protect_frame(c_b, jice_ref_inline::ModeIntegrity, 0, 28, 100);
    send(f, FlagNoKey);
    f = validate_frame(c_b, jice_ref_inline::ModeConf, 0, 28, 100, 32'd5);
    send(f, FlagNoKey);
    good_pair(c_a);
    step($sformatf("%s step 1", name));
    env.inline_key_op(KL_ZERO_ALL, '0, KEY_128, '0);
    f = protect_frame(c_a, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, FlagNoKey);
    f = validate_frame(c_a, jice_ref_inline::ModeConf, 0, 20, 64, 32'd50);
    send(f, FlagNoKey);
    setup_sa(c_a, KEY_128, 32'd2, 32'd10);
    setup_sa(c_b, KEY_256, 32'd0, 32'd1);
    good_pair(c_a);
    good_pair(c_b);

    // ---- POLICY_FAIL
    pol = jice_policy_all();
    pol.allow_inline = 1'b0;
    setup_sa(c_pol, KEY_128, 32'd0, 32'd1, pol);
    f = protect_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, FlagPolicy);
    f = validate_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64, 32'd1);
    send(f, FlagPolicy);
    pol = jice_policy_all();
    pol.allow_encrypt = 1'b0;
    setup_sa(c_pol, KEY_256, 32'd0, 32'd1, pol);
    f = protect_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, FlagPolicy);
    f = validate_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64, 32'd1);
    send(f, 0);
    pol = jice_policy_all();
    pol.allow_decrypt = 1'b0;
    setup_sa(c_pol, KEY_128, 32'd0, 32'd7, pol);
    f = validate_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64, 32'd7);
    send(f, FlagPolicy);
    f = protect_frame(c_pol, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, 0);
    // the look-aside path bits do not concern the inline port
    pol = jice_policy_all();
    pol.allow_lookaside = 1'b0;
    pol.queues = '0;
    pol.gmac_only = 1'b1;
    setup_sa(c_pol, KEY_128, 32'd0, 32'd1, pol);
    good_pair(c_pol);

    // ---- PN_EXHAUST and the PN threshold event
    env.sw.set_irq_enable(32'(1) << jice_regmap_pkg::IrqEnableInlPnLsb);
    set_pn_thresh(32'hffff_fffe);
    setup_sa(c_exh, KEY_256, 32'd0, 32'hffff_fffd);
    for (int unsigned i = 0; i < 3; i++) begin
      f = protect_frame(c_exh, jice_ref_inline::ModeConf, 0, 28, 40 + i);
      send(f, 0);  // PNs 0xFFFF_FFFD, 0xFFFF_FFFE (threshold), 0xFFFF_FFFF
    end
    for (int unsigned i = 0; i < 3; i++) begin
      f = protect_frame(c_exh, jice_ref_inline::ModeIntegrity, 0, 20, 50);
      send(f, FlagPnExhaust);  // exhausted; the state stays exhausted
    end
    f = validate_frame(c_exh, jice_ref_inline::ModeConf, 0, 20, 64, 32'hffff_fffd);
    send(f, 0);  // validation does not use the transmit PN
    step($sformatf("%s step 2", name));
    check_pn_event("threshold PN 0xFFFF_FFFE");
    repeat (40) @(posedge env.rst_vif.apb_clk);
    if (!env.apb_vif.irq) jice_env_report::error("irq_o low with IRQ_STATUS.INL_PN enabled");
    // a second context reaching the threshold does not replace the first event
    setup_sa(c_a, KEY_128, 32'd0, 32'hffff_fffe);
    f = protect_frame(c_a, jice_ref_inline::ModeConf, 0, 20, 64);
    send(f, 0);
    step($sformatf("%s step 3", name));
    check_pn_event("second threshold event");
    clear_pn_event();
    check_pn_event("after W1C");
    set_pn_thresh(32'd12);
    setup_sa(c_exh, KEY_128, 32'd0, 32'd10);  // a new install restarts the PN
    for (int unsigned i = 0; i < 4; i++) begin
      f = protect_frame(c_exh, jice_ref_inline::ModeConf, 0, 20, 64);
      send(f, 0);  // PNs 10..13: 12 is the threshold
    end
    step($sformatf("%s step 4", name));
    check_pn_event("threshold PN 12 on a new install");
    clear_pn_event();
    env.sw.set_irq_enable('0);
    set_pn_thresh(32'hc000_0000);

    setup_sa(c_a, KEY_128, 32'd0, 32'd1);

    // ---- frame length limits: 16,383 bytes are legal, more is MALFORMED
    env.snk.set_backpressure(95);
    f = protect_frame(c_b, jice_ref_inline::ModeConf, 0, 20, 16383 - 20);
    send(f, 0);
    f = protect_frame(c_b, jice_ref_inline::ModeIntegrity, 0, 20, 16384 - 20);
    send(f, FlagMalformed);
    f = protect_frame(c_b, jice_ref_inline::ModeConfOfs, 50, 28, 16400 - 28);
    send(f, FlagMalformed);
    f = validate_frame(c_b, jice_ref_inline::ModeConf, 0, 20, 16383 - 36,
                       env.inl_model.rx_next_pn[c_b][31:0]);
    send(f, 0);
    good_pair(c_b);
    env.snk.set_backpressure(80, 1);

    // ---- ICV_FAIL and REPLAY_FAIL, each mode
    for (int unsigned m = 0; m < 3; m++) begin
      bit [31:0] pn;
      pn = env.inl_model.rx_next_pn[c_a][31:0];
      f = validate_frame(c_a, 2'(m), (m == 2) ? 30 : 0, 20, 90, pn + 1, FORGE_ICV);
      send(f, FlagIcv);
      f = validate_frame(c_a, 2'(m), (m == 2) ? 50 : 0, 28, 90, pn + 2, FORGE_TEXT);
      send(f, FlagIcv);
      f = validate_frame(c_a, 2'(m), 0, 20, 90, pn);
      send(f, 0);
      f = validate_frame(c_a, 2'(m), 0, 20, 90, pn);
      send(f, FlagReplay);
    end
    // ---- end errors: protect shorter than AAD_LEN, validate shorter than AAD_LEN + 16 or
    // longer than 16,383 bytes: more MALFORMED validated frames than the context store's frame-end
    // queue holds, then good frames, so each must keep the frame ends of the store in step
    env.snk.set_backpressure(95);
    f = validate_frame(c_b, jice_ref_inline::ModeConf, 0, 20, 16384 - 36, 32'd9000);
    send(f, FlagMalformed);
    f = validate_frame(c_b, jice_ref_inline::ModeConf, 0, 20, 16400 - 36, 32'd9001);
    send(f, FlagMalformed);
    good_pair(c_b);
    env.snk.set_backpressure(80, 1);
    setup_sa(c_a, KEY_128, 32'd0, 32'd1);
    for (int unsigned n = 1; n < 28; n++) begin
      f = protect_frame(c_a, jice_ref_inline::ModeConf, 0, 28, 0, n);
      send(f, FlagMalformed);
    end
    good_pair(c_a);
    for (int unsigned n = 1; n < 28 + 16; n++) begin
      if (n <= 16) begin
        // no body: random bytes, or an ICV alone
        f         = new($sformatf("%s-validate-%0d", name, n));
        f.sb      = make_sb(c_a, jice_ref_inline::DirValidate, jice_ref_inline::ModeConf, 0, 28,
                            env.inl_model.rx_next_pn[c_a][31:0]);
        f.ingress = jice_job::rand_bytes(n);
      end else begin
        f = validate_frame(
          c_a,
          jice_ref_inline::ModeConf,
          0,
          28,
          0,
          env.inl_model.rx_next_pn[c_a][31:0] + 32'd100,
          FORGE_NONE,
          n - 16
        );
      end
      send(f, FlagMalformed);
    end
    good_pair(c_a);

    good_pair(c_a);
    good_pair(c_b);
    env.wait_frames();
    finish_inline(name);
    jice_env_report::info($sformatf("%s: %0d frames", name, n_frames));
  endtask

endclass : jice_test_inline_errors
