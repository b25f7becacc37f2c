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

  // A random job on one of the queues 0..nq-1 and contexts 0..nctx-1: encryption, decryption
  // (one in ten with a forged tag) or GMAC, IV of 1..64 bytes (half of them 96-bit), every tag
  // length, compact or gather, aligned or not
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
