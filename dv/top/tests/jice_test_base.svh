// Base of the top-level tests: bring-up (reset, identification, queues, keys), job helpers that
// build encryption, decryption and GMAC jobs with the reference model, and the end-of-test
// check. A test overrides body().
class jice_test_base;

  string           name;
  jice_env         env;
  longint unsigned max_cycles;  // watchdog of the test (core clock cycles)

  function new(string name, jice_env env);
    this.name       = name;
    this.env        = env;
    this.max_cycles = 2_000_000;
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    body();
  endtask

  // Reset, check identification, enable the engine, set up queues 0..nq-1
  task bring_up(int unsigned nq = 1, int unsigned ring_log2 = 4, bit [31:0] irq_enable = '0);
    env.reset();
    env.sw.init(irq_enable);
    for (int unsigned q = 0; q < nq; q++) env.sw.setup_queue(q, ring_log2, 1 + q % 4);
  endtask

  // A job with fresh random data
  function jice_job new_job(int unsigned q, bit [7:0] ctx, bit dir, int unsigned iv_len,
                            int unsigned aad_len, int unsigned text_len, int unsigned tag_len = 16,
                            bit gmac = 1'b0, bit gather = 1'b0);
    jice_job j;
    j         = new($sformatf("%s-job", name));
    j.q       = q;
    j.ctx     = ctx;
    j.dir     = dir;
    j.gmac    = gmac;
    j.gather  = gather;
    j.tag_len = tag_len;
    j.iv      = jice_job::rand_bytes(iv_len);
    j.aad     = jice_job::rand_bytes(aad_len);
    j.text    = jice_job::rand_bytes(text_len);
    return j;
  endfunction

  // Turn a job into a decryption of its own text encrypted with the current key of its context:
  // the text becomes the ciphertext and the expected tag the model's tag (forge: one bit of the
  // tag flipped, so the job must end with ST_AUTH_FAIL).
  function void make_decrypt(jice_job j, bit forge = 1'b0);
    jice_ref_gcm     g;
    jice_ref_bytes_t c;
    jice_ref_bytes_t t;
    g = jice_ref_gcm::get(env.ctxs.key[j.ctx], env.ctxs.key_size[j.ctx]);
    g.encrypt(j.iv, j.aad, j.text, j.tag_len, c, t);
    j.dir    = 1'b1;
    j.text   = c;
    j.tag_in = t;
    if (forge) begin
      int unsigned b;
      b = $urandom_range(j.tag_len - 1);
      j.tag_in[b] = j.tag_in[b] ^ (8'd1 << $urandom_range(7));
    end
  endfunction

  // A length drawn mostly short: 0..16 (30 %), 17..256 (40 %), 257..2048 (22 %), up to max
  static function int unsigned rand_len(int unsigned max = 9216);
    int unsigned p;
    int unsigned n;
    p = $urandom_range(99);
    if (p < 30) n = $urandom_range(16);
    else if (p < 70) n = $urandom_range(256, 17);
    else if (p < 92) n = $urandom_range(2048, 257);
    else n = $urandom_range(max, 2049);
    return (n > max) ? max : n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // IVs whose counter reaches the inc32 wrap. J0 = GHASH_H(IV padded || [len(IV)]_64): for an IV
  // of n blocks X_1..X_n and its length block L, J0 = X_1 H^(n+1) + X_2 H^n + ... + X_n H^2 + L H,
  // so with the other blocks drawn, X_1 = (J0 + the rest) (H^(n+1))^-1 gives any wanted J0 (X_1
  // is a whole block when the IV has 16 bytes or more). H comes from the reference model.
  // ---------------------------------------------------------------------------------------------
  // a^e in GF(2^128)
  static function bit [127:0] gf_power(bit [127:0] a, int unsigned e);
    bit [127:0] r;
    r = {1'b1, 127'b0};  // the field element 1 (x^0 at bit 127)
    for (int unsigned i = 0; i < e; i++) r = jice_ref_gf128::mul(r, a);
    return r;
  endfunction

  // a^-1 = a^(2^128 - 2) by square and multiply
  static function bit [127:0] gf_inverse(bit [127:0] a);
    bit [127:0] r;
    bit [127:0] sq;
    r  = {1'b1, 127'b0};
    sq = a;
    for (int unsigned i = 0; i < 128; i++) begin
      if (i != 0) r = jice_ref_gf128::mul(r, sq);
      sq = jice_ref_gf128::mul(sq, sq);
    end
    return r;
  endfunction

  // An IV of n bytes (16 to 64) whose J0 under the current key of ctx is j0
  function jice_ref_bytes_t iv_with_j0(bit [7:0] ctx, int unsigned n, bit [127:0] j0);
    jice_ref_gcm     g;
    jice_ref_bytes_t iv;
    bit [127:0]      rest;
    bit [127:0]      x1;
    int unsigned     nblk;
    g    = jice_ref_gcm::get(env.ctxs.key[ctx], env.ctxs.key_size[ctx]);
    nblk = (n + 15) / 16;
    iv   = jice_job::rand_bytes(n);
    rest = jice_ref_gf128::mul({64'h0, 64'(n) * 64'd8}, g.h);
    for (int unsigned i = 1; i < nblk; i++) begin
      rest ^= jice_ref_gf128::mul(jice_ref_util::block_at(iv, 16 * i), gf_power(g.h, nblk + 1 - i));
    end
    x1 = jice_ref_gf128::mul(j0 ^ rest, gf_inverse(gf_power(g.h, nblk + 1)));
    for (int unsigned i = 0; i < 16; i++) iv[i] = x1[127-8*i-:8];
    if (g.j0(iv) != j0)
      jice_env_report::error("counter wrap: the IV solved for J0 does not give it");
    return iv;
  endfunction

  // Jobs of rand_job given an IV whose counter reaches 2^32 - 1 (and most of them the wrap)
  int unsigned wrap_ivs = 0;

  // A random job on one of the queues 0..nq-1 and contexts 0..nctx-1: encryption, decryption
  // (one in ten with a forged tag) or GMAC, IV of 1..64 bytes (half of them 96-bit), every tag
  // length, compact or gather, aligned or not. One in four jobs with text and an IV of 16 bytes
  // or more gets an IV solved for a J0 whose low word is 2^32 - k, k in 1..b + 1 for b text
  // blocks: the counter of text block k wraps to 0 (inc32), or, for k = b + 1, the last block's
  // counter is 2^32 - 1. An install under traffic may change the key before the job reads its
  // context; the job then runs without the wrap, and the model still predicts it.
  function jice_job rand_job(int unsigned nq, int unsigned nctx, int unsigned max_len = 9216);
    jice_job     j;
    int unsigned kind;
    int unsigned tags[$] = '{4, 8, 12, 13, 14, 15, 16};
    int unsigned iv_len;
    kind   = $urandom_range(99);
    iv_len = ($urandom_range(1) == 0) ? 12 : $urandom_range(64, 1);
    j = new_job($urandom_range(nq - 1), 8'($urandom_range(nctx - 1)), 1'b0, iv_len,
                rand_len(max_len), rand_len(max_len), tags[$urandom_range(tags.size() - 1)],
                kind >= 90, $urandom_range(1) == 1);
    j.aligned  = ($urandom_range(4) == 0);
    j.irq      = ($urandom_range(4) == 0);
    j.max_segs = $urandom_range(MaxListEntries, 1);
    if (j.gmac) j.text.delete();
    if (iv_len >= 16 && j.text.size() != 0 && $urandom_range(3) == 0) begin
      int unsigned tblk;
      bit [31:0]   k;
      tblk = (j.text.size() + 15) / 16;
      k    = 32'($urandom_range(tblk + 1, 1));
      j.iv = iv_with_j0(j.ctx, iv_len, {$urandom(), $urandom(), $urandom(), 32'd0 - k});
      wrap_ivs++;
    end
    if (kind >= 50 && kind < 90) make_decrypt(j, kind >= 86);
    return j;
  endfunction

  // Build, post, ring and wait for one job
  task run_one(jice_job j);
    j.build(env.mem, env.alloc);
    env.sw.submit(j);
    env.sw.wait_all();
  endtask

  // Contexts 0..n-1 get random keys of every built size in turn
  task install_keys(int unsigned n, int unsigned first = 0);
    for (int unsigned c = first; c < first + n; c++) begin
      jice_key_size_e ks;
      ks = jice_env::rand_key_size();
      env.install(8'(c), ks, jice_env::rand_key(ks));
    end
  endtask

endclass : jice_test_base
