// Specification part of the inline model self-test (included into tb_jice_ref_inline_selftest):
// the mode table, the transmit PN, the replay window, start and end errors and the counters of
// the inline port specification. Expected frames come from expect_protect() (the GCM class over
// the regions of the mode table); the state rules are checked against the specification's
// statements directly.

localparam bit [63:0] SciA = 64'h0011_2233_4455_0001;

// Validate one frame with the sideband PN pn; returns the flags
function automatic flags_t validate(jice_ref_inline m, bit [7:0] ctx, bit [1:0] mode,
                                    int unsigned aad_len, int unsigned conf_offset, bit [31:0] pn,
                                    jice_ref_bytes_t frame, output jice_ref_bytes_t egress);
  return m.frame(make_sb(ctx, 1'b1, mode, aad_len, conf_offset, pn), frame, egress);
endfunction

// A protected frame with a chosen PN (a transmitter model with its next PN set)
function automatic jice_ref_bytes_t protect_pn(jice_ref_inline m, bit [7:0] ctx, bit [31:0] pn,
                                               bit [1:0] mode, int unsigned aad_len,
                                               jice_ref_bytes_t frame);
  jice_ref_bytes_t egress;
  flags_t f;
  m.set_tx_next_pn(ctx, {1'b0, pn});
  f = m.frame(make_sb(ctx, 1'b0, mode, aad_len), frame, egress);
  check_flags(f, '0, $sformatf("transmitter PN %0d", pn));
  return egress;
endfunction

// Every mode, key size, header length, offset and user-data length near block edges
task automatic t_modes();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t ing;
  jice_ref_bytes_t exp;
  jice_ref_bytes_t egress;
  jice_ref_bytes_t plain;
  jice_ref_bytes_t e_int;
  jice_ref_bytes_t e_ofs;
  bit [255:0] key;
  bit [31:0] pn;
  flags_t f;
  int unsigned hdrs[3] = '{20, 28, 64};
  int unsigned ulens[9] = '{0, 1, 15, 16, 17, 29, 30, 31, 100};
  int unsigned ofss[4] = '{0, 30, 50, 127};
  jice_key_size_e size;
  string what;
  cfg = new();
  m = new(cfg);
  for (int k = 0; k < 3; k++) begin
    size = jice_key_size_e'(k);
    key  = rand_key();
    m.install(8'd7, size, key, SciA);
    foreach (hdrs[h]) begin
      for (int unsigned mode = 0; mode < 3; mode++) begin
        foreach (ofss[o]) begin
          if (mode != 2 && o > 0) continue;
          foreach (ulens[u]) begin
            // no secure data after the SecTAG is MALFORMED (SL 0 asks for 48 octets): t_sl
            if (hdrs[h] <= 28 && ulens[u] == 0) continue;
            what = $sformatf("mode %0d key %0d hdr %0d ofs %0d user %0d", mode, k, hdrs[h],
                             ofss[o], ulens[u]);
            frame = make_frame(hdrs[h], ulens[u], SciA);
            pn = $urandom() | 32'h1;
            m.set_tx_next_pn(8'd7, {1'b0, pn});
            // the PN field and the sideband PN are ignored when protecting
            ing = frame;
            for (int i = 16; i < 20; i++) ing[i] = 8'($urandom());
            f = m.frame(make_sb(8'd7, 1'b0, 2'(mode), hdrs[h], ofss[o] * (mode == 2),
                                $urandom()), ing, egress);
            exp = expect_protect(key, size, SciA, pn, 2'(mode), hdrs[h], ofss[o], frame);
            check_flags(f, '0, {what, " protect"});
            check_bytes(egress, exp, {what, " protect"});
            check(m.last_pn == pn && m.tx_next_pn[7] == {1'b0, pn} + 33'd1, {what, " PN"});
            // validate gives the frame with the PN field back
            plain = frame;
            for (int i = 0; i < 4; i++) plain[16+i] = pn[31-8*i-:8];
            m.set_rx_next_pn(8'd7, {1'b0, pn});
            f = validate(m, 8'd7, 2'(mode), hdrs[h], ofss[o] * (mode == 2), pn, exp, egress);
            check_flags(f, '0, {what, " validate"});
            check_bytes(egress, plain, {what, " validate"});
            check(m.rx_next_pn[7] == {1'b0, pn} + 33'd1, {what, " rx next PN"});
            // a sideband PN other than the SecTAG's fails the ICV (the SecTAG is AAD)
            m.set_rx_next_pn(8'd7, 33'd1);
            f = validate(m, 8'd7, 2'(mode), hdrs[h], ofss[o] * (mode == 2), pn ^ 32'h100, exp,
                         egress);
            check_flags(f, flag(IcvFail), {what, " sideband PN differs"});
          end
        end
      end
    end
  end
  // An offset at least as long as the user data leaves no text: the ICV of integrity only;
  // offset 0 is the confidentiality mode
  key = rand_key();
  m.install(8'd2, KEY_256, key, SciA);
  for (int unsigned ulen = 0; ulen < 40; ulen += 13) begin
    frame = make_frame(28, ulen, SciA);
    void'(m.frame(make_sb(8'd2, 1'b0, 2'd0, 28), frame, e_int));
    m.set_tx_next_pn(8'd2, m.tx_next_pn[2] - 33'd1);
    void'(m.frame(make_sb(8'd2, 1'b0, 2'd2, 28, 40), frame, e_ofs));
    check_bytes(e_ofs, e_int, $sformatf("offset past %0d bytes of user data", ulen));
    frame = make_frame(20, ulen + 50, SciA);
    void'(m.frame(make_sb(8'd2, 1'b0, 2'd1, 20), frame, e_int));
    m.set_tx_next_pn(8'd2, m.tx_next_pn[2] - 33'd1);
    void'(m.frame(make_sb(8'd2, 1'b0, 2'd2, 20, 0), frame, e_ofs));
    check_bytes(e_ofs, e_int, $sformatf("offset 0 is confidentiality (%0d bytes)", ulen));
  end
