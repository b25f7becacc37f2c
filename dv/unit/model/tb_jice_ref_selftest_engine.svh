// Job-model part of the model self-test (included into tb_jice_ref_selftest): descriptor forms,
// every completion status, every ST_MALFORMED detail, key-load responses and ring addressing.
// Expected values come from the GCM class directly, so these checks cover the descriptor
// decoding, buffer gathering and status rules of the job model.

localparam longint unsigned DescA = 64'h1000;
localparam longint unsigned CplA = 64'h2000;
localparam longint unsigned AadA = 64'h10000;
localparam longint unsigned TextA = 64'h20000;
localparam longint unsigned OutA = 64'h30000;
localparam longint unsigned TagA = 64'h40000;
localparam longint unsigned ListA = 64'h50000;
localparam longint unsigned IvA = 64'h60003;

// A fresh memory with AAD, text and IV in place and a compact encryption descriptor
function automatic jice_ref_desc base_desc(jice_ref_mem mem, jice_ref_bytes_t iv,
                                           jice_ref_bytes_t aad, jice_ref_bytes_t text);
  jice_ref_desc d;
  d = new();
  d.ctx      = 8'd3;
  d.tag_len  = 5'd16;
  d.iv_len   = 7'(iv.size());
  d.aad_len  = 16'(aad.size());
  d.text_len = 16'(text.size());
  d.cookie   = 32'hc00c1e5;
  d.aad_ptr  = AadA;
  d.text_ptr = TextA;
  d.out_ptr  = OutA;
  d.tag_ptr  = TagA;
  if (iv.size() <= 16) begin
    d.set_iv_inline(iv);
  end else begin
    d.w6 = IvA;
    d.w7 = '0;
    mem.write_bytes(IvA, iv);
  end
  mem.write_bytes(AadA, aad);
  mem.write_bytes(TextA, text);
  return d;
endfunction

function automatic jice_ref_result run(jice_ref_engine eng, jice_ref_desc d);
  d.write(eng.mem, DescA);
  return eng.run_job(8'd5, 16'd77, DescA, CplA);
endfunction

function automatic void expect_status(jice_ref_result r, jice_status_e st, jice_mal_e det,
                                      string what);
  check(
    r.status == st && r.detail == det, $sformatf(
    "%s: got %s/%s expected %s/%s", what, r.status.name(), r.detail.name(), st.name(), det.name()));
  if (st != ST_OK && st != ST_AUTH_FAIL) begin
    check(!r.out_defined && !r.tag_write, {what, ": no output or tag after an error"});
  end
endfunction

