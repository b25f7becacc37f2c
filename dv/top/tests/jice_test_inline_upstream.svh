// top_inline_upstream: end errors that the MAC side brings (inline port specification,
// "Errors"): the upstream error flag RX_ERR in tuser of a frame's last ingress beat, and tkeep
// outside the stream contract (a cleared bit inside a beat, a beat before the last that is not
// full, a hole in the last beat). Every mode and both directions, AAD_LEN 20 and 28, lengths
// from one beat to 1,514 bytes, among good frames back to back on one context per built key
// size. A frame with RX_ERR leaves with the flag (and a start error's flags when it has one),
// never as good: a protected one without an ICV, a validated one without an ICV or replay
// check and without a replay update, so the next frame at the same PN still passes (replay
// window 0); a tkeep violation gives MALFORMED with the same rules, its cleared bytes taken as
// zero. The reference model predicts every frame (its rx_err and keep_err inputs); the frame
// counters are compared at the end. Runs with +inl_keep_errors (the ingress checker allows the
// violations).
class jice_test_inline_upstream extends jice_test_inline_base;

  localparam int unsigned IcvBytes = 16;
  localparam int unsigned Rounds = 4;

  function new(jice_env env);
    super.new("top_inline_upstream", env);
    max_cycles = 3_000_000;
  endfunction

  virtual task body();
    jice_key_size_e sizes[$];
    bit       [7:0] ctxs[$];
    int unsigned    n_rx;
    int unsigned    n_keep;
    bring_up(1, 4);
    env.snk.set_backpressure(80);
    env.src.gap_pct = 5;
    for (int unsigned k = 0; k < 3; k++) begin
      if (SpecAesKeySizes[k]) sizes.push_back(jice_key_size_e'(k));
    end
    foreach (sizes[s]) begin
      setup_sa(8'(s + 1), sizes[s], 32'd0, 32'd1);
      ctxs.push_back(8'(s + 1));
    end
    n_rx   = 0;
    n_keep = 0;
    for (int unsigned r = 0; r < Rounds; r++) begin
      for (int unsigned m = 0; m < 3; m++) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          foreach (ctxs[c]) begin
            // a good frame, the same with RX_ERR, a good frame at the same PN (validate), a tkeep
            // violation, and a good frame again
            send(make(ctxs[c], m, dir[0], r), 0);
            send_rx_err(ctxs[c], m, dir[0], r);
            n_rx++;
            send(make(ctxs[c], m, dir[0], r), 0);
            send_keep_err(ctxs[c], m, dir[0], r, n_keep);
            n_keep++;
            send(make(ctxs[c], m, dir[0], r), 0);
          end
        end
      end
    end
    // RX_ERR on a frame with a start error (context without a key) and on a one-beat frame
    begin
      jice_inl_frame f;
      f = protect_frame(8'(SpecNumContexts - 1), jice_ref_inline::ModeConf, 0, 20, 44);
      f.rx_err = 1'b1;
      send(f, FlagNoKey | flags_t'(1 << jice_ref_inline::EsRxErr));
      f = protect_frame(ctxs[0], jice_ref_inline::ModeConf, 0, 20, 0, StrbWidth);
      f.rx_err = 1'b1;
      send(f, FlagMalformed | flags_t'(1 << jice_ref_inline::EsRxErr));
      n_rx += 2;
    end
    finish_inline(name);
    jice_env_report::info(
      $sformatf(
      "%s: %0d frames, %0d with RX_ERR, %0d with a tkeep violation", name, n_frames, n_rx, n_keep));
  endtask

  // A frame of round r: lengths 64, 200, 1,514 bytes and a random one
  function jice_inl_frame make(bit [7:0] ctx, int unsigned m, bit dir, int unsigned r);
    bit   [1:0] mode;
    int unsigned aad;
    int unsigned total;
    int unsigned ofs;
    mode = 2'(m);
    aad  = (r % 2 == 0) ? 20 : 28;
    ofs  = (mode == jice_ref_inline::ModeConfOfs) ? 30 : 0;
    case (r)
      0: total = 64;
      1: total = 200;
      2: total = 1514;
      default: total = $urandom_range(1514, 80);
    endcase
    if (dir == jice_ref_inline::DirProtect) return protect_frame(ctx, mode, ofs, aad, total - aad);
    return validate_frame(
      ctx, mode, ofs, aad, total - aad - IcvBytes, 32'(env.inl_model.rx_next_pn[ctx])
    );
  endfunction

  task send_rx_err(bit [7:0] ctx, int unsigned m, bit dir, int unsigned r);
    jice_inl_frame f;
    f        = make(ctx, m, dir, r);
    f.rx_err = 1'b1;
    send(f, flags_t'(1 << jice_ref_inline::EsRxErr));
  endtask

  // Kinds of tkeep violation in turn: a cleared bit inside a middle beat, a middle beat with
  // only its first half set, a hole in the last beat below its highest set bit, a middle beat
  // with tkeep zero
  task send_keep_err(bit [7:0] ctx, int unsigned m, bit dir, int unsigned r, int unsigned k);
    jice_inl_frame f;
    int unsigned   n;
    int unsigned   last_beat;
    int unsigned   b;
    f         = make(ctx, m, dir, r);
    n         = f.ingress.size();
    last_beat = (n - 1) / StrbWidth;
    b         = (last_beat > 1) ? $urandom_range(last_beat - 1, 1) : 0;
    case (k % 4)
      0: f.add_keep_hole(b * StrbWidth + $urandom_range(StrbWidth - 1));
      1: begin
        for (int unsigned i = StrbWidth / 2; i < StrbWidth; i++) f.add_keep_hole(b * StrbWidth + i);
      end
      2: begin
        // the last beat keeps its highest byte, so its count stays; a byte below it is cleared
        if (n % StrbWidth != 1) f.add_keep_hole(last_beat * StrbWidth);
        else f.add_keep_hole(b * StrbWidth + 1);
      end
      default: for (int unsigned i = 0; i < StrbWidth; i++) f.add_keep_hole(b * StrbWidth + i);
    endcase
    send(f, FlagMalformed);
  endtask

endclass : jice_test_inline_upstream
