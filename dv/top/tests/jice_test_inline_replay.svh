// top_inline_replay: the receive replay state (inline port specification, "Receive replay
// state"). Validated frames come from the transmitter model at chosen PNs; the test states the
// flags it means each frame to get and the model must agree. On contexts with windows 0, 4 and
// 2^32 - 1 and initial PNs 0 (counts as 1), 100 and 0xFFFF_FFFE: good frames in and out of
// order within the window, replays of the same PN, PNs below the window, PN 0, forged frames
// (ICV, text, header, SecTAG PN, sideband PN) at PNs that would move the state, MALFORMED frames
// with a matching ICV at such PNs; later good frames prove the state did not move. Frames of one
// context back to back, without gaps, check the interlock of the end-of-frame read-modify-write.
// The egress has random backpressure; the frame counters are checked at the end.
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

  virtual task body();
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
    env.wait_frames();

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
    env.wait_frames();
    finish_inline(name);
  endtask

endclass : jice_test_inline_replay
