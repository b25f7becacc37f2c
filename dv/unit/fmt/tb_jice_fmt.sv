// Unit testbench of jice_fmt (the job formatter) in the configuration of the test, aimed at its
// AES-CMAC jobs beside GCM jobs.
//
// The testbench plays the scheduler (jobs and read segments, compact form), the context store
// (in-order responses two or more cycles after each request, key, H = E(K, 0^128) from the
// reference AES, usage policy), the read DMA (one in-order stream, each client stream packed from
// byte 0 into bus words, an error flag on the words of a chosen block) and the crypto core
// (random item and H-power ready, job tags released a few cycles after each job's last item).
// Every item is compared with the job's expected items (jice_fmt_tb_job, from the
// specification); every item of a job that may use its context carries the context's key. For
// every CMAC job with ST_OK the test chains its items through the reference AES, C_i = E(K,
// C_(i-1) XOR item), and compares C_n with the MAC of the job computed from the specification,
// and for the examples of NIST SP 800-38B (Appendix D, AES-128 and AES-256) with the published
// MAC. Sections: the examples; random jobs (60 % CMAC, every MAC length, empty and partial
// messages, every context policy of the table below, read errors, scheduler errors, key purge
// pulses) under random backpressure; back-to-back 16-byte and 64-byte CMAC jobs with the key
// changing on every job and nothing stalling, measured in cycles per job against a bound;
// after the traffic, the AES operand's key, counter and CMAC subkey registers are zero.
// Plusargs: +seed=N, +jobs=N (random jobs), +max_cycles=N.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module tb_jice_fmt;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;
  import jice_fmt_tb_pkg::*;

  `JICE_CFG_TYPEDEFS(TbCfg)

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")

  localparam int unsigned DataBytes = SpecDataWidth / 8;
  localparam int unsigned QueueWidth = jice_queue_width(TbCfg);
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(TbCfg);
  localparam int unsigned JobTagWidth = jice_job_tag_width(TbCfg);
  localparam int unsigned MaxJobs = SpecMaxJobs;
  localparam int unsigned NumCtx = 16;  // contexts the test uses (every configuration has 16)
  localparam longint unsigned StallLimit = 5000;

  typedef jice_fmt_tb_job::exp_item_t exp_item_t;

  logic clk_i;
  logic rst_ni;
  logic key_purge;
  logic job_valid;
  logic job_ready;
  jice_job_t job;
  logic rseg_valid;
  logic rseg_ready;
  jice_seg_t rseg;
  logic rd_req_valid;
  logic rd_req_ready;
  jice_rd_req_t rd_req;
  logic rd_data_valid;
  logic rd_data_ready;
  jice_rd_data_t rd_data;
  logic ctx_req_valid;
  logic ctx_req_ready;
  logic [CtxIdxWidth-1:0] ctx_req;
  logic ctx_rsp_valid;
  logic ctx_rsp_ready;
  jice_ctx_t ctx_rsp;
  jice_policy_t ctx_rsp_policy;
  logic [MaxJobs-1:0] busy_tags;
  logic item_valid;
  logic item_ready;
  jice_item_t item;
  jice_aes_op_t aes_op;
  logic hpow_valid;
  logic hpow_ready;
  logic [JobTagWidth-1:0] hpow_job;
  jice_hpow_t hpow;
  logic iv_hash_valid;
  jice_ghlend_t iv_hash;
  logic jres_done;
  logic [JobTagWidth-1:0] jres_job;
  logic idle;

  jice_fmt #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .test_en_i          (1'b0),
    .key_purge_i        (key_purge),
    .job_valid_i        (job_valid),
    .job_ready_o        (job_ready),
    .job_i              (job),
    .rseg_valid_i       (rseg_valid),
    .rseg_ready_o       (rseg_ready),
    .rseg_i             (rseg),
    .rd_req_valid_o     (rd_req_valid),
    .rd_req_ready_i     (rd_req_ready),
    .rd_req_o           (rd_req),
    .rd_data_valid_i    (rd_data_valid),
    .rd_data_ready_o    (rd_data_ready),
    .rd_data_i          (rd_data),
    .ctx_req_valid_o    (ctx_req_valid),
    .ctx_req_ready_i    (ctx_req_ready),
    .ctx_req_o          (ctx_req),
    .ctx_rsp_valid_i    (ctx_rsp_valid),
    .ctx_rsp_ready_o    (ctx_rsp_ready),
    .ctx_rsp_i          (ctx_rsp),
    .ctx_rsp_policy_i   (ctx_rsp_policy),
    .ctx_busy_query_i   ('0),
    .ctx_busy_all_i     (1'b0),
    .ctx_busy_tags_o    (busy_tags),
    .item_valid_o       (item_valid),
    .item_ready_i       (item_ready),
    .item_o             (item),
    .aes_op_o           (aes_op),
    .hpow_valid_o       (hpow_valid),
    .hpow_ready_i       (hpow_ready),
    .hpow_job_o         (hpow_job),
    .hpow_o             (hpow),
    .iv_hash_valid_o    (iv_hash_valid),
    .iv_hash_ready_i    (1'b1),
    .iv_hash_o          (iv_hash),
    .iv_hash_res_valid_i(1'b0),
    .iv_hash_res_i      ('0),
    .jres_done_i        (jres_done),
    .jres_job_i         (jres_job),
    .idle_o             (idle)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // -----------------------------------------------------------------------------------------------
  // Test state
  // -----------------------------------------------------------------------------------------------
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned last_item_cycle = 0;

  // Context table: key, size, installed, H (= L of SP 800-38B), policy
  bit [255:0] ctx_key[NumCtx];
  jice_ref_spec::key_size_e ctx_ks[NumCtx];
  bit ctx_inst[NumCtx];
  bit [127:0] ctx_h[NumCtx];
  jice_ref_spec::policy_t ctx_pol[NumCtx];
  jice_ref_aes ctx_aes[NumCtx];

  // Byte memory of the read DMA model, with an error flag per byte
  bit [7:0] mem[longint unsigned];
  bit mem_err[longint unsigned];
  longint unsigned next_addr = 64'h1000;

  // Streams of the testbench
  jice_fmt_tb_job job_q[$];  // jobs not yet offered
  jice_seg_t rseg_q[$];  // their read segments, in job order
  jice_fmt_tb_job exp_q[$];  // jobs whose items are expected, in job order
  jice_rd_data_t word_q[$];  // read words to return
  bit [7:0] strm_bytes[$];  // stream being packed
  bit strm_err[$];
  int unsigned ctx_pend[$];  // context requests taken, in order
  longint unsigned ctx_due[$];
  longint unsigned rel_due[$];  // tag releases
  int unsigned rel_tag[$];

  // Job whose items are arriving
  jice_fmt_tb_job cur;
  exp_item_t cur_exp[$];
  int unsigned cur_n;
  bit [127:0] cur_chain;

  // Knobs
  int unsigned item_ready_pct = 70;
  int unsigned hpow_ready_pct = 70;
  int unsigned in_pct = 80;
  int unsigned ctx_ready_pct = 80;
  int unsigned rd_req_ready_pct = 80;
  int unsigned rd_data_pct = 80;
  int unsigned ctx_lat = 2;
  int unsigned rel_lat = 10;
  bit purge_on = 1'b0;
  int unsigned n_purge = 0;
  int unsigned n_cmac_ok = 0;
  int unsigned n_mac_ref = 0;
  int unsigned n_jobs_done = 0;
  longint unsigned rate_first = 0;
  longint unsigned rate_last = 0;

  function void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Contexts: the policies the test covers
  // -----------------------------------------------------------------------------------------------
  function automatic jice_ref_spec::key_size_e rand_ks();
    jice_ref_spec::key_size_e k;
    do begin
      k = jice_ref_spec::key_size_e'($urandom_range(2, 0));
    end while (!SpecAesKeySizes[k]);
    return k;
  endfunction

  function automatic void set_ctx(int unsigned c, bit [255:0] key, jice_ref_spec::key_size_e ks,
                                  bit inst, jice_ref_spec::policy_t pol);
    ctx_key[c] = key;
    ctx_ks[c] = ks;
    ctx_inst[c] = inst;
    ctx_pol[c] = pol;
    ctx_aes[c] = new(key, ks);
    ctx_h[c] = ctx_aes[c].encrypt('0);
  endfunction

  function automatic void setup_contexts();
    jice_ref_spec::policy_t p;
    // 0: AES-128 of the SP 800-38B examples, GCM and CMAC; 1: AES-256 of the examples
    set_ctx(0, {128'h2b7e1516_28aed2a6_abf71588_09cf4f3c, 128'h0}, jice_ref_spec::KEY_128, 1'b1,
            jice_ref_spec::PolicyAll);
    set_ctx(1, 256'h603deb10_15ca71be_2b73aef0_857d7781_1f352c07_3b6108d7_2d9810a3_0914dff4,
            jice_ref_spec::KEY_256, 1'b1, jice_ref_spec::PolicyAll);
    // 2: GCM and GMAC only (modes 0)
    p = jice_ref_spec::PolicyAll;
    p.allow_cmac = 1'b0;
    set_ctx(2, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    // 3: CMAC only; 4: no mode (deny_gcm alone)
    p = jice_ref_spec::PolicyAll;
    p.deny_gcm = 1'b1;
    set_ctx(3, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    p.allow_cmac = 1'b0;
    set_ctx(4, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    // 5: no verify; 6: no key; 7: gmac_only (restricts GCM text, not CMAC); 8: queue 0 only;
    // 9: no encrypt (no CMAC generate)
    p = jice_ref_spec::PolicyAll;
    p.allow_decrypt = 1'b0;
    set_ctx(5, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    set_ctx(6, '0, jice_ref_spec::KEY_128, 1'b0, '0);
    p = jice_ref_spec::PolicyAll;
    p.gmac_only = 1'b1;
    set_ctx(7, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    p = jice_ref_spec::PolicyAll;
    p.queues = 8'h01;
    set_ctx(8, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    p = jice_ref_spec::PolicyAll;
    p.allow_encrypt = 1'b0;
    set_ctx(9, {$urandom(), $urandom(), $urandom(), $urandom(), 128'h0}, jice_ref_spec::KEY_128,
            1'b1, p);
    // 10..15: random keys of every built size, everything allowed
    for (int unsigned c = 10; c < NumCtx; c++) begin
      set_ctx(c, {
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom()
              }, rand_ks(), 1'b1, jice_ref_spec::PolicyAll);
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Jobs
  // -----------------------------------------------------------------------------------------------
  function automatic longint unsigned place(input bit [7:0] b[], input int err_blk);
    longint unsigned a;
    a = next_addr + $urandom_range(15, 0);
    foreach (b[i]) begin
      mem[a+i] = b[i];
      mem_err[a+i] = (err_blk >= 0) && (i / 16 == err_blk);
    end
    next_addr = a + b.size() + 64;
    return a;
  endfunction

  function automatic void rand_bytes(ref bit [7:0] b[], input int unsigned n);
    b = new[n];
    foreach (b[i]) b[i] = 8'($urandom());
  endfunction

  function automatic void add_job(jice_fmt_tb_job j);
    jice_seg_t s;
    if (!j.sched_err) begin
      if (j.aad_len != 0) begin
        j.aad_ptr = place(j.aad, -1);
        s.addr = AddrWidth'(j.aad_ptr);
        s.len = LenWidth'(j.aad_len);
        rseg_q.push_back(s);
      end
      if (j.text_len != 0 && !j.gmac) begin
        j.text_ptr = place(j.text, j.err_blk);
        s.addr = AddrWidth'(j.text_ptr);
        s.len = LenWidth'(j.text_len);
        rseg_q.push_back(s);
      end
      if (j.verify()) j.tag_ptr = place(j.tag, -1);
    end
    job_q.push_back(j);
    exp_q.push_back(j);
  endfunction

  function automatic jice_fmt_tb_job make_cmac(int unsigned id, int unsigned c, bit verify,
                                               int unsigned len, int unsigned mac_len);
    jice_fmt_tb_job j;
    j = new(id);
    j.cmac = 1'b1;
    j.dir = verify;
    j.ctx = c;
    j.qid = $urandom_range(SpecNumQueues - 1, 0);
    j.text_len = len;
    j.tag_len = mac_len;
    rand_bytes(j.text, len);
    if (verify) rand_bytes(j.tag, mac_len);
    return j;
  endfunction

  function automatic jice_fmt_tb_job rand_job(int unsigned id);
    jice_fmt_tb_job j;
    int unsigned r;
    int unsigned tag_lens[7];
    tag_lens = '{4, 8, 12, 13, 14, 15, 16};
    r = $urandom_range(99, 0);
    if (r < 60) begin
      r = $urandom_range(99, 0);
      j = make_cmac(id, $urandom_range(NumCtx - 1, 0), 1'($urandom()),
                    (r < 15) ? $urandom_range(16, 0) : ((r < 90) ? $urandom_range(80, 0) :
                                                        $urandom_range(1200, 81)),
                    $urandom_range(jice_ref_spec::MacMaxBytes, jice_ref_spec::MacMinBytes));
    end else begin
      j = new(id);
      j.ctx = $urandom_range(NumCtx - 1, 0);
      j.qid = $urandom_range(SpecNumQueues - 1, 0);
      j.gmac = chance(15);
      j.dir = 1'($urandom());
      j.iv = {$urandom(), $urandom(), $urandom()};
      j.aad_len = chance(30) ? 0 : $urandom_range(40, 1);
      j.text_len = j.gmac ? 0 : $urandom_range(70, 0);
      j.tag_len = tag_lens[$urandom_range(6, 0)];
      j.sched_err = chance(8);
      if (j.sched_err) begin
        j.aad_len = 0;
        j.text_len = 0;
      end
      rand_bytes(j.aad, j.aad_len);
      rand_bytes(j.text, j.text_len);
      if (j.verify()) rand_bytes(j.tag, j.tag_len);
    end
    if (j.text_len != 0 && chance(8)) j.err_blk = $urandom_range(j.text_blocks() - 1, 0);
    return j;
  endfunction

  // The job record of the scheduler
  function automatic jice_job_t job_rec(jice_fmt_tb_job j);
    jice_job_t r;
    r = '0;
    r.qid = QueueWidth'(j.qid);
    r.idx = IdxWidth'(j.id);
    r.ctx = CtxIdxWidth'(j.ctx);
    r.dir = j.dir;
    r.gmac = j.gmac;
    r.cmac = j.cmac;
    r.iv_len = j.cmac ? '0 : IvLenWidth'(12);
    for (int unsigned i = 0; i < 12; i++) r.iv_inline[8*i+:8] = j.iv[95-8*i-:8];
    r.aad_len = LenWidth'(j.aad_len);
    r.text_len = LenWidth'(j.text_len);
    r.tag_len = TagLenWidth'(j.tag_len);
    r.tag_ptr = AddrWidth'(j.tag_ptr);
    r.aad_segs = SegCountWidth'(j.aad_len != 0);
    r.text_segs = SegCountWidth'((j.text_len != 0) && !j.gmac);
    r.status = j.sched_err ? ST_MALFORMED : ST_OK;
    r.detail = j.sched_err ? MAL_RESERVED : MAL_NONE;
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Item check
  // -----------------------------------------------------------------------------------------------
  function automatic void check_item(jice_item_t it, jice_aes_op_t op);
    exp_item_t e;
    string where;
    if (cur == null) begin
      if (exp_q.size() == 0) begin
        fail($sformatf("item of kind %s with no job expected", it.kind.name()));
        return;
      end
      cur = exp_q.pop_front();
      cur.expect_items(ctx_inst[cur.ctx], ctx_pol[cur.ctx], ctx_h[cur.ctx], cur_exp);
      cur_n = 0;
      cur_chain = '0;
    end
    where = $sformatf("%s, item %0d", cur.describe(), cur_n);
    if (cur_n >= cur_exp.size()) begin
      fail({where, ": more items than expected"});
      return;
    end
    e = cur_exp[cur_n];
    if (it.kind != e.kind)
      fail($sformatf("%s: kind %s, expected %s", where, it.kind.name(), e.kind.name()));
    if (it.status != e.status)
      fail($sformatf("%s: status %s, expected %s", where, it.status.name(), e.status.name()));
    if (it.hash_first != e.hash_first || it.hash_last != e.hash_last ||
        it.job_last != e.job_last) begin
      fail($sformatf(
           "%s: flags first/last/job_last %0d%0d%0d, expected %0d%0d%0d",
           where,
           it.hash_first,
           it.hash_last,
           it.job_last,
           e.hash_first,
           e.hash_last,
           e.job_last
           ));
    end
    if (e.check_data && it.data != e.data) begin
      fail($sformatf("%s: data %h, expected %h", where, it.data, e.data));
    end
    if (e.check_nbytes && 32'(it.nbytes) != e.nbytes) begin
      fail($sformatf("%s: nbytes %0d, expected %0d", where, it.nbytes, e.nbytes));
    end
    if (32'(it.tag_len) != cur.tag_len || it.dir != cur.verify()) begin
      fail($sformatf("%s: tag_len %0d dir %0d", where, it.tag_len, it.dir));
    end
    // The key of the job on every item of a job that may use its context, else zero
    if (!cur.sched_err) begin
      if (cur.base_status(ctx_inst[cur.ctx], ctx_pol[cur.ctx]) == ST_OK) begin
        if (op.key != ctx_key[cur.ctx] || 32'(op.key_size) != 32'(ctx_ks[cur.ctx])) begin
          fail({where, ": AES operand key differs from the context's"});
        end
      end else if (op.key != '0) begin
        fail({where, ": a job that may not use its context carries a key"});
      end
    end
    // CMAC chaining through the reference AES
    if (it.kind == ITEM_CMAC && e.check_data) begin
      cur_chain = ctx_aes[cur.ctx].encrypt(cur_chain ^ it.data);
      if (it.hash_last && e.status == ST_OK) begin
        n_cmac_ok++;
        if (cur_chain != cur.mac_spec(ctx_aes[cur.ctx])) begin
          fail($sformatf(
               "%s: MAC %h, the specification gives %h",
               where,
               cur_chain,
               cur.mac_spec(
                 ctx_aes[cur.ctx]
               )
               ));
        end
        if (cur.has_mac_ref) begin
          n_mac_ref++;
          if (cur_chain != cur.mac_ref) begin
            fail($sformatf(
                 "%s: MAC %h, the published example gives %h", where, cur_chain, cur.mac_ref));
          end
        end
      end
    end
    cur_n++;
    if (it.job_last) begin
      if (cur_n != cur_exp.size()) begin
        fail($sformatf("%s: job ended after %0d of %0d items", where, cur_n, cur_exp.size()));
      end
      rel_due.push_back(cycle + rel_lat);
      rel_tag.push_back(32'(it.job));
      n_jobs_done++;
      cur = null;
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // One process for every model: inputs change with nonblocking assignments after the edge
  // -----------------------------------------------------------------------------------------------
  jice_fmt_tb_job offer;
  int unsigned busy_rel;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      job_valid <= 1'b0;
      rseg_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      rd_data_valid <= 1'b0;
      ctx_req_ready <= 1'b0;
      ctx_rsp_valid <= 1'b0;
      item_ready <= 1'b0;
      hpow_ready <= 1'b0;
      jres_done <= 1'b0;
      key_purge <= 1'b0;
    end else begin
      // items, H powers
      if (item_valid && item_ready) begin
        check_item(item, aes_op);
        last_item_cycle = cycle;
        if (rate_first == 0) rate_first = cycle;
        rate_last = cycle;
      end
      if (iv_hash_valid) fail("IV hash slot for a job with a 96-bit IV or no IV");
      item_ready <= chance(item_ready_pct);
      hpow_ready <= chance(hpow_ready_pct);
      // job tag releases
      jres_done <= 1'b0;
      if (rel_due.size() != 0 && rel_due[0] <= cycle) begin
        jres_done <= 1'b1;
        jres_job <= JobTagWidth'(rel_tag.pop_front());
        void'(rel_due.pop_front());
      end
      // jobs and read segments
      if (job_valid && job_ready) void'(job_q.pop_front());
      if (!job_valid || job_ready) begin
        job_valid <= 1'b0;
        if (job_q.size() > 0 && chance(in_pct)) begin
          job_valid <= 1'b1;
          job <= job_rec(job_q[0]);
        end
      end
      if (rseg_valid && rseg_ready) void'(rseg_q.pop_front());
      if (!rseg_valid || rseg_ready) begin
        rseg_valid <= 1'b0;
        if (rseg_q.size() > 0 && chance(in_pct)) begin
          rseg_valid <= 1'b1;
          rseg <= rseg_q[0];
        end
      end
      // context store: in order, ctx_lat cycles or more after the request
      if (ctx_req_valid && ctx_req_ready) begin
        ctx_pend.push_back(32'(ctx_req));
        ctx_due.push_back(cycle + ctx_lat);
      end
      ctx_req_ready <= chance(ctx_ready_pct);
      if (ctx_rsp_valid && ctx_rsp_ready) begin
        void'(ctx_pend.pop_front());
        void'(ctx_due.pop_front());
      end
      if (!ctx_rsp_valid || ctx_rsp_ready) begin
        ctx_rsp_valid <= 1'b0;
        if (ctx_pend.size() > 0 && ctx_due[0] <= cycle) begin
          int unsigned c;
          c = ctx_pend[0];
          ctx_rsp_valid <= 1'b1;
          ctx_rsp.ecc_error <= 1'b0;
          ctx_rsp.installed <= ctx_inst[c];
          ctx_rsp.key_size <= jice_key_size_e'(ctx_ks[c]);
          ctx_rsp.key <= ctx_key[c];
          for (int unsigned i = 0; i < SpecGhashLanes; i++) begin
            ctx_rsp.hpow[i] <= (i == 0) ? ctx_h[c] : {$urandom(), $urandom(), $urandom(),
                                                      $urandom()};
          end
          ctx_rsp_policy <= jice_policy_t'(ctx_pol[c]);
        end
      end
      // read requests: each client stream packed into bus words from byte 0
      if (rd_req_valid && rd_req_ready) begin
        for (int unsigned i = 0; i < 32'(rd_req.len); i++) begin
          longint unsigned a;
          a = longint'(rd_req.addr) + i;
          if (!mem.exists(a)) fail($sformatf("read of 0x%0h, no buffer there", a));
          strm_bytes.push_back(mem.exists(a) ? mem[a] : 8'h00);
          strm_err.push_back(mem_err.exists(a) ? mem_err[a] : 1'b0);
        end
        if (rd_req.last) begin
          while (strm_bytes.size() > 0) begin
            jice_rd_data_t w;
            w = '0;
            w.client = rd_req.client;
            w.user = rd_req.user;
            for (int unsigned b = 0; b < DataBytes && strm_bytes.size() > 0; b++) begin
              w.data[8*b+:8] = strm_bytes.pop_front();
              w.err |= strm_err.pop_front();
              w.nbytes++;
            end
            w.last = (strm_bytes.size() == 0);
            word_q.push_back(w);
          end
        end
      end
      rd_req_ready <= chance(rd_req_ready_pct);
      if (rd_data_valid && rd_data_ready) void'(word_q.pop_front());
      if (!rd_data_valid || rd_data_ready) begin
        rd_data_valid <= 1'b0;
        if (word_q.size() > 0 && chance(rd_data_pct)) begin
          rd_data_valid <= 1'b1;
          rd_data <= word_q[0];
        end
      end
      // key purge pulses
      key_purge <= purge_on && chance(1);
      if (key_purge) n_purge++;
      if (cycle > max_cycles) begin
        fail("cycle limit");
        $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
  end

  task automatic drain(string what);
    longint unsigned t0;
    t0 = cycle;
    while (exp_q.size() != 0 || cur != null || rel_due.size() != 0 || !idle) begin
      @(posedge clk_i);
      if (cycle - last_item_cycle > StallLimit && cycle - t0 > StallLimit) begin
        fail($sformatf("%s: no item for %0d cycles, %0d jobs left", what, StallLimit, exp_q.size()
             ));
        $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
    repeat (5) @(posedge clk_i);
  endtask

  function automatic void set_mac_ref(jice_fmt_tb_job j, bit [127:0] mac);
    j.has_mac_ref = 1'b1;
    j.mac_ref = mac;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sections
  // -----------------------------------------------------------------------------------------------
  bit [7:0] example[64];
  int unsigned n_id = 0;

  task automatic section_examples();
    jice_fmt_tb_job j;
    int unsigned lens[4];
    bit [127:0] mac128[4];
    bit [127:0] mac256[4];
    bit [511:0] m;
    m = {
      128'h6bc1bee2_2e409f96_e93d7e11_7393172a,
      128'hae2d8a57_1e03ac9c_9eb76fac_45af8e51,
      128'h30c81c46_a35ce411_e5fbc119_1a0a52ef,
      128'hf69f2445_df4f9b17_ad2b417b_e66c3710
    };
    for (int unsigned i = 0; i < 64; i++) example[i] = m[511-8*i-:8];
    lens = '{0, 16, 40, 64};
    mac128 = '{128'hbb1d6929_e9593728_7fa37d12_9b756746, 128'h070a16b4_6b4d4144_f79bdd9d_d04a287c,
               128'hdfa66747_de9ae630_30ca3261_1497c827, 128'h51f0bebf_7e3b9d92_fc497417_79363cfe};
    mac256 = '{128'h028962f6_1b7bf89e_fc6b551f_4667d983, 128'h28a7023f_452e8f82_bd4bf28d_8c37c35c,
               128'haaf3d8f1_de5640c2_32f5b169_b9c911e6, 128'he1992190_549f6ed5_696a2c05_6c315410};
    foreach (lens[k]) begin
      for (int unsigned c = 0; c < 2; c++) begin
        j = make_cmac(n_id++, c, 1'b0, lens[k], 16);
        j.qid = 0;
        for (int unsigned i = 0; i < lens[k]; i++) j.text[i] = example[i];
        set_mac_ref(j, (c == 0) ? mac128[k] : mac256[k]);
        add_job(j);
      end
    end
    drain("examples");
    if (n_mac_ref != 8) fail($sformatf("%0d of 8 example MACs compared", n_mac_ref));
  endtask

  task automatic section_random(int unsigned n);
    purge_on = 1'b1;
    // every MAC length, each with every message length residue, generate and verify
    for (int unsigned t = jice_ref_spec::MacMinBytes; t <= jice_ref_spec::MacMaxBytes; t++) begin
      add_job(make_cmac(n_id++, 10 + t % 6, 1'b0, t + 16 * (t % 3), t));
      add_job(make_cmac(n_id++, 10 + t % 6, 1'b1, 33 - t, t));
    end
    repeat (n) add_job(rand_job(n_id++));
    drain("random");
    purge_on = 1'b0;
    if (n_purge == 0) fail("no key purge pulse");
  endtask

  // Back to back, nothing stalling; the key changes on every job
  task automatic section_rate(int unsigned len, real bound_zgw, real bound_bc);
    real bound;
    int unsigned n;
    real cpj;
    n = 200;
    bound = (DataBytes == 16) ? bound_zgw : bound_bc;
    item_ready_pct = 100;
    hpow_ready_pct = 100;
    in_pct = 100;
    ctx_ready_pct = 100;
    rd_req_ready_pct = 100;
    rd_data_pct = 100;
    rel_lat = 4;
    for (int unsigned i = 0; i < n; i++) begin
      add_job(make_cmac(n_id++, 10 + i % 6, 1'(i % 4 == 3), len, 4 + i % 13));
    end
    rate_first = 0;
    drain("rate");
    // first item to last item: n jobs in (n - 1) job intervals
    cpj = real'(rate_last - rate_first) / real'(n - 1);
    $display("jice_fmt: %0d-byte CMAC jobs back to back, key change on every job:", len);
    $display("  %.3f cycles per job (bound %.2f)", cpj, bound);
    if (cpj > bound)
      fail($sformatf("%0d-byte CMAC jobs: %.3f cycles per job over %.2f", len, cpj, bound));
    item_ready_pct = 70;
    hpow_ready_pct = 70;
    in_pct = 80;
    ctx_ready_pct = 80;
    rd_req_ready_pct = 80;
    rd_data_pct = 80;
    rel_lat = 10;
  endtask

  initial begin
    int unsigned seed;
    int unsigned jobs;
    seed = 1;
    jobs = 600;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    process::self().srandom(seed);
    $display("jice_fmt test: %s, DataWidth %0d, MaxJobs %0d, q = %0d, seed %0d", ConfigName,
             SpecDataWidth, MaxJobs, SpecGhashLanes, seed);
    setup_contexts();
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);
    section_examples();
    section_random(jobs);
    // Bounds of the formatter alone: one item per cycle (1.25 items per job: a verify in four
    // adds the MAC item), one read word per cycle at DataWidth 64 (two per block and one or two
    // for an expected MAC)
    section_rate(16, 1.5, 3.0);
    section_rate(64, 4.5, 9.0);
    // After the last job: the AES operand holds no key, counter or subkey
    if (u_dut.u_item.key_q != '0 || u_dut.u_item.ctr_q != '0 || u_dut.u_item.subkey_q != '0) begin
      fail("key, counter or CMAC subkey left in the AES operand after the last job");
    end
    $display("jice_fmt: %0d jobs, %0d CMAC MACs chained and matched (%0d published examples),",
             n_jobs_done, n_cmac_ok, n_mac_ref);
    $display("  %0d key purges", n_purge);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_fmt
