// top_inline_replay: the receive replay state (inline port specification, "Receive replay
// state"). Validated frames come from the transmitter model at chosen PNs; the test states the
// flags it means each frame to get and the model must agree. On contexts with windows 0, 4 and
// 2^32 - 1 and initial PNs 0 (counts as 1), 100 and 0xFFFF_FFFE: good frames in and out of
// order within the window, replays of the same PN, PNs below the window, PN 0, forged frames
// (ICV, text, header, SecTAG PN, sideband PN) at PNs that would move the state, MALFORMED frames
// with a matching ICV at such PNs; later good frames prove the state did not move. Frames of one
// context back to back, without gaps, check the interlock of the end-of-frame read-modify-write.
// Rekey with frames in flight: an install (and a zeroize) of a context lands while frames of it,
// whose starts the context store has answered, are in the port, among frames of another
// context; they finish with the old key against the old receive state, and the frames after it
// use the new key and state (or get NO_KEY after the zeroize).
// The egress has random backpressure; the frame counters are compared each time the port has
// drained and at the end.
class jice_test_inline_replay extends jice_test_inline_base;

  function new(jice_env env);
    super.new("top_inline_replay", env);
    max_cycles = 2_000_000;
  endfunction

  // A good validated frame at pn, with the flags the test means
  function void good(bit [7:0] ctx, bit [31:0] pn, int exp, int unsigned user_len = 60);
    jice_inl_frame f;
    f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 28, user_len, pn);
    f.name = $sformatf("%s pn %0d", name, pn);
    send(f, exp);
  endfunction

  function void forged(bit [7:0] ctx, bit [31:0] pn, forge_e how, int exp);
    jice_inl_frame f;
    f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 28, 80, pn, how);
    f.name = $sformatf("%s forged %s pn %0d", name, how.name(), pn);
    send(f, exp);
  endfunction

  // MALFORMED: a body of 27 bytes (shorter than AAD_LEN 28) with the ICV computed over it
  function void malformed(bit [7:0] ctx, bit [31:0] pn);
    jice_inl_frame f;
    f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 28, 0, pn, FORGE_NONE, 27);
    f.name = $sformatf("%s malformed pn %0d", name, pn);
    send(f, FlagMalformed);
  endfunction

  // A key-load operation on ctx while its frames are in flight: the caller has queued frames of
  // ctx ending with last; the request goes once the store has answered last's frame start (its
  // first beat was taken a few cycles before), so every queued frame read the old word. The
  // write follows the request by the operation's own latency (the H-power computation for an
  // install), and last leaves no earlier than 72 cycles plus its beats after its first beat, so
  // long frames are still in the port at the write. The transmitter model and the reference
  // model take the new state with the response, before any later frame is queued.
  task key_op_in_flight(jice_kl_op_e op, bit [7:0] ctx, jice_inl_frame last,
                        jice_key_size_e ks = KEY_128, bit [31:0] window = '0,
                        bit [31:0] next_pn = 32'd1);
    jice_sa_t        sa;
    jice_kl_status_e st;
    bit [255:0]      key;
    int unsigned     open;
    while (last.in_first == 0) @(posedge env.rst_vif.clk);
    repeat (6) @(posedge env.rst_vif.clk);
    // last (at least) is still in the port; earlier frames may have left already
    open = env.inl_sb.outstanding_ctx(ctx);
    if (open == 0) begin
      jice_env_report::error(
        $sformatf("%s: no frame of context %0d in the port at the key-load request", name, ctx));
    end
    key = (op == KL_INSTALL) ? jice_env::rand_key(ks) : '0;
    sa  = jice_sa_default();
    if (op == KL_INSTALL) begin
      sa.sci           = rand_sci();
      sa.replay_window = window;
      sa.next_pn       = next_pn;
      sa.policy        = jice_policy_all();
    end
    env.key_op(op, ctx, ks, key, st, sa);
    if (st != KLR_OK) begin
      jice_env_report::error($sformatf(
                             "%s: key-load operation on context %0d: %s", name, ctx, st.name()));
    end
    if (op == KL_INSTALL) begin
      sa_of[ctx]  = sa;
      ks_of[ctx]  = ks;
      key_of[ctx] = key;
      peer.install(ctx, ks, key, sa.sci);
    end
    jice_env_report::info(
      $sformatf(
      "%s: %s of context %0d with %0d of its frames in the port", name, op.name(), ctx, open));
  endtask

  // A long good frame at pn (in flight across a key-load write), returned for key_op_in_flight
  function jice_inl_frame long_frame(bit [7:0] ctx, bit [31:0] pn, int exp);
    jice_inl_frame f;
    f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 28, 1400, pn);
    f.name = $sformatf("%s in flight pn %0d", name, pn);
    send(f, exp);
    return f;
  endfunction

  virtual task body();
    jice_inl_frame last;
    bit [7:0] c_win0;
    bit [7:0] c_win4;
    bit [7:0] c_wide;
    bit [7:0] c_top;
    bring_up(1, 4);
    env.snk.set_backpressure(70, 2);
    c_win0 = 8'(SpecNumContexts - 1);
    c_win4 = 8'(SpecNumContexts - 2);
    c_wide = 8'(SpecNumContexts - 3);
    c_top  = 8'(SpecNumContexts - 4);
    setup_sa(c_win0, KEY_128, 32'd0, 32'd0);  // initial PN 0 counts as 1
    setup_sa(c_win4, jice_env::rand_key_size(), 32'd4, 32'd100);
    setup_sa(c_wide, KEY_256, 32'hffff_ffff, 32'd5000);
    setup_sa(c_top, KEY_128, 32'd0, 32'hffff_fffe);

    // window 0: strict order from PN 1
    good(c_win0, 32'd0, FlagReplay);  // PN 0 never passes
    good(c_win0, 32'd1, '0);
    good(c_win0, 32'd1, FlagReplay);  // same PN
    good(c_win0, 32'd3, '0);  // a gap is fine
    good(c_win0, 32'd2, FlagReplay);  // below the next expected PN
    forged(c_win0, 32'd50, FORGE_ICV, FlagIcv);  // must not move the state to 51
    forged(c_win0, 32'd51, FORGE_TEXT, FlagIcv);
    forged(c_win0, 32'd52, FORGE_HEADER, FlagIcv);
    forged(c_win0, 32'd53, FORGE_TAG_PN, FlagIcv);
    malformed(c_win0, 32'd60);  // no replay check and no update
    good(c_win0, 32'd4, '0);  // the state is still 4
    forged(c_win0, 32'd2, FORGE_ICV, FlagIcv | FlagReplay);
    malformed(c_win0, 32'd2);  // below the window, but MALFORMED has no replay check
    good(c_win0, 32'd5, '0);

    // window 4 from PN 100
    good(c_win4, 32'd100, '0);  // next 101, lowest 97
    good(c_win4, 32'd97, '0);  // inside the window
    good(c_win4, 32'd96, FlagReplay);  // below it
    good(c_win4, 32'd110, '0);  // next 111, lowest 107
    good(c_win4, 32'd108, '0);
    good(c_win4, 32'd108, '0);  // a duplicate inside the window passes the check
    good(c_win4, 32'd106, FlagReplay);
    forged(c_win4, 32'd400, FORGE_SIDEBAND, -1);
    forged(c_win4, 32'd400, FORGE_ICV, FlagIcv);
    malformed(c_win4, 32'd400);
    good(c_win4, 32'd107, '0);  // lowest still 107: nothing moved the state to 401
    good(c_win4, 32'd0, FlagReplay);

    // the widest window: every PN from 1 passes, PN 0 does not
    good(c_wide, 32'd5000, '0);
    good(c_wide, 32'd1, '0);
    good(c_wide, 32'hffff_ffff, '0);  // next 2^32
    good(c_wide, 32'd2, '0);
    good(c_wide, 32'd0, FlagReplay);

    // next expected PN past 0xFFFF_FFFF
    good(c_top, 32'hffff_fffe, '0);
    good(c_top, 32'hffff_ffff, '0);  // next 2^32
    good(c_top, 32'hffff_ffff, FlagReplay);
    drained($sformatf("%s step 1", name));

    // back to back on one context, no gaps, egress always ready: each frame's replay check sees
    // the update of the frame before it
    env.snk.set_ready_always();
    setup_sa(c_win0, KEY_256, 32'd0, 32'd1000);
    for (int unsigned i = 0; i < 24; i++) begin
      bit [31:0] pn;
      pn = 32'd1000 + 32'(i / 2);  // every PN twice in a row: the second is a replay
      good(c_win0, pn, (i % 2 == 1) ? int'(FlagReplay) : 0, 1 + 7 * i);
    end
    for (int unsigned i = 0; i < 16; i++) begin
      // alternating good and forged frames at rising PNs: the forged ones never move the state
      if (i % 2 == 0) good(c_win0, 32'd2000 + 32'(i), '0, 30);
      else forged(c_win0, 32'd3000 + 32'(i), FORGE_ICV, FlagIcv);
    end
    good(c_win0, 32'd2015, '0);  // 2014 was the last good one
    drained($sformatf("%s step 2", name));

    // Rekey with frames in flight, frames of c_wide between them. Old state of c_win4: next 200,
    // window 4; after PNs 200 and 201 the lowest is 198. The new state starts at 20 (lowest 16):
    // PN 150, the last frame before the install, fails only against the old state; after the
    // install PN 150 passes and PN 10 fails.
    env.snk.set_backpressure(70, 2);
    setup_sa(c_win4, KEY_128, 32'd4, 32'd200);
    void'(long_frame(c_win4, 32'd200, '0));
    good(c_wide, 32'd7000, '0, 300);
    void'(long_frame(c_win4, 32'd201, '0));
    good(c_wide, 32'd7001, '0, 300);
    last = long_frame(c_win4, 32'd150, FlagReplay);
    key_op_in_flight(KL_INSTALL, c_win4, last, KEY_256, 32'd4, 32'd20);
    good(c_win4, 32'd150, '0);
    good(c_win4, 32'd10, FlagReplay);
    good(c_win4, 32'd151, '0);
    drained($sformatf("%s step 3", name));
    // Old state next 152 (lowest 148); the new one starts at 5000 (lowest 4996): PN 152 and 160
    // pass only against the old state; after the install PN 161 is a replay
    last = long_frame(c_win4, 32'd152, '0);
    good(c_wide, 32'd7002, '0, 300);
    last = long_frame(c_win4, 32'd160, '0);
    key_op_in_flight(KL_INSTALL, c_win4, last, KEY_128, 32'd4, 32'd5000);
    good(c_win4, 32'd161, FlagReplay);
    good(c_win4, 32'd5000, '0);
    drained($sformatf("%s step 4", name));
    // Zeroize with frames in flight: they finish with the old key; later frames have no key
    void'(long_frame(c_win4, 32'd5001, '0));
    good(c_wide, 32'd7003, '0, 300);
    last = long_frame(c_win4, 32'd5002, '0);
    key_op_in_flight(KL_ZERO_ONE, c_win4, last);
    good(c_win4, 32'd5003, FlagNoKey);
    good(c_wide, 32'd7004, '0, 300);
    env.wait_frames();
    finish_inline(name);
  endtask

endclass : jice_test_inline_replay
