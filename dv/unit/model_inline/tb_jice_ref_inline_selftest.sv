// Self-test of the inline frame transform of the reference model (jice_ref_inline): the cases
// of the inline port specification (the mode table against GCM computed here over the stated
// regions, the transmit PN with threshold and exhaustion, the replay window, every start and
// end error, the zeroed egress of a start error, the counters), then every case of the MACsec
// vector file (scapy's MACsec layer and the cryptography package, dv/vectors/gen_macsec.py) in
// both directions, then extended packet numbering (IEEE Std 802.1AE-2018) and every case of the
// XPN vector file (dv/vectors/gen_macsec_xpn.py). Plusargs: +seed=N, +macsec=<path>,
// +macsec_xpn=<path>.
module tb_jice_ref_inline_selftest;

  import jice_env_spec_pkg::*;  // the specification's constants (jice_ref_spec), never the RTL's
  import jice_ref_pkg::*;

  typedef jice_ref_inline::sb_t sb_t;
  typedef jice_ref_inline::flags_t flags_t;

  localparam int unsigned IcvFail = jice_ref_inline::EsIcvFail;
  localparam int unsigned ReplayFail = jice_ref_inline::EsReplayFail;
  localparam int unsigned NoKey = jice_ref_inline::EsNoKey;
  localparam int unsigned PnExhaust = jice_ref_inline::EsPnExhaust;
  localparam int unsigned Malformed = jice_ref_inline::EsMalformed;
  localparam int unsigned PolicyFail = jice_ref_inline::EsPolicyFail;
  localparam int unsigned CtxErr = jice_ref_inline::EsCtxErr;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("MISMATCH: %s", what);
    end
  endfunction

  function automatic void check_bytes(jice_ref_bytes_t got, jice_ref_bytes_t exp, string what);
    string g;
    string e;
    if (jice_ref_util::bytes_equal(got, exp)) begin
      check(1'b1, what);
      return;
    end
    g = jice_ref_util::to_hex(got);
    e = jice_ref_util::to_hex(exp);
    if (g.len() > 160) g = {g.substr(0, 159), "..."};
    if (e.len() > 160) e = {e.substr(0, 159), "..."};
    check(1'b0, $sformatf(
          "%s: got %0d bytes %s expected %0d bytes %s", what, got.size(), g, exp.size(), e));
  endfunction

  function automatic void check_flags(flags_t got, flags_t exp, string what);
    check(got == exp, $sformatf(
          "%s: flags %s expected %s",
          what,
          jice_ref_inline::flags_name(
            got
          ),
          jice_ref_inline::flags_name(
            exp
          )
          ));
  endfunction

  function automatic flags_t flag(int unsigned pos);
    flags_t f;
    f = '0;
    f[pos] = 1'b1;
    return f;
  endfunction

  function automatic jice_ref_bytes_t rand_bytes(int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'($urandom()));
    return b;
  endfunction

  function automatic bit [255:0] rand_key();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  function automatic jice_ref_bytes_t zeros(int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'h00);
    return b;
  endfunction

  function automatic jice_ref_bytes_t slice(jice_ref_bytes_t b, int unsigned from,
                                            int unsigned to);  // bytes from .. to - 1
    jice_ref_bytes_t s;
    for (int unsigned i = from; i < to && i < b.size(); i++) s.push_back(b[i]);
    return s;
  endfunction

  // A frame with a SecTAG: DA, SA, 88-E5, TCI/AN, SL, PN (zero), [SCI], then header bytes up to
  // hdr_len and user_len bytes of user data; SL the octets after the SecTAG (20 bytes, 28 with
  // the SCI) when fewer than 48 (IEEE Std 802.1AE-2018, 9.7)
  function automatic jice_ref_bytes_t make_frame(int unsigned hdr_len, int unsigned user_len,
                                                 bit [63:0] sci);
    jice_ref_bytes_t f;
    int unsigned     secure;
    secure = hdr_len + user_len - ((hdr_len >= 28) ? 28 : 20);
    f = rand_bytes(12);
    f.push_back(8'h88);
    f.push_back(8'he5);
    f.push_back((hdr_len >= 28) ? 8'h2c : 8'h0c);
    f.push_back((secure < 48) ? 8'(secure) : 8'h00);
    for (int unsigned i = 0; i < 4; i++) f.push_back(8'h00);
    if (hdr_len >= 28) for (int i = 7; i >= 0; i--) f.push_back(sci[8*i+:8]);
    while (f.size() < hdr_len) f.push_back(8'($urandom()));
    f = {f, rand_bytes(user_len)};
    return f;
  endfunction

  function automatic sb_t make_sb(bit [7:0] ctx, bit dir, bit [1:0] mode, int unsigned aad_len,
                                  int unsigned conf_offset = 0, bit [31:0] pn = '0);
    sb_t sb;
    sb             = '0;
    sb.ctx         = ctx;
    sb.dir         = dir;
    sb.mode        = mode;
    sb.aad_len     = 8'(aad_len);
    sb.conf_offset = 7'(conf_offset);
    sb.pn          = pn;
    return sb;
  endfunction

  // Expected protected frame by the specification's table, computed here with the GCM class:
  // PN into bytes 16 to 19, AAD and text regions of the mode, IV = SCI || PN, ICV appended
  function automatic jice_ref_bytes_t expect_protect(
    bit [255:0] key, jice_key_size_e size, bit [63:0] sci, bit [31:0] pn, bit [1:0] mode,
    int unsigned aad_len, int unsigned conf_offset, jice_ref_bytes_t frame);
    jice_ref_gcm g;
    jice_ref_bytes_t iv;
    jice_ref_bytes_t a;
    jice_ref_bytes_t t;
    jice_ref_bytes_t c;
    jice_ref_bytes_t icv;
    int unsigned na;
    for (int i = 0; i < 4; i++) frame[16+i] = pn[31-8*i-:8];
    case (mode)
      jice_ref_inline::ModeIntegrity: na = frame.size();
      jice_ref_inline::ModeConf: na = aad_len;
      default: na = aad_len + conf_offset;
    endcase
    if (na > frame.size()) na = frame.size();
    for (int i = 7; i >= 0; i--) iv.push_back(sci[8*i+:8]);
    for (int i = 3; i >= 0; i--) iv.push_back(pn[8*i+:8]);
    a = slice(frame, 0, na);
    t = slice(frame, na, frame.size());
    g = jice_ref_gcm::get(key, size);
    g.encrypt(iv, a, t, 16, c, icv);
    return {a, c, icv};
  endfunction

  `include "tb_jice_ref_inline_selftest_spec.svh"
  `include "tb_jice_ref_inline_selftest_vectors.svh"
  `include "tb_jice_ref_inline_selftest_xpn.svh"

  initial begin
    int unsigned seed;
    string path;
    string xpn_path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("macsec=%s", path)) path = "dv/tests/cases/macsec.jsonl";
    if (!$value$plusargs("macsec_xpn=%s", xpn_path)) xpn_path = "dv/tests/cases/macsec_xpn.jsonl";
    void'($urandom(seed));
    t_modes();
    t_tx_pn();
    t_replay();
    t_start_errors();
    t_end_errors();
    t_sl();
    t_counters();
    t_vectors(path);
    t_xpn_spec();
    t_xpn_vectors(xpn_path);
    $display("inline model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule : tb_jice_ref_inline_selftest