// Split len bytes at base into segments of the given sizes (the last takes the rest) at
// addresses base + k * 0x1000 + k (every segment at another alignment); returns the list
function automatic void split(jice_ref_mem mem, longint unsigned list_a, longint unsigned src,
                              int unsigned len, int unsigned parts, bit copy,
                              output longint unsigned pa[$], output int unsigned pl[$]);
  int unsigned left;
  int unsigned ofs;
  jice_ref_bytes_t b;
  pa.delete();
  pl.delete();
  left = len;
  ofs  = 0;
  for (int unsigned k = 0; k < parts && left > 0; k++) begin
    int unsigned n;
    n = (k == parts - 1) ? left : (left / (parts - k)) + k;
    if (n > left) n = left;
    pa.push_back(src + 64'h100000 + 64'(k) * 64'h1000 + 64'(k));
    pl.push_back(n);
    if (copy) begin
      b = mem.read_bytes(src + 64'(ofs), n);
      mem.write_bytes(pa[k], b);
    end
    ofs += n;
    left -= n;
  end
  jice_ref_desc::write_list(mem, list_a, pa, pl);
endfunction

task automatic t_engine();
  jice_ref_cfg cfg;
  jice_ref_mem mem;
  jice_ref_ctx_table ctxs;
  jice_ref_engine eng;
  jice_ref_desc d;
  jice_ref_result r;
  jice_ref_result r2;
  jice_ref_gcm g;
  jice_ref_bytes_t iv;
  jice_ref_bytes_t aad;
  jice_ref_bytes_t text;
  jice_ref_bytes_t c;
  jice_ref_bytes_t t;
  jice_ref_bytes_t p;
  jice_ref_bytes_t b;
  bit [255:0] key;
  longint unsigned pa[$];
  int unsigned pl[$];

  cfg = new();
  cfg.num_contexts = 16;
  cfg.key_sizes = 3'b101;
  mem  = new();
  ctxs = new(cfg);
  eng  = new(cfg, mem, ctxs);
  key  = rand_key();
  check(ctxs.request(2'(KL_INSTALL), 8'd3, 2'(KEY_256), key) == KLR_OK, "install");
  check(ctxs.request(2'(KL_INSTALL), 8'd16, 2'(KEY_256), key) == KLR_BAD_CTX, "KLR_BAD_CTX");
  check(ctxs.request(2'(KL_INSTALL), 8'd4, 2'(KEY_192), key) == KLR_BAD_SIZE, "KLR_BAD_SIZE");
  check(ctxs.request(3'd6, 8'd4, 2'(KEY_128), key) == KLR_BAD_OP, "KLR_BAD_OP");
  check(!ctxs.installed[4], "failed install leaves the context empty");
  g = jice_ref_gcm::get(key, KEY_256);

  // Compact encryption, ST_OK, completion record layout
  iv   = rand_bytes(12);
  aad  = rand_bytes(37);
  text = rand_bytes(100);
  d = base_desc(mem, iv, aad, text);
  d.irq = 1'b1;
  r = run(eng, d);
  g.encrypt(iv, aad, text, 16, c, t);
  expect_status(r, ST_OK, MAL_NONE, "compact encryption");
  check_bytes(r.out_bytes, c, "compact encryption output");
  check_bytes(r.tag_bytes, t, "compact encryption tag");
  check(r.tag_write && r.tag_addr == TagA && r.out_defined && r.irq, "compact encryption writes");
  check(r.out_addr.size() == 1 && r.out_addr[0] == OutA && r.out_len[0] == 100,
        "compact output segment");
  b = r.cpl_bytes();
  check(b.size() == 16, "completion record size");
  check_bytes(b, hx("000005004d000000e5c1000c00000000"), "completion record bytes");

  // Same job in gather form: the lists split AAD, text and output at odd addresses
  d.gather = 1'b1;
  split(mem, ListA, AadA, 37, 3, 1'b1, pa, pl);
  split(mem, ListA + 64'h100, TextA, 100, 8, 1'b1, pa, pl);
  split(mem, ListA + 64'h200, OutA, 100, 2, 1'b0, pa, pl);
  d.aad_ptr  = ListA;
  d.text_ptr = ListA + 64'h100;
  d.out_ptr  = ListA + 64'h200;
  r2 = run(eng, d);
  expect_status(r2, ST_OK, MAL_NONE, "gather encryption");
  check_bytes(r2.out_bytes, c, "gather encryption output");
  check_bytes(r2.tag_bytes, t, "gather encryption tag");
  check(r2.out_addr.size() == 2 && r2.out_addr[1] == pa[1] && r2.out_len[1] == pl[1],
        "scatter segments");
  // the scatter writes land where the list says
  r2.apply(mem);
  b = mem.read_bytes(pa[1], pl[1]);
  p = c[pl[0]:c.size()-1];
  check_bytes(b, p, "scatter write image");

  // Decryption of the compact result, then with one tag bit flipped
  d = base_desc(mem, iv, aad, c);
  d.dir = 1'b1;
  mem.write_bytes(TagA, t);
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "decryption");
  check_bytes(r.out_bytes, text, "decryption output");
  check(!r.tag_write && r.tag_unchanged(), "decryption writes no tag");
  b = t;
  b[5] ^= 8'h10;
  mem.write_bytes(TagA, b);
  r = run(eng, d);
  expect_status(r, ST_AUTH_FAIL, MAL_NONE, "tag mismatch");
  check(r.out_defined && !r.tag_write, "tag mismatch output");
  // truncated tag: only TAG_LEN bytes are compared
  d.tag_len = 5'd4;
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "4-byte tag, flip past it");
  d.tag_len = 5'd8;
  r = run(eng, d);
  expect_status(r, ST_AUTH_FAIL, MAL_NONE, "8-byte tag, flip inside it");

  // GMAC (DIR ignored), long IV from memory, one-byte inline IV, empty job
  iv = rand_bytes(40);
  text.delete();
  d = base_desc(mem, iv, aad, text);
  d.gmac = 1'b1;
  d.dir  = 1'b1;
  d.tag_len = 5'd13;
  d.text_ptr = 64'hffff_ffff_ffff_ffff;  // ignored: no text
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "GMAC");
  check_bytes(r.tag_bytes, g.gmac(iv, aad, 13), "GMAC tag");
  check(r.tag_write && r.out_bytes.size() == 0, "GMAC writes the tag only");
  iv = rand_bytes(1);
  text = rand_bytes(17);
  d = base_desc(mem, iv, aad, text);
  r = run(eng, d);
  g.encrypt(iv, aad, text, 16, c, t);
  check_bytes(r.out_bytes, c, "1-byte IV output");
  check_bytes(r.tag_bytes, t, "1-byte IV tag");
  iv = rand_bytes(64);
  aad.delete();
  text.delete();
  d = base_desc(mem, iv, aad, text);
  r = run(eng, d);
  g.encrypt(iv, aad, text, 16, c, t);
  expect_status(r, ST_OK, MAL_NONE, "empty job");
  check_bytes(r.tag_bytes, t, "empty job tag");

  // Every ST_MALFORMED detail
  iv   = rand_bytes(12);
  aad  = rand_bytes(20);
  text = rand_bytes(20);
  d = base_desc(mem, iv, aad, text);
  d.w0_rsv = 64'h2000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "word 0 bit 13");
  d.w0_rsv = 64'h8000_0000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "word 0 bit 31");
  d.w0_rsv = 64'h0020_0000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "word 0 bit 21");
  d.w0_rsv = '0;
  d.w1_rsv = 32'h1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "word 1 bit 32");
  d.w1_rsv = '0;
  expect_status(run(eng, d), ST_OK, MAL_NONE, "clean descriptor");
  iv = rand_bytes(20);
  d = base_desc(mem, iv, aad, text);
  d.w7 = 64'h1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "word 7 with IV pointer");
  d.w7 = '0;
  d.iv_len = 7'd0;
  expect_status(run(eng, d), ST_MALFORMED, MAL_IV_LEN, "IV_LEN 0");
  d.iv_len = 7'd65;
  expect_status(run(eng, d), ST_MALFORMED, MAL_IV_LEN, "IV_LEN 65");
  d.iv_len = 7'd127;
  expect_status(run(eng, d), ST_MALFORMED, MAL_IV_LEN, "IV_LEN 127");
  d.iv_len = 7'd20;
  for (int unsigned tl = 0; tl < 32; tl++) begin
    d.tag_len = 5'(tl);
    r = run(eng, d);
    if (tl == 4 || tl == 8 || (tl >= 12 && tl <= 16)) begin
      expect_status(r, ST_OK, MAL_NONE, $sformatf("TAG_LEN %0d", tl));
      check(r.tag_bytes.size() == tl, "tag bytes");
    end else begin
      expect_status(r, ST_MALFORMED, MAL_TAG_LEN, $sformatf("TAG_LEN %0d", tl));
    end
  end
  d.tag_len = 5'd16;
  d.ctx = 8'd16;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CTX, "CTX 16 of 16");
  d.ctx = 8'd255;
  expect_status(run(eng, d), ST_MALFORMED, MAL_CTX, "CTX 255 of 16");
  d.ctx = 8'd3;
  d.gmac = 1'b1;
  expect_status(run(eng, d), ST_MALFORMED, MAL_GMAC_TEXT, "GMAC with text");
  d.gmac = 1'b0;
  d.tag_ptr = 64'h1 << 48;
  expect_status(run(eng, d), ST_MALFORMED, MAL_ADDR, "tag pointer bit 48");
  d.tag_ptr = TagA;
  d.out_ptr = 64'h8000_0000_0000_0000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_ADDR, "output pointer bit 63");
  d.out_ptr = OutA;
  d.w6 = 64'h0001_0000_0000_0000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_ADDR, "IV pointer bit 48");
  d.w6 = IvA;
  d.aad_len = 0;
  d.aad_ptr = 64'hffff_0000_0000_0000;
  expect_status(run(eng, d), ST_OK, MAL_NONE, "pointer of an empty AAD is ignored");
  d.aad_len = 16'd20;
  d.aad_ptr = AadA;
  // several faults: the lowest detail code wins
  d.iv_len = 7'd0;
  d.tag_len = 5'd3;
  d.w1_rsv = 32'h8000_0000;
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "reserved before IV length");
  d.w1_rsv = '0;
  expect_status(run(eng, d), ST_MALFORMED, MAL_IV_LEN, "IV length before tag length");
  d.iv_len = 7'd20;
  d.tag_len = 5'd16;

  // List faults (gather form)
  d.gather = 1'b1;
  split(mem, ListA, AadA, 20, 2, 1'b1, pa, pl);
  split(mem, ListA + 64'h100, TextA, 20, 3, 1'b1, pa, pl);
  split(mem, ListA + 64'h200, OutA, 20, 1, 1'b0, pa, pl);
  d.aad_ptr  = ListA;
  d.text_ptr = ListA + 64'h100;
  d.out_ptr  = ListA + 64'h200;
  expect_status(run(eng, d), ST_OK, MAL_NONE, "gather lists");
  d.text_ptr = ListA + 64'h108;
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "misaligned list pointer");
  d.text_ptr = ListA + 64'h100;
  mem.write_u64(ListA + 64'h200 + 8, 64'd19);
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "scatter list short (sum)");
  mem.write_u64(ListA + 64'h200 + 8, 64'd21);
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "scatter list over the length");
  mem.write_u64(ListA + 64'h200 + 8, 64'd20);
  mem.write_u64(ListA + 64'h200, 64'h1 << 50);
  expect_status(run(eng, d), ST_MALFORMED, MAL_ADDR, "list entry pointer bit 50");
  mem.write_u64(ListA + 64'h200, OutA);
  mem.write_u64(ListA + 8, 64'd0);
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "zero-length entry");
  // nine entries of one byte for a 9-byte text, then eight for eight bytes
  for (int unsigned k = 0; k < 9; k++) begin
    pa[k] = TextA + 64'(k);
    pl[k] = 1;
  end
  split(mem, ListA, AadA, 20, 2, 1'b0, pa, pl);
  for (int unsigned k = 0; k < 9; k++) begin
    mem.write_u64(ListA + 64'h100 + 16 * 64'(k), TextA + 64'(k));
    mem.write_u64(ListA + 64'h100 + 16 * k + 8, 64'd1);
  end
  mem.write_u64(ListA + 64'h200 + 8, 64'd9);
  d.text_len = 16'd9;
  expect_status(run(eng, d), ST_MALFORMED, MAL_LIST, "nine list entries");
  d.text_len = 16'd8;
  mem.write_u64(ListA + 64'h200 + 8, 64'd8);
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "eight list entries");
  check(r.out_bytes.size() == 8, "eight list entries output");
  // a list read error
  mem.add_rd_err(ListA + 64'h100 + 16 * 7, 16);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "list entry read error");
  mem.clear_errs();
  d.gather = 1'b0;
  d.aad_ptr = AadA;
  d.text_ptr = TextA;
  d.out_ptr = OutA;
  d.text_len = 16'd20;

  // No key, read errors, write errors, descriptor fetch error
  d.ctx = 8'd9;
  expect_status(run(eng, d), ST_NO_KEY, MAL_NONE, "context without a key");
  d.ctx = 8'd3;
  check(ctxs.request(2'(KL_ZERO_ONE), 8'd3, 2'd0, '0) == KLR_OK, "zeroize one");
  expect_status(run(eng, d), ST_NO_KEY, MAL_NONE, "zeroized context");
  check(ctxs.request(2'(KL_INSTALL), 8'd3, 2'(KEY_256), key) == KLR_OK, "install again");
  check(ctxs.request(2'(KL_ZERO_ALL), 8'd200, 2'd0, '0) == KLR_OK, "zeroize all");
  expect_status(run(eng, d), ST_NO_KEY, MAL_NONE, "after zeroize all");
  check(ctxs.request(2'(KL_INSTALL), 8'd3, 2'(KEY_256), key) == KLR_OK, "install again");
  mem.add_rd_err(TextA + 19, 1, AxiRespDec);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "text read DECERR");
  mem.clear_errs();
  mem.add_rd_err(IvA + 19, 1);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "IV read SLVERR");
  mem.clear_errs();
  mem.add_rd_err(AadA, 1);
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "AAD read SLVERR");
  mem.clear_errs();
  mem.add_rd_err(TagA, 16);
  expect_status(run(eng, d), ST_OK, MAL_NONE, "tag area not read by encryption");
  d.dir = 1'b1;
  expect_status(run(eng, d), ST_RD_ERR, MAL_NONE, "expected tag read error");
  mem.clear_errs();
  mem.add_wr_err(OutA + 16, 16);
  expect_status(run(eng, d), ST_WR_ERR, MAL_NONE, "decryption output write error");
  d.dir = 1'b0;
  expect_status(run(eng, d), ST_WR_ERR, MAL_NONE, "encryption output write error");
  mem.clear_errs();
  mem.add_wr_err(TagA + 15, 1);
  r = run(eng, d);
  expect_status(r, ST_WR_ERR, MAL_NONE, "tag write error");
  check(!r.tag_unchanged(), "a tag write may have started");
  mem.clear_errs();
  mem.add_wr_err(CplA, 16);
  r = run(eng, d);
  expect_status(r, ST_OK, MAL_NONE, "completion write error");
  check(r.cpl_err, "completion write error flag");
  mem.clear_errs();
  mem.add_rd_err(DescA + 63, 1);
  r = run(eng, d);
  expect_status(r, ST_DESC_RD_ERR, MAL_NONE, "descriptor read error");
  check(r.cookie_known && r.cookie == '0 && r.cpl_byte_known(8), "cookie zero after the error");
  mem.clear_errs();
  d.w0_rsv = 64'h2000;
  mem.add_rd_err(TextA, 1);
  expect_status(run(eng, d), ST_MALFORMED, MAL_RESERVED, "malformed before read error");
  mem.clear_errs();
  d.w0_rsv = '0;

  // Ring addressing: slot = idx mod 2^RING_SIZE
  d.write(mem, 64'h8000 + 3 * 64);
  r = eng.run_ring(8'd1, 16'd19, 64'h8000, 64'h9000, 4);
  check(r.cpl_addr == 64'h9000 + 3 * 16 && r.status == ST_OK && r.idx == 16'd19,
        "ring slot addressing");
endtask

// Random jobs through the job model, to time it (+perf_jobs=N)
task automatic t_perf(int unsigned jobs);
  jice_ref_cfg cfg;
  jice_ref_mem mem;
  jice_ref_ctx_table ctxs;
  jice_ref_engine eng;
  jice_ref_desc d;
  jice_ref_result r;
  jice_ref_bytes_t iv;
  jice_ref_bytes_t aad;
  jice_ref_bytes_t text;
  longint unsigned bytes;
  int unsigned n_ok;
  if (jobs == 0) return;
  cfg  = new();
  mem  = new();
  ctxs = new(cfg);
  eng  = new(cfg, mem, ctxs);
  for (int unsigned c = 0; c < 16; c++) begin
    ctxs.install(8'(c), jice_key_size_e'(c % 3), rand_key());
  end
  bytes = 0;
  n_ok = 0;
  for (int unsigned j = 0; j < jobs; j++) begin
    iv   = rand_bytes($urandom_range(64, 1));
    aad  = rand_bytes($urandom_range(9216, 0));
    text = rand_bytes($urandom_range(9216, 0));
    d = base_desc(mem, iv, aad, text);
    d.ctx = 8'($urandom_range(15, 0));
    d.tag_len = 5'(12 + $urandom_range(4, 0));
    d.write(mem, DescA);
    r = eng.run_job(8'd0, 16'(j), DescA, CplA);
    bytes += 64'(aad.size()) + 64'(text.size());
    if (r.status == ST_OK) n_ok++;
  end
  check(n_ok == jobs, "random jobs all ST_OK");
  $display("perf: %0d random jobs, %0d bytes of AAD and text", jobs, bytes);
endtask
