// top_inline_xpn: extended packet numbering on the inline port (IEEE Std 802.1AE-2018, cipher
// suites GCM-AES-XPN-128 and -256; programming model, "Key-load port"; inline port
// specification, "Transmit PN" and "Receive replay state"). Every expected egress frame and
// flag comes from the reference model (jice_ref_inline with XPN, itself checked against scapy's
// MACsec layer by the model's unit test); the test states the flags it means each frame to get
// and the model must agree.
// * Round trip in both directions: XPN contexts of both key sizes in every mode (integrity only,
//   confidentiality, confidentiality with the offsets 30 and 50) protect frames from initial PN
//   2^32 - 2, so their PNs cross 2^32 (the SecTAG's 32 bits wrap to 0); the transmitter model
//   protects the same frames for a receiving context of the same key, SSCI and salt, which
//   validates them.
// * PN recovery across 2^32: from a lowest acceptable PN just below 2^32, frames of the lowest's
//   epoch and of the epoch above it; a frame just below the window (its 32 bits below the
//   lowest's) is recovered into the epoch above and fails its ICV; frames at the lowest and just
//   above it pass; with a window of 8, late frames in the window pass and keep the state. Each
//   of these frames starts after the earlier frames of its context have left, since the
//   recovery reads the lowest acceptable PN at the frame start.
// * Forged ICVs, text and SecTAG PNs, replays of a validated PN, PN 0 of the SecTAG in the epoch
//   above 0 (valid for XPN), the epoch past 2^64 - 2^32 that does not exist (REPLAY_FAIL).
// * Exhaustion: the last PN 2^64 - 1 leaves, the next frame gets PN_EXHAUST; a 32-bit context
//   beside it is exhausted past 2^32 - 1.
// * Mixed traffic: XPN and 32-bit contexts interleaved, with installs that switch a context
//   between the suites and a zeroize (frames then NO_KEY), each between two frames of the
//   context.
// The egress has random backpressure; the frame counters are compared at the end.
class jice_test_inline_xpn extends jice_test_inline_base;

  int unsigned n_mixed;

  function new(jice_env env);
    super.new("top_inline_xpn", env);
    max_cycles = 4_000_000;
    n_mixed    = 120;
    void'($value$plusargs("frames=%d", n_mixed));
  endfunction

  // Install an XPN (or, xpn clear, a 32-bit) context and mirror it in the transmitter
  task setup_xpn(bit [7:0] ctx, jice_key_size_e ks, bit xpn, bit [63:0] next_pn,
                 bit [31:0] window = '0, bit [255:0] key = '0, bit [31:0] ssci = '0,
                 bit [95:0] salt = '0);
    jice_sa_t sa;
    if (key == '0) key = jice_env::rand_key(ks);
    sa               = jice_sa_default();
    sa.xpn           = xpn;
    sa.sci           = rand_sci();
    sa.ssci          = (ssci == '0) ? $urandom() : ssci;
    sa.salt          = (salt == '0) ? {$urandom(), $urandom(), $urandom()} : salt;
    sa.replay_window = window;
    sa.next_pn       = next_pn;
    env.inline_key_op(KL_INSTALL, ctx, ks, key, sa);
    sa_of[ctx]  = sa;
    ks_of[ctx]  = ks;
    key_of[ctx] = key;
    peer.install(ctx, ks, key, sa.sci, jice_ref_inline::PolicyAll, window, next_pn, xpn, sa.ssci,
                 sa.salt);
  endtask

  // A protected frame at the 64-bit PN pn from the transmitter, to validate (the sideband and
  // the SecTAG carry pn's low 32 bits); forge changes it after protection
  function jice_inl_frame xpn_frame(bit [7:0] ctx, bit [1:0] mode, int unsigned ofs,
                                    int unsigned aad_len, int unsigned user_len, bit [63:0] pn,
                                    forge_e forge = FORGE_NONE);
    jice_inl_frame   f;
    jice_ref_bytes_t plain;
    jice_ref_bytes_t prot;
    flags_t          pf;
    int unsigned     n;
    int unsigned     b;
    f     = new($sformatf("%s-xpn pn %h", name, pn));
    f.sb  = make_sb(ctx, jice_ref_inline::DirValidate, mode, ofs, aad_len, pn[31:0]);
    plain = make_plain(ctx, mode, aad_len, user_len, pn[31:0]);
    peer.set_tx_next_pn(ctx, {1'b0, pn});
    pf = peer.frame(make_sb(ctx, jice_ref_inline::DirProtect, mode, ofs, aad_len, '0), plain, prot);
    if (pf != '0) jice_env_report::error($sformatf("%s: transmitter model flags %h", name, pf));
    n = prot.size();
    case (forge)
      FORGE_ICV: begin
        b = n - 1 - $urandom_range(15);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_TEXT: begin
        b = $urandom_range(n - 17, aad_len + ofs);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_TAG_PN: begin
        b = 16 + $urandom_range(3);
        prot[b] ^= 8'(1 << $urandom_range(7));
        f.sb.pn = {prot[16], prot[17], prot[18], prot[19]};  // the MAC parses the SecTAG
      end
      default: ;
    endcase
    f.ingress = prot;
    return f;
  endfunction

  function void v(bit [7:0] ctx, bit [63:0] pn, int exp, forge_e forge = FORGE_NONE,
                  bit [1:0] mode = jice_ref_inline::ModeConf, int unsigned ofs = 0,
                  int unsigned user_len = 64);
    jice_inl_frame f;
    f = xpn_frame(ctx, mode, ofs, (mode == jice_ref_inline::ModeIntegrity) ? 20 : 28, user_len, pn,
                  forge);
    if (forge != FORGE_NONE) f.name = {f.name, " forged ", forge.name()};
    send(f, exp);
  endfunction

  // A validated frame sent once the earlier frames of its context have left: its PN is recovered
  // from the lowest acceptable PN at its frame start ("Receive replay state"), which a frame
  // still in flight has not updated yet, while the model recovers it from the state after every
  // earlier frame. The frames of the directed recovery cases cross or sit below the lowest PN's
  // low half, where the two differ.
  task vs(bit [7:0] ctx, bit [63:0] pn, int exp, forge_e forge = FORGE_NONE);
    env.wait_frames_ctx(ctx);
    v(ctx, pn, exp, forge);
  endtask

  function void p(bit [7:0] ctx, int exp, bit [1:0] mode = jice_ref_inline::ModeConf,
                  int unsigned ofs = 0, int unsigned user_len = 64);
    jice_inl_frame f;
    f = protect_frame(ctx, mode, ofs, (mode == jice_ref_inline::ModeIntegrity) ? 20 : 28,
                      user_len);
    f.name = $sformatf("%s protect ctx %0d", name, ctx);
    send(f, exp);
  endfunction

  virtual task body();
    bit [1:0] modes[4];
    int unsigned ofss[4];
    bring_up(1, 4);
    env.snk.ready_pct = 70;
    modes = '{
        jice_ref_inline::ModeIntegrity,
        jice_ref_inline::ModeConf,
        jice_ref_inline::ModeConfOfs,
        jice_ref_inline::ModeConfOfs
    };
    ofss = '{0, 0, 30, 50};

    // Round trip: contexts 0..3 protect (AES-128, AES-256 in turn), 4..7 validate with the
    // same key, SSCI and salt
    for (int unsigned m = 0; m < 4; m++) begin
      jice_key_size_e ks;
      bit [255:0] key;
      bit [31:0] ssci;
      bit [95:0] salt;
      ks   = m[0] ? KEY_256 : KEY_128;
      key  = jice_env::rand_key(ks);
      ssci = $urandom();
      salt = {$urandom(), $urandom(), $urandom()};
      setup_xpn(8'(m), ks, 1'b1, 64'hffff_fffe, 0, key, ssci, salt);
      setup_xpn(8'(4 + m), ks, 1'b1, 64'hffff_fffe, 0, key, ssci, salt);
      for (int unsigned k = 0; k < 4; k++) begin
        p(8'(m), 0, modes[m], ofss[m], 40 + 17 * k);
        v(8'(4 + m), 64'hffff_fffe + 64'(k), 0, FORGE_NONE, modes[m], ofss[m], 40 + 17 * k);
      end
    end
    drained("round trip");
    for (int unsigned m = 0; m < 4; m++) begin
      if (env.inl_model.tx_next_pn[m] != 65'h1_0000_0002) begin
        jice_env_report::error(
          $sformatf(
          "context %0d: transmit next PN %h after 2^32 + 1", m, env.inl_model.tx_next_pn[m]));
      end
    end

    // Recovery across 2^32: lowest acceptable PN 0xFFFF_FFF0, window 0
    setup_xpn(8'd8, KEY_128, 1'b1, 64'hffff_fff0);
    vs(8'd8, 64'hffff_fff0, 0);  // at the lowest
    vs(8'd8, 64'hffff_fff5, 0);  // the lowest's epoch
    vs(8'd8, 64'h1_0000_0000, 0);  // the epoch above: SecTAG PN 0
    vs(8'd8, 64'h1_0000_0003, 0);
    vs(8'd8, 64'hffff_fff8, FlagIcv);  // just below the window: recovered into epoch 1
    vs(8'd8, 64'h1_0000_0003, FlagIcv);  // a replay: recovered into epoch 2
    vs(8'd8, 64'h1_0000_0004, 0);  // just above: the lowest
    vs(8'd8, 64'h1_0000_0100, FlagIcv, FORGE_ICV);
    vs(8'd8, 64'h1_0000_0101, FlagIcv, FORGE_TEXT);
    vs(8'd8, 64'h1_0000_0102, -1, FORGE_TAG_PN);  // the model decides (recovery of the flip)
    vs(8'd8, 64'h1_0000_0005, 0);  // the forged frames did not move the state
    drained("recovery");

    // Window 8 at 0x2_0000_0010: lowest 0x2_0000_0008
    setup_xpn(8'd9, KEY_256, 1'b1, 64'h2_0000_0010, 32'd8);
    vs(8'd9, 64'h2_0000_0008, 0);  // the lowest
    vs(8'd9, 64'h2_0000_0007, FlagIcv);  // one below: the epoch above
    vs(8'd9, 64'h2_0000_0020, 0);  // lowest becomes 0x2_0000_0019
    vs(8'd9, 64'h2_0000_001a, 0);  // late, in the window
    vs(8'd9, 64'h2_0000_001a, 0);  // a repeat inside the window passes (no bitmap)
    vs(8'd9, 64'h2_0000_0018, FlagIcv);  // below the window
    drained("window");

    // The last epoch: lowest 0xFFFF_FFFF_0000_0005; a SecTAG PN below it has no epoch above
    setup_xpn(8'd10, KEY_128, 1'b1, 64'hffff_ffff_0000_0005);
    vs(8'd10, 64'hffff_ffff_0000_0005, 0);
    vs(8'd10, 64'hffff_ffff_ffff_fff0, 0);
    vs(8'd10, 64'hffff_ffff_0000_0003, -1);  // no epoch above: the model flags it
    drained("last epoch");

    // Exhaustion: 2^64 - 1 is the last PN; a 32-bit context beside it at 2^32 - 1
    setup_xpn(8'd11, KEY_256, 1'b1, 64'hffff_ffff_ffff_ffff);
    setup_xpn(8'd12, KEY_128, 1'b0, 64'hffff_ffff);
    p(8'd11, 0);
    p(8'd12, 0);
    p(8'd11, FlagPnExhaust);
    p(8'd12, FlagPnExhaust);
    drained("exhaustion");

    mixed();
    finish_inline("top_inline_xpn");
    jice_env_report::info($sformatf("top_inline_xpn: %0d frames", n_frames));
  endtask

  // XPN and 32-bit contexts interleaved, with suite-switching installs and a zeroize between
  // frames of a context
  task mixed();
    bit [7:0] ctxs[4];
    bit       is_xpn[4];
    ctxs = '{8'd1, 8'd2, 8'd13, 8'd14};
    foreach (ctxs[i]) begin
      is_xpn[i] = (i % 2 == 0);
      setup_xpn(ctxs[i], i[0] ? KEY_256 : KEY_128, is_xpn[i], is_xpn[i] ? {$urandom_range(3
                ), 32'hffff_ff00} : 64'h10, 32'($urandom_range(4)));
    end
    for (int unsigned k = 0; k < n_mixed; k++) begin
      int unsigned i;
      int unsigned sel;
      bit [7:0] c;
      i = $urandom_range(3);
      c = ctxs[i];
      if (k % 40 == 39) begin
        // switch the suite of one context between two of its frames
        env.wait_frames_ctx(c);
        is_xpn[i] = !is_xpn[i];
        setup_xpn(c, $urandom_range(1) ? KEY_256 : KEY_128, is_xpn[i],
                  is_xpn[i] ? 64'h1_ffff_fffa : 64'h7fff_fff0);
        continue;
      end
      if (k == n_mixed / 2) begin
        zeroize_sa(c);
        p(c, FlagNoKey);
        setup_xpn(c, KEY_128, is_xpn[i], 64'hffff_fffc);
        continue;
      end
      sel = $urandom_range(4);
      // A 32-bit context whose next receive PN is within 3 of 2^32 has no PN left for the
      // transmitter model (it refuses with PN_EXHAUST): a protected frame goes instead
      if (!is_xpn[i] && (sel >= 2) &&
          (64'(env.inl_model.rx_next_pn[c]) + 64'd3 > 64'h0000_0000_ffff_ffff)) begin
        sel = 0;
      end
      case (sel)
        0: p(c, -1, jice_ref_inline::ModeConf, 0, $urandom_range(200, 2));
        1: p(c, -1, jice_ref_inline::ModeIntegrity, 0, $urandom_range(200, 2));
        2: v(c, 64'(env.inl_model.rx_next_pn[c]), -1, FORGE_NONE, jice_ref_inline::ModeConfOfs, 30,
             $urandom_range(200, 31));
        3: v(c, 64'(env.inl_model.rx_next_pn[c]) + 64'($urandom_range(3)), -1, FORGE_ICV);
        default: v(c, 64'(env.inl_model.rx_next_pn[c]), -1);
      endcase
    end
    drained("mixed");
  endtask

endclass : jice_test_inline_xpn
