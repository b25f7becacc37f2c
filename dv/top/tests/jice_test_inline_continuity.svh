// top_inline_continuity: egress continuity under random egress backpressure and full buffers
// (inline port specification, "Egress"). Streams of frames that the source sends without a
// pause of its own (a MAC receive path), protect and validate, every mode, on one context per
// built key size: back-to-back 64-byte and 1,514-byte frames, then frames of random length up to
// the configuration's InlFrameBytes, some up to jumbo size. The sink keeps tready high at
// random (40 to 95 % of the cycles, varied per round) and inserts long stalls of 200 to 1,500
// cycles, which fill the egress buffer and make the port hold tready low inside frames at its
// ingress. The inline scoreboard checks every egress byte and flag against the reference model
// and that every frame sent without a source gap leaves without a pause (tready high and no
// beat) -- at the iterative AES every such frame up to InlFrameBytes. The test fails when fewer
// than MinStalled of the checked frames were stalled at the ingress (the condition it exists
// for) or when a checked frame longer than half the egress buffer was never sent.
// First, with the egress always ready, back-to-back streams of 64-byte frames (protect and
// validate) and of 21-byte frames (the shortest good protected frame with AAD_LEN 20) measure
// the longest run of tready low at the ingress while the egress is free (PERF lines, INFO; the
// receive MAC's FIFO is sized from it, integration guide).
class jice_test_inline_continuity extends jice_test_inline_base;

  localparam int unsigned Rounds = 6;
  localparam int unsigned FramesPerRound = 60;
  localparam int unsigned MinStalled = 20;
  localparam int unsigned IcvBytes = 16;

  int unsigned long_checked;

  function new(jice_env env);
    super.new("top_inline_continuity", env);
    max_cycles = 6_000_000;
    long_checked = 0;
  endfunction

  virtual task body();
    jice_key_size_e sizes[$];
    bit       [7:0] ctxs[$];
    bring_up(1, 4);
    for (int unsigned k = 0; k < 3; k++) begin
      if (SpecAesKeySizes[k]) sizes.push_back(jice_key_size_e'(k));
    end
    foreach (sizes[s]) begin
      // replay window 0: the validated frames come in PN order from the transmitter model
      setup_sa(8'(s + 1), sizes[s], 32'd0, 32'd1);
      ctxs.push_back(8'(s + 1));
    end
    env.src.gap_pct = 0;
    measure_stalls(ctxs[ctxs.size()-1]);
    for (int unsigned r = 0; r < Rounds; r++) begin
      env.snk.set_backpressure(40 + 11 * r, 2);
      env.snk.long_min = 200;
      env.snk.long_max = 1500;
      for (int unsigned i = 0; i < FramesPerRound; i++) begin
        send(stream_frame(ctxs[(r+i)%ctxs.size()], r, i));
        // keep the source queue short so that the backpressure pattern meets the frames
        while (env.src.pending() > 12) @(posedge env.rst_vif.clk);
      end
    end
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d frames, %0d checked for continuity, %0d %s, %0d longer than %s",
                          name,
                          n_frames,
                          env.inl_sb.continuity_checked,
                          env.inl_sb.continuity_stalled,
                          "of them stalled at the ingress",
                          long_checked,
                          "half the egress buffer"
                          ));
    if (env.inl_sb.continuity_stalled < MinStalled) begin
      jice_env_report::error($sformatf(
                             "%s: only %0d frames stalled at the ingress were checked (need %0d)",
                             name,
                             env.inl_sb.continuity_stalled,
                             MinStalled
                             ));
    end
    if (long_checked == 0) begin
      jice_env_report::error($sformatf("%s: no long frame was sent", name));
    end
  endtask

  // Longest tready low with the egress free, per stream of back-to-back frames
  task measure_stalls(bit [7:0] ctx);
    jice_inl_frame fs[$];
    int unsigned   worst;
    string         kinds[3] = '{"64-byte protect", "64-byte validate", "21-byte protect"};
    env.snk.set_ready_always();
    for (int unsigned k = 0; k < 3; k++) begin
      fs.delete();
      for (int unsigned i = 0; i < 200; i++) begin
        jice_inl_frame f;
        case (k)
          0: f = protect_frame(ctx, jice_ref_inline::ModeConf, 0, 20, 44);
          1: f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 20, 28,
                                32'(env.inl_model.rx_next_pn[ctx]));
          default: f = protect_frame(ctx, jice_ref_inline::ModeConf, 0, 20, 1);
        endcase
        send(f, 0);
        fs.push_back(f);
      end
      env.wait_frames();
      worst = 0;
      foreach (fs[i]) if (fs[i].max_stall > worst) worst = fs[i].max_stall;
      $display("PERF inline ingress: longest tready low with the egress free, %s stream: %0d %s",
               kinds[k], worst, "cycles (INFO)");
    end
  endtask

  // Round r: 0 and 1 back-to-back 64-byte and 1,514-byte frames, then random lengths (every
  // fifth frame up to jumbo size 9,216 at the fixed-latency AES, where the hold releases frames
  // longer than the buffer; at the iterative AES a few longer than InlFrameBytes, which only
  // need to arrive intact)
  function jice_inl_frame stream_frame(bit [7:0] ctx, int unsigned r, int unsigned i);
    bit   [1:0] mode;
    int unsigned ofs;
    int unsigned aad;
    int unsigned total;
    int unsigned user;
    bit          dir;
    dir  = (i % 3 == 1);
    aad  = (i % 2 == 0) ? 20 : 28;
    mode = 2'(i % 3);
    ofs  = (mode == jice_ref_inline::ModeConfOfs) ? ((i % 4 == 0) ? 30 : 50) : 0;
    case (r)
      0: total = 64;
      1: total = 1514;
      default: begin
        if (i % 5 == 4)
          total = SpecAesUnrolled ? $urandom_range(
            9216, 2001
          ) : $urandom_range(
            SpecInlFrameBytes + 600, SpecInlFrameBytes + 1
          );
        else total = $urandom_range(SpecInlFrameBytes, 64);
      end
    endcase
    if (total > SpecInlFrameBytes / 2 && total <= SpecInlFrameBytes) long_checked++;
    // the ingress frame: AAD_LEN header bytes, the user data, the ICV of a validated frame
    user = total - aad - (dir ? IcvBytes : 0);
    if (dir == jice_ref_inline::DirProtect) return protect_frame(ctx, mode, ofs, aad, user);
    return validate_frame(ctx, mode, ofs, aad, user, 32'(env.inl_model.rx_next_pn[ctx]));
  endfunction

endclass : jice_test_inline_continuity
