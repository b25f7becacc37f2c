// Base of the inline port tests: security associations on contexts (install with key, SCI,
// replay window, initial PN and policy through the key-load port, mirrored in a transmitter
// model "peer" that protects the frames the tests validate), MACsec frames built from the
// inline port specification's frame format (DA, SA, SecTAG with TCI/AN, SL, PN and the SCI when
// sent, header bytes up to AAD_LEN, user data), the sideband word, forged frames, and the
// register checks of the inline port (INL_PN_THRESH, INL_PN_CTX, IRQ_STATUS.INL_PN, the frame
// counters) against the reference model and the inline scoreboard.
class jice_test_inline_base extends jice_test_base;

  typedef jice_ref_inline::flags_t flags_t;
  typedef jice_ref_inline::sb_t sb_t;

  // Status flags (bit positions of the egress status word, inline port specification)
  localparam flags_t FlagIcv = flags_t'(1 << jice_ref_inline::EsIcvFail);
  localparam flags_t FlagReplay = flags_t'(1 << jice_ref_inline::EsReplayFail);
  localparam flags_t FlagNoKey = flags_t'(1 << jice_ref_inline::EsNoKey);
  localparam flags_t FlagPnExhaust = flags_t'(1 << jice_ref_inline::EsPnExhaust);
  localparam flags_t FlagMalformed = flags_t'(1 << jice_ref_inline::EsMalformed);
  localparam flags_t FlagPolicy = flags_t'(1 << jice_ref_inline::EsPolicyFail);
  localparam flags_t FlagCtxErr = flags_t'(1 << jice_ref_inline::EsCtxErr);

  // Forgeries of a protected frame
  typedef enum int unsigned {
    FORGE_NONE,
    FORGE_ICV,       // a bit of the ICV
    FORGE_TEXT,      // a bit of the text (or of the AAD when there is no text)
    FORGE_HEADER,    // a bit of DA or SA
    FORGE_TAG_PN,    // a bit of the SecTAG's PN (the sideband PN stays)
    FORGE_SIDEBAND   // the sideband PN differs from the SecTAG's
  } forge_e;

  localparam int unsigned TciSc = 8'h20;  // SCI present in the SecTAG
  localparam int unsigned TciEc = 8'h0c;  // E and C: confidentiality

  jice_ref_inline         peer;  // the transmitting side of every frame that the engine validates
  jice_sa_t               sa_of[int unsigned];
  jice_key_size_e         ks_of[int unsigned];
  bit             [255:0] key_of[int unsigned];
  int unsigned            n_frames;  // frames queued by this test

  function new(string name, jice_env env);
    super.new(name, env);
    peer     = new(env.cfg);
    n_frames = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Security associations
  // ---------------------------------------------------------------------------------------------
  static function bit [63:0] rand_sci();
    return {$urandom(), $urandom()};
  endfunction

  // Install a context for inline frames (and mirror it in the transmitter). With drain set the
  // install starts once no frame of the context is in the port; without it the caller keeps the
  // frame generators off the context and the install lands on the frames in flight.
  task setup_sa(bit [7:0] ctx, jice_key_size_e ks, bit [31:0] window = '0,
                bit [31:0] next_pn = 32'd1, jice_policy_t pol = jice_policy_all(),
                bit [255:0] key = '0, bit [63:0] sci = '0, bit drain = 1'b1);
    jice_sa_t        sa;
    jice_kl_status_e st;
    if (key == '0) key = jice_env::rand_key(ks);
    if (sci == '0) sci = rand_sci();
    sa.sci           = sci;
    sa.replay_window = window;
    sa.next_pn       = next_pn;
    sa.policy        = pol;
    if (drain) begin
      env.inline_key_op(KL_INSTALL, ctx, ks, key, sa);
    end else begin
      env.key_op(KL_INSTALL, ctx, ks, key, st, sa);
      if (st != KLR_OK) begin
        jice_env_report::error($sformatf("%s: install of context %0d: %s", name, ctx, st.name()));
      end
    end
    sa_of[ctx]  = sa;
    ks_of[ctx]  = ks;
    key_of[ctx] = key;
    peer.install(ctx, ks, key, sci);
  endtask

  task zeroize_sa(bit [7:0] ctx);
    env.inline_key_op(KL_ZERO_ONE, ctx, KEY_128, '0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------------
  function sb_t make_sb(bit [7:0] ctx, bit dir, bit [1:0] mode, int unsigned ofs,
                        int unsigned aad_len, bit [31:0] pn);
    sb_t s;
    s             = '0;
    s.ctx         = ctx;
    s.dir         = dir;
    s.mode        = mode;
    s.conf_offset = 7'(ofs);
    s.aad_len     = 8'(aad_len);
    s.pn          = pn;
    return s;
  endfunction

  // A plaintext frame of aad_len header bytes and user_len user-data bytes (cut to total bytes
  // when total is given and shorter); the PN field holds pn, the SL octet the frame's short
  // length
  function jice_ref_bytes_t make_plain(bit [7:0] ctx, bit [1:0] mode, int unsigned aad_len,
                                       int unsigned user_len, bit [31:0] pn, int total = -1);
    jice_ref_bytes_t f;
    bit [63:0]       sci;
    bit [7:0]        tci;
    int unsigned     tag_end;
    sci = sa_of.exists(int'(ctx)) ? sa_of[int'(ctx)].sci : rand_sci();
    for (int unsigned i = 0; i < 12; i++) f.push_back(8'($urandom()));  // DA, SA
    f.push_back(8'h88);
    f.push_back(8'he5);
    tci = 8'($urandom_range(3));  // AN
    if (aad_len >= 28) tci |= TciSc;
    if (mode != jice_ref_inline::ModeIntegrity) tci |= TciEc;
    f.push_back(tci);
    f.push_back(8'h00);  // SL, set below from the frame's length
    for (int i = 3; i >= 0; i--) f.push_back(pn[8*i+:8]);
    if (aad_len >= 28) for (int i = 7; i >= 0; i--) f.push_back(sci[8*i+:8]);
    while (f.size() < aad_len) f.push_back(8'($urandom()));
    while (f.size() > aad_len) void'(f.pop_back());
    for (int unsigned i = 0; i < user_len; i++) f.push_back(8'($urandom()));
    if (total >= 0) while (f.size() > total) void'(f.pop_back());
    // SL (IEEE Std 802.1AE-2018, 9.7): the octets after the SecTAG (20 bytes, 28 with the SCI)
    // when fewer than 48, else 0
    tag_end = (aad_len >= 28) ? 28 : 20;
    if (f.size() > 15) begin
      f[15] = (f.size() >= tag_end && f.size() - tag_end < 48) ? 8'(f.size() - tag_end) : 8'h00;
    end
    return f;
  endfunction

  // A frame to protect: user_len bytes of user data, a random value in the PN field (the engine
  // writes its own), total cuts the frame shorter (end-error cases)
  function jice_inl_frame protect_frame(bit [7:0] ctx, bit [1:0] mode, int unsigned ofs,
                                        int unsigned aad_len, int unsigned user_len,
                                        int total = -1);
    jice_inl_frame f;
    f         = new($sformatf("%s-protect", name));
    f.sb      = make_sb(ctx, jice_ref_inline::DirProtect, mode, ofs, aad_len, $urandom());
    f.ingress = make_plain(ctx, mode, aad_len, user_len, $urandom(), total);
    return f;
  endfunction

  // A protected frame at PN pn from the transmitter, to validate; forge changes it after
  // protection. A body shorter than AAD_LEN (total given) still gets the ICV that the
  // transmitter computed over it, so such a frame is MALFORMED with a matching ICV.
  function jice_inl_frame validate_frame(bit [7:0] ctx, bit [1:0] mode, int unsigned ofs,
                                         int unsigned aad_len, int unsigned user_len, bit [31:0] pn,
                                         forge_e forge = FORGE_NONE, int total = -1);
    jice_inl_frame   f;
    jice_ref_bytes_t plain;
    jice_ref_bytes_t prot;
    jice_ref_bytes_t icv;
    flags_t          pf;
    int unsigned     n;
    int unsigned     b;
    f     = new($sformatf("%s-validate", name));
    f.sb  = make_sb(ctx, jice_ref_inline::DirValidate, mode, ofs, aad_len, pn);
    plain = make_plain(ctx, mode, aad_len, user_len, pn, total);
    peer.set_tx_next_pn(ctx, {1'b0, pn});
    pf = peer.frame(make_sb(ctx, jice_ref_inline::DirProtect, mode, ofs, aad_len, '0), plain, prot);
    if (pf[jice_ref_inline::EsMalformed]) begin
      // no ICV appended for a short body: append the one the transmitter computed
      icv  = jice_ref_util::block_bytes(peer.last_icv);
      prot = {prot, icv};
    end
    n = prot.size();
    case (forge)
      FORGE_ICV: begin
        b = n - 1 - $urandom_range(15);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_TEXT: begin
        if (n > aad_len + ofs + 16) b = $urandom_range(n - 17, aad_len + ofs);
        else if (n > 16) b = $urandom_range(n - 17);
        else b = $urandom_range(n - 1);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_HEADER: begin
        b = $urandom_range(11);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_TAG_PN: begin
        b = 16 + $urandom_range(3);
        prot[b] ^= 8'(1 << $urandom_range(7));
      end
      FORGE_SIDEBAND: begin
        f.sb.pn = pn ^ (32'd1 << $urandom_range(31));
        if (f.sb.pn == '0) f.sb.pn = pn ^ 32'h8000_0000;
      end
      default: ;
    endcase
    f.ingress = prot;
    return f;
  endfunction

  // Queue a frame (predicted in order); flags: the outcome the test means, checked against the
  // model
  function void send(jice_inl_frame f, int flags = -1);
    if (flags >= 0) f.expect_flags(flags_t'(flags));
    env.send_frame(f);
    n_frames++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers of the inline port
  // ---------------------------------------------------------------------------------------------
  task set_pn_thresh(bit [31:0] v);
    env.apb.write(jice_regmap_pkg::RegInlPnThresh, v);
    env.inl_model.pn_thresh = v;
  endtask

  // IRQ_STATUS.INL_PN and INL_PN_CTX against the model
  task check_pn_event(string what);
    bit [31:0] v;
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    if (v[jice_regmap_pkg::IrqStatusInlPnLsb] != env.inl_model.pn_status) begin
      jice_env_report::error($sformatf(
                             "%s: IRQ_STATUS.INL_PN is %0d, expected %0d",
                             what,
                             v[jice_regmap_pkg::IrqStatusInlPnLsb],
                             env.inl_model.pn_status
                             ));
    end
    env.apb.read(jice_regmap_pkg::RegInlPnCtx, v);
    if (v[31] != env.inl_model.pn_status ||
        (env.inl_model.pn_status && v[7:0] != env.inl_model.pn_ctx)) begin
      jice_env_report::error($sformatf(
                             "%s: INL_PN_CTX 0x%08h, expected valid %0d context %0d",
                             what,
                             v,
                             env.inl_model.pn_status,
                             env.inl_model.pn_ctx
                             ));
    end
  endtask

  task clear_pn_event();
    env.apb.write(jice_regmap_pkg::RegIrqStatus, 32'(1) << jice_regmap_pkg::IrqStatusInlPnLsb);
    env.inl_model.clear_pn_status();
  endtask

  // The frame counters against the scoreboard (all frames must have left)
  task check_counters(string what);
    env.apb.read_check(jice_regmap_pkg::RegInlProtected, env.inl_sb.cnt_protected, '1, {
                       what, ": INL_PROTECTED"});
    env.apb.read_check(jice_regmap_pkg::RegInlValidated, env.inl_sb.cnt_validated, '1, {
                       what, ": INL_VALIDATED"});
    env.apb.read_check(jice_regmap_pkg::RegInlIcvFail, env.inl_sb.cnt_icv_fail, '1, {
                       what, ": INL_ICV_FAIL"});
    env.apb.read_check(jice_regmap_pkg::RegInlReplayFail, env.inl_sb.cnt_replay_fail, '1, {
                       what, ": INL_REPLAY_FAIL"});
    env.apb.read_check(jice_regmap_pkg::RegInlErr, env.inl_sb.cnt_err, '1, {what, ": INL_ERR"});
  endtask

  // Wait until every queued frame has left, then compare the frame counters (updated one cycle
  // after a frame's last beat)
  task drained(string what);
    env.wait_frames();
    repeat (4) @(posedge env.rst_vif.clk);
    check_counters(what);
  endtask

  // The port and the scoreboard are both empty at the end of a test
  task finish_inline(string what);
    env.wait_frames();
    repeat (20) @(posedge env.rst_vif.clk);
    if (env.snk.in_frame) jice_env_report::error($sformatf("%s: a partial egress frame", what));
    check_counters(what);
  endtask

endclass : jice_test_inline_base