endtask

// Transmit PN: consecutive PNs, install restarts at 1, threshold event, exhaustion
task automatic t_tx_pn();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  flags_t f;
  cfg = new();
  m = new(cfg);
  key = rand_key();
  m.install(8'd3, KEY_128, key, SciA);
  m.install(8'd9, KEY_256, key, SciA);
  check(m.pn_thresh == 32'hc000_0000, "INL_PN_THRESH reset value");
  for (int unsigned k = 1; k <= 5; k++) begin
    frame = make_frame(20, 40 + k, SciA);
    f = m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress);
    check_flags(f, '0, $sformatf("frame %0d", k));
    check(m.last_pn == k && egress[19] == 8'(k) && egress[16] == 8'h00, $sformatf(
          "frame %0d takes PN %0d", k, k));
    check_bytes(egress, expect_protect(key, KEY_128, SciA, k, 2'd1, 20, 0, frame), $sformatf(
                "frame %0d bytes", k));
  end
  check(m.tx_next_pn[3] == 33'd6, "next PN after five frames");
  check(m.tx_next_pn[9] == 33'd1, "another context keeps its PN");
  m.install(8'd3, KEY_128, key, SciA);
  f = m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress);
  check(f == '0 && m.last_pn == 1, "an install restarts the PN at 1");

  // threshold: the event at PN == INL_PN_THRESH, the first context kept until cleared
  m.set_tx_next_pn(8'd3, 33'hbfff_ffff);
  void'(m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress));
  check(!m.pn_status, "no event below the threshold");
  void'(m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress));
  check(m.pn_status && m.pn_ctx == 8'd3 && m.last_pn == 32'hc000_0000, "threshold event");
  void'(m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress));
  m.set_tx_next_pn(8'd9, 33'hc000_0000);
  void'(m.frame(make_sb(8'd9, 1'b0, 2'd1, 20), frame, egress));
  check(m.pn_status && m.pn_ctx == 8'd3, "first event kept until the status bit is cleared");
  // the second context's event waited in the queue ("PN threshold events"): it follows the clear
  m.clear_pn_status();
  check(m.pn_status && m.pn_ctx == 8'd9, "the queued event follows the clear");
  m.clear_pn_status();
  void'(m.frame(make_sb(8'd9, 1'b0, 2'd1, 20), frame, egress));
  check(!m.pn_status, "PN past the threshold: no event");
  // (once per key: a context not warned yet)
  m.pn_thresh = 32'h10;
  m.install(8'd11, KEY_128, key, SciA);
  m.set_tx_next_pn(8'd11, 33'h10);
  void'(m.frame(make_sb(8'd11, 1'b0, 2'd1, 20), frame, egress));
  check(m.pn_status && m.pn_ctx == 8'd11, "event at a threshold written by software");
  m.clear_pn_status();
  m.pn_thresh = 32'hc000_0000;

  // exhaustion: PN 0xFFFF_FFFF is the last, then PN_EXHAUST with no PN consumed
  m.set_tx_next_pn(8'd3, 33'hffff_fffe);
  f = m.frame(make_sb(8'd3, 1'b0, 2'd0, 20), frame, egress);
  check(f == '0 && m.last_pn == 32'hffff_fffe, "PN 0xFFFF_FFFE");
  f = m.frame(make_sb(8'd3, 1'b0, 2'd0, 20), frame, egress);
  check(f == '0 && m.last_pn == 32'hffff_ffff, "PN 0xFFFF_FFFF");
  check_bytes(egress, expect_protect(key, KEY_128, SciA, 32'hffff_ffff, 2'd0, 20, 0, frame),
              "PN 0xFFFF_FFFF frame");
  check(m.tx_next_pn[3] == 33'h1_0000_0000, "next PN 2^32");
  for (int k = 0; k < 2; k++) begin
    f = m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress);
    check_flags(f, flag(PnExhaust), "exhausted context");
    check_bytes(egress, zeros(frame.size()), "exhausted frame leaves zero");
    check(m.tx_next_pn[3] == 33'h1_0000_0000, "exhaustion does not change the PN state");
  end
  m.set_rx_next_pn(8'd3, 33'd1);
  f = validate(m, 8'd3, 2'd1, 20, 0, 32'd5,
               expect_protect(key, KEY_128, SciA, 5, 2'd1, 20, 0, frame), egress);
  check_flags(f, '0, "an exhausted context still validates");
  m.install(8'd3, KEY_128, key, SciA);
  f = m.frame(make_sb(8'd3, 1'b0, 2'd1, 20), frame, egress);
  check(f == '0 && m.last_pn == 1, "a new install ends the exhaustion");
endtask

// Receive replay state: strict order, windows, PN 0, updates only on good frames, 33-bit state
task automatic t_replay();
  jice_ref_cfg cfg;
  jice_ref_inline tx;
  jice_ref_inline rx;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t plain;
  jice_ref_bytes_t p[bit [31:0]];
  jice_ref_bytes_t bad;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  flags_t f;
  bit [31:0] pns[14] = '{1, 2, 3, 4, 5, 6, 7, 8, 10, 11, 50, 51, 32'hffff_fffe, 32'hffff_ffff};
  cfg = new();
  tx = new(cfg);
  rx = new(cfg);
  key = rand_key();
  tx.install(8'd4, KEY_256, key, SciA);
  frame = make_frame(28, 77, SciA);
  foreach (pns[i]) p[pns[i]] = protect_pn(tx, 8'd4, pns[i], 2'd1, 28, frame);
  p[0] = protect_pn(tx, 8'd4, 32'd0, 2'd1, 28, frame);  // a transmitter never sends PN 0

  // window 0: strict order
  rx.install(8'd4, KEY_256, key, SciA, jice_ref_inline::PolicyAll, 32'd0);
  check(rx.rx_next_pn[4] == 33'd1 && rx.lowest_pn(8'd4) == 1, "after install: next PN 1");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd0, p[0], egress);
  check_flags(f, flag(ReplayFail), "PN 0 never passes");
  check(rx.rx_next_pn[4] == 33'd1, "PN 0 does not move the state");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, p[1], egress);
  check_flags(f, '0, "window 0: PN 1");
  plain = frame;
  for (int i = 0; i < 4; i++) plain[16+i] = (i == 3) ? 8'd1 : 8'd0;
  check_bytes(egress, plain, "window 0: PN 1 plaintext");
  check(rx.rx_next_pn[4] == 33'd2, "next PN 2");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, p[1], egress);
  check_flags(f, flag(ReplayFail), "window 0: the same PN twice");
  check_bytes(egress, plain, "a replayed frame still leaves decrypted");
  check(rx.rx_next_pn[4] == 33'd2, "a replayed frame does not move the state");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd5, p[5], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd6, "window 0: a gap is accepted");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd3, p[3], egress);
  check_flags(f, flag(ReplayFail), "window 0: PN below the next PN");

  // window 4: lowest acceptable PN = next PN - 4; late frames in the window keep the state
  rx.replay_window[4] = 32'd4;
  check(rx.lowest_pn(8'd4) == 2, "window 4: lowest PN 2");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd3, p[3], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd6, "window 4: PN 3 accepted, state kept");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd2, p[2], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd6, "window 4: PN 2 (the lowest) accepted");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd2, p[2], egress);
  check_flags(f, '0, "window 4: a repeat inside the window passes (no bitmap)");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, p[1], egress);
  check_flags(f, flag(ReplayFail), "window 4: PN below the window");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd10, p[10], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd11 && rx.lowest_pn(8'd4) == 7, "window 4: PN 10");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd6, p[6], egress);
  check_flags(f, flag(ReplayFail), "window 4: PN 6 now below the window");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd7, p[7], egress);
  check_flags(f, '0, "window 4: PN 7 at the new lowest");

  // a window wider than the next PN: the lowest is 1
  rx.replay_window[4] = 32'd100;
  check(rx.lowest_pn(8'd4) == 1, "wide window: lowest PN 1");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, p[1], egress);
  check_flags(f, '0, "wide window: PN 1");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd0, p[0], egress);
  check_flags(f, flag(ReplayFail), "wide window: PN 0 still fails");

  // forged frames never move the state; forged and replayed gives both flags
  rx.replay_window[4] = 32'd0;
  bad = p[50];
  bad[bad.size()-1] ^= 8'h01;
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd50, bad, egress);
  check_flags(f, flag(IcvFail), "forged ICV at PN 50");
  check(rx.rx_next_pn[4] == 33'd11, "a forged frame does not move the state");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd51, p[50], egress);
  check_flags(f, flag(IcvFail), "sideband PN 51 on the PN 50 frame");
  check(rx.rx_next_pn[4] == 33'd11, "a frame with a wrong sideband PN does not move the state");
  bad = p[1];
  bad[40] ^= 8'h80;
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, bad, egress);
  check_flags(f, flag(IcvFail) | flag(ReplayFail), "forged and replayed");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd50, p[50], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd51, "the genuine PN 50 after the forgeries");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd51, p[51], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd52, "PN 51");

  // the next PN is 33 bits: after PN 0xFFFF_FFFF it is 2^32 and nothing passes with window 0
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'hffff_ffff, p[32'hffff_ffff], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'h1_0000_0000, "PN 0xFFFF_FFFF: next PN 2^32");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'hffff_ffff, p[32'hffff_ffff], egress);
  check_flags(f, flag(ReplayFail), "next PN 2^32, window 0: PN 0xFFFF_FFFF fails");
  rx.replay_window[4] = 32'd1;
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'hffff_ffff, p[32'hffff_ffff], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'h1_0000_0000, "window 1: PN 0xFFFF_FFFF again");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'hffff_fffe, p[32'hffff_fffe], egress);
  check_flags(f, flag(ReplayFail), "window 1: PN 0xFFFF_FFFE below the window");
  rx.replay_window[4] = 32'hffff_ffff;
  check(rx.lowest_pn(8'd4) == 1, "window 2^32 - 1 at next PN 2^32: lowest PN 1");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd1, p[1], egress);
  check_flags(f, '0, "window 2^32 - 1: PN 1");

  // a new install restarts the receive state at 1 with its own window
  rx.install(8'd4, KEY_256, key, SciA, jice_ref_inline::PolicyAll, 32'd2);
  check(rx.rx_next_pn[4] == 33'd1 && rx.replay_window[4] == 32'd2, "install: replay state");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd8, p[8], egress);
  check(f == '0 && rx.rx_next_pn[4] == 33'd9, "after install: PN 8");
  f = validate(rx, 8'd4, 2'd1, 28, 0, 32'd7, p[7], egress);
  check_flags(f, '0, "window 2 after install: PN 7");
endtask

// Start errors: flags, egress of zero bytes, no PN consumed, no state change, next frame intact
task automatic t_start_errors();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t prot;
  jice_ref_bytes_t ingress;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  sb_t sb;
  flags_t f;
  jice_ref_inline::policy_t pol;
  cfg = new();
  cfg.num_contexts = 16;
  m = new(cfg);
  key = rand_key();
  m.install(8'd5, KEY_256, key, SciA);
  m.set_tx_next_pn(8'd5, 33'd100);
  m.set_rx_next_pn(8'd5, 33'd100);
  frame = make_frame(28, 64, SciA);
  prot = expect_protect(key, KEY_256, SciA, 32'd200, 2'd1, 28, 0, frame);
  for (int k = 0; k < 30; k++) begin
    string what;
    flags_t exp;
    bit dir;
    dir = k[0];
    sb  = make_sb(8'd5, dir, 2'd1, 28, 0, 32'd200);
    exp = flag(Malformed);
    case (k / 2)
      0: sb.mode = 2'd3;
      1: sb.conf_offset = 7'd1;
      2: begin
        sb.mode = 2'd0;
        sb.conf_offset = 7'd30;
      end
      3: sb.aad_len = 8'd19;
      4: sb.aad_len = 8'd65;
      5: sb.aad_len = 8'd0;
      6: sb.ctx = 8'd16;
      7: sb.ctx = 8'd255;
      8: sb.reserved = 12'h002;  // bit 0 is RX_ERR on a one-beat frame, not reserved
      9: sb.reserved = 12'h800;
      10: begin
        sb.ctx = 8'd15;  // in range, never installed
        exp = flag(NoKey);
      end
      11: begin
        sb.ctx = 8'd6;
        m.install(8'd6, KEY_128, key, SciA);
        m.zeroize(8'd6);
        exp = flag(NoKey);
      end
      12: begin
        sb.ctx = 8'd7;
        m.install(8'd7, KEY_256, key, SciA);
        m.ctx_err[7] = 1'b1;
        exp = flag(CtxErr);
      end
      13: begin
        sb.ctx = 8'd8;  // no key and a context-word error: the word is not used
        m.zeroize(8'd8);
        m.ctx_err[8] = 1'b1;
        exp = flag(CtxErr);
      end
      default: begin
        sb.ctx = 8'd9;
        pol = jice_ref_inline::PolicyAll;
        pol.allow_inline = 1'b0;
        m.install(8'd9, KEY_256, key, SciA, pol);
        exp = flag(PolicyFail);
      end
    endcase
    what = $sformatf("start error %0d (%s)", k / 2, dir ? "validate" : "protect");
    ingress = dir ? prot : frame;
    f = m.frame(sb, ingress, egress);
    check_flags(f, exp, what);
    check_bytes(egress, zeros(ingress.size()), {what, ": zero egress"});
    check(m.tx_next_pn[5] == 33'd100 && m.rx_next_pn[5] == 33'd100, {what, ": no PN state change"});
  end
  // the limits themselves are accepted: AAD_LEN 20 and 64, CONF_OFFSET 127, the last context
  m.install(8'd15, KEY_128, key, SciA);
  f = m.frame(make_sb(8'd15, 1'b0, 2'd1, 20), frame, egress);
  check_flags(f, '0, "AAD_LEN 20");
  f = m.frame(make_sb(8'd15, 1'b0, 2'd1, 64), frame, egress);
  check_flags(f, '0, "AAD_LEN 64, the last context");
  f = m.frame(make_sb(8'd15, 1'b0, 2'd2, 28, 127), frame, egress);
  check_flags(f, '0, "CONF_OFFSET 127");
  // direction bits of the policy
  pol = jice_ref_inline::PolicyAll;
  pol.allow_protect = 1'b0;
  m.install(8'd10, KEY_256, key, SciA, pol);
  f = m.frame(make_sb(8'd10, 1'b0, 2'd1, 28), frame, egress);
  check_flags(f, flag(PolicyFail), "policy forbids protect");
  check(m.tx_next_pn[10] == 33'd1, "policy failure consumes no PN");
  m.set_rx_next_pn(8'd10, 33'd200);
  f = validate(m, 8'd10, 2'd1, 28, 0, 32'd200, prot, egress);
  check_flags(f, '0, "policy forbids protect: validate passes");
  pol = jice_ref_inline::PolicyAll;
  pol.allow_validate = 1'b0;
  m.install(8'd11, KEY_256, key, SciA, pol);
  m.set_rx_next_pn(8'd11, 33'd200);
  f = validate(m, 8'd11, 2'd1, 28, 0, 32'd200, prot, egress);
  check_flags(f, flag(PolicyFail), "policy forbids validate");
  check_bytes(egress, zeros(prot.size()), "policy failure: no plaintext leaves");
  check(m.rx_next_pn[11] == 33'd200, "policy failure: replay state kept");
  f = m.frame(make_sb(8'd11, 1'b0, 2'd1, 28), frame, egress);
  check_flags(f, '0, "policy forbids validate: protect passes");
  // exhausted and forbidden: both start errors
  m.set_tx_next_pn(8'd10, 33'h1_0000_0000);
  f = m.frame(make_sb(8'd10, 1'b0, 2'd1, 28), frame, egress);
  check_flags(f, flag(PolicyFail) | flag(PnExhaust), "exhausted and forbidden");
  // the next frame of the context is not affected
  f = m.frame(make_sb(8'd5, 1'b0, 2'd1, 28), frame, egress);
  check_flags(f, '0, "after the start errors");
  check_bytes(egress, expect_protect(key, KEY_256, SciA, 32'd100, 2'd1, 28, 0, frame),
              "after the start errors: PN 100");
  f = validate(m, 8'd5, 2'd1, 28, 0, 32'd200, prot, egress);
  check(f == '0 && m.rx_next_pn[5] == 33'd201, "after the start errors: validate");
endtask

// End errors: frames too short or too long
task automatic t_end_errors();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t prot;
  jice_ref_bytes_t exp;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  flags_t f;
  cfg = new();
  m = new(cfg);
  key = rand_key();
  m.install(8'd1, KEY_128, key, SciA);
  m.set_tx_next_pn(8'd1, 33'd40);

  // protect shorter than AAD_LEN: MALFORMED, the PN used and written, no ICV
  frame = make_frame(28, 0, SciA);
  frame = slice(frame, 0, 27);
  f = m.frame(make_sb(8'd1, 1'b0, 2'd1, 28), frame, egress);
  check_flags(f, flag(Malformed), "protect of 27 bytes with AAD_LEN 28");
  check(m.tx_next_pn[1] == 33'd41 && m.last_pn == 32'd40, "an end error has used its PN");
  exp = frame;
  exp[19] = 8'd40;
  check_bytes(egress, exp, "protect of 27 bytes leaves without an ICV");
  frame = slice(frame, 0, 10);
  f = m.frame(make_sb(8'd1, 1'b0, 2'd0, 20), frame, egress);
  check_flags(f, flag(Malformed), "protect of 10 bytes");
  check_bytes(egress, frame, "protect of 10 bytes: no PN field to write");
  // exactly AAD_LEN bytes past the SecTAG: an empty text, GMAC over the header
  frame = make_frame(36, 0, SciA);
  f = m.frame(make_sb(8'd1, 1'b0, 2'd1, 36), frame, egress);
  check_flags(f, '0, "protect of AAD_LEN bytes");
  check_bytes(egress, expect_protect(key, KEY_128, SciA, 32'd42, 2'd1, 36, 0, frame),
              "protect of AAD_LEN bytes");

  // the longest frame and one byte more
  frame = make_frame(20, 16383 - 20, SciA);
  f = m.frame(make_sb(8'd1, 1'b0, 2'd1, 20), frame, egress);
  check(f == '0 && egress.size() == 16383 + 16, "protect of 16,383 bytes");
  frame.push_back(8'h5a);
  f = m.frame(make_sb(8'd1, 1'b0, 2'd1, 20), frame, egress);
  check_flags(f, flag(Malformed), "protect of 16,384 bytes");
  exp = expect_protect(key, KEY_128, SciA, 32'd44, 2'd1, 20, 0, frame);
  check_bytes(egress, slice(exp, 0, 16384), "protect of 16,384 bytes: processed, no ICV");

  // validate shorter than AAD_LEN + 16: MALFORMED, stripped when 16 bytes or more
  m.set_rx_next_pn(8'd1, 33'd1);
  frame = make_frame(28, 1, SciA);
  prot = expect_protect(key, KEY_128, SciA, 32'd5, 2'd1, 28, 0, frame);
  f = validate(m, 8'd1, 2'd1, 28, 0, 32'd5, prot, egress);
  check(f == '0 && m.rx_next_pn[1] == 33'd6, "validate of AAD_LEN + 17 bytes");
  prot = slice(prot, 0, 43);
  f = validate(m, 8'd1, 2'd1, 28, 0, 32'd7, prot, egress);
  check_flags(f, flag(Malformed), "validate of 43 bytes with AAD_LEN 28");
  check_bytes(egress, slice(prot, 0, 27), "validate of 43 bytes: stripped");
  check(m.rx_next_pn[1] == 33'd6, "a malformed frame does not move the state");
  prot = slice(prot, 0, 12);
  f = validate(m, 8'd1, 2'd1, 28, 0, 32'd7, prot, egress);
  check_flags(f, flag(Malformed), "validate of 12 bytes");
  check_bytes(egress, prot, "validate of 12 bytes: nothing to strip");
  // a malformed frame below the window: no replay check either
  f = validate(m, 8'd1, 2'd1, 28, 0, 32'd2, prot, egress);
  check_flags(f, flag(Malformed), "validate of 12 bytes, replayed");

  // validate of 16,383 bytes passes; 16,384 bytes with a right ICV is MALFORMED, state kept
  frame = make_frame(20, 16383 - 36, SciA);
  prot = expect_protect(key, KEY_128, SciA, 32'd9, 2'd1, 20, 0, frame);
  f = validate(m, 8'd1, 2'd1, 20, 0, 32'd9, prot, egress);
  check(f == '0 && m.rx_next_pn[1] == 33'd10, "validate of 16,383 bytes");
  frame.push_back(8'ha5);
  prot = expect_protect(key, KEY_128, SciA, 32'd12, 2'd1, 20, 0, frame);
  f = validate(m, 8'd1, 2'd1, 20, 0, 32'd12, prot, egress);
  check_flags(f, flag(Malformed), "validate of 16,384 bytes");
  exp = frame;
  exp[19] = 8'd12;
  check_bytes(egress, exp, "validate of 16,384 bytes: decrypted and stripped");
  check(m.rx_next_pn[1] == 33'd10, "a frame too long does not move the state");
  // the next frame is not affected
  frame = make_frame(20, 30, SciA);
  prot = expect_protect(key, KEY_128, SciA, 32'd12, 2'd1, 20, 0, frame);
  f = validate(m, 8'd1, 2'd1, 20, 0, 32'd12, prot, egress);
  check(f == '0 && m.rx_next_pn[1] == 33'd13, "after the end errors");
endtask

// Counters of good, failed and malformed frames, wrapping
task automatic t_counters();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t prot;
  jice_ref_bytes_t bad;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  cfg = new();
  m = new(cfg);
  key = rand_key();
  m.install(8'd0, KEY_256, key, SciA);
  frame = make_frame(20, 50, SciA);
  void'(m.frame(make_sb(8'd0, 1'b0, 2'd1, 20), frame, prot));
  void'(m.frame(make_sb(8'd0, 1'b0, 2'd1, 20), frame, egress));
  void'(validate(m, 8'd0, 2'd1, 20, 0, 32'd1, prot, egress));
  void'(validate(m, 8'd0, 2'd1, 20, 0, 32'd1, prot, egress));  // replayed
  bad = prot;
  bad[30] ^= 8'h04;
  m.set_rx_next_pn(8'd0, 33'd1);
  void'(validate(m, 8'd0, 2'd1, 20, 0, 32'd1, bad, egress));  // forged
  void'(m.frame(make_sb(8'd0, 1'b0, 2'd3, 20), frame, egress));  // malformed, start
  void'(validate(m, 8'd0, 2'd1, 20, 0, 32'd1, slice(prot, 0, 30), egress));  // malformed, end
  check(
    m.cnt_protected == 2 && m.cnt_validated == 1 && m.cnt_replay_fail == 1 &&
        m.cnt_icv_fail == 1 && m.cnt_malformed == 2,
    $sformatf(
    "counters %0d %0d %0d %0d %0d",
    m.cnt_protected,
    m.cnt_validated,
    m.cnt_icv_fail,
    m.cnt_replay_fail,
    m.cnt_malformed
    ));
  m.cnt_protected = 32'hffff_ffff;
  void'(m.frame(make_sb(8'd0, 1'b0, 2'd1, 20), frame, egress));
  check(m.cnt_protected == 0, "counters wrap");
endtask

// SecTAG short length ("Frame format", "Short length and padding"; IEEE Std 802.1AE-2018, 9.7):
// the table of the specification case by case, the expected bytes from expect_protect()
task automatic t_sl();
  jice_ref_cfg cfg;
  jice_ref_inline m;
  jice_ref_bytes_t frame;
  jice_ref_bytes_t plain;
  jice_ref_bytes_t prot;
  jice_ref_bytes_t ing;
  jice_ref_bytes_t egress;
  bit [255:0] key;
  flags_t f;
  int unsigned hdrs[3] = '{20, 28, 36};
  int unsigned secs[4] = '{1, 10, 47, 48};
  bit [31:0] pn;
  cfg = new();
  m = new(cfg);
  key = rand_key();
  m.install(8'd4, KEY_128, key, SciA);
  pn = 32'd100;
  foreach (hdrs[h]) begin
    foreach (secs[s]) begin
      int unsigned tag_end;
      int unsigned user;
      string what;
      tag_end = (hdrs[h] >= 28) ? 28 : 20;
      if (tag_end + secs[s] < hdrs[h]) continue;  // the secure data starts inside the header
      user = tag_end + secs[s] - hdrs[h];
      what = $sformatf("SL hdr %0d secure %0d", hdrs[h], secs[s]);
      frame = make_frame(hdrs[h], user, SciA);
      check(frame[15] == ((secs[s] < 48) ? 8'(secs[s]) : 8'h00), {what, ": the SL octet"});
      // protect: good; one octet longer or shorter with the same SL: MALFORMED, no ICV
      prot = protect_pn(m, 8'd4, pn, 2'd1, hdrs[h], frame);
      check_bytes(prot, expect_protect(key, KEY_128, SciA, pn, 2'd1, hdrs[h], 0, frame), {
                  what, ": protect"});
      plain = frame;
      for (int i = 0; i < 4; i++) plain[16+i] = pn[31-8*i-:8];
      if (secs[s] < 48) begin
        ing = frame;
        ing.push_back(8'h00);
        m.set_tx_next_pn(8'd4, {1'b0, pn + 32'd1});
        f = m.frame(make_sb(8'd4, 1'b0, 2'd1, hdrs[h]), ing, egress);
        check_flags(f, flag(Malformed), {what, ": protect one octet longer than SL"});
        check(egress.size() == ing.size(), {what, ": protect one octet longer, no ICV"});
        ing = frame;
        ing[15] = 8'h00;
        f = m.frame(make_sb(8'd4, 1'b0, 2'd1, hdrs[h]), ing, egress);
        check_flags(f, flag(Malformed), {what, ": protect with SL 0"});
      end
      // validate: as it is, padded by 1 and by up to the 60-byte minimum frame, cut in its ICV
      m.set_rx_next_pn(8'd4, {1'b0, pn});
      f = validate(m, 8'd4, 2'd1, hdrs[h], 0, pn, prot, egress);
      check_flags(f, '0, {what, ": validate"});
      check_bytes(egress, plain, {what, ": validate"});
      if (secs[s] < 48) begin
        for (int unsigned p = 1; p <= 45; p += 22) begin
          ing = prot;
          repeat (p) ing.push_back(8'($urandom()));
          m.set_rx_next_pn(8'd4, {1'b0, pn});
          f = validate(m, 8'd4, 2'd1, hdrs[h], 0, pn, ing, egress);
          check_flags(f, '0, $sformatf("%s: validate padded by %0d", what, p));
          check_bytes(egress, plain, $sformatf("%s: padding of %0d dropped", what, p));
        end
        ing = prot;
        void'(ing.pop_back());
        m.set_rx_next_pn(8'd4, {1'b0, pn});
        f = validate(m, 8'd4, 2'd1, hdrs[h], 0, pn, ing, egress);
        check_flags(f, flag(Malformed), {what, ": validate cut in the ICV"});
        check(m.rx_next_pn[4] == {1'b0, pn}, {what, ": a cut frame does not move the state"});
      end else begin
        // SL 0: the ICV is the last 16 octets; one octet of padding makes the ICV fail
        ing = prot;
        ing.push_back(8'h00);
        m.set_rx_next_pn(8'd4, {1'b0, pn});
        f = validate(m, 8'd4, 2'd1, hdrs[h], 0, pn, ing, egress);
        check_flags(f, flag(IcvFail), {what, ": SL 0 with an octet after the ICV"});
      end
      pn = pn + 32'd10;
    end
  end
  // reserved SL values, no secure data, an SL that ends inside the AAD_LEN header
  frame = make_frame(20, 30, SciA);
  frame[15] = 8'd48;
  m.set_tx_next_pn(8'd4, 33'd500);
  f = m.frame(make_sb(8'd4, 1'b0, 2'd1, 20), frame, egress);
  check_flags(f, flag(Malformed), "protect with SL 48");
  frame[15] = 8'h40 | 8'd30;
  f = m.frame(make_sb(8'd4, 1'b0, 2'd1, 20), frame, egress);
  check_flags(f, flag(Malformed), "protect with a reserved SL bit");
  frame = make_frame(20, 0, SciA);
  f = m.frame(make_sb(8'd4, 1'b0, 2'd1, 20), frame, egress);
  check_flags(f, flag(Malformed), "protect without secure data");
  frame = make_frame(36, 4, SciA);
  frame[15] = 8'd5;
  prot = expect_protect(key, KEY_128, SciA, 32'd600, 2'd1, 36, 0, frame);
  m.set_rx_next_pn(8'd4, 33'd600);
  f = validate(m, 8'd4, 2'd1, 36, 0, 32'd600, prot, egress);
  check_flags(f, flag(Malformed), "validate with an SL that ends inside the header");
endtask
