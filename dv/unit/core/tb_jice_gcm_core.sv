// Unit testbench of jice_gcm_core in the configuration of the test (jice_tb_cfg_pkg: the DUT takes
// TbCfg; latencies and sizes come from the specification's Spec* values).
//
// Two item streams as their senders give them (doc/core.rst, "Tag unit"; doc/inline.rst,
// "Interfaces"): look-aside jobs (any IV length through J0, AAD and text, encryption, GMAC and
// decryption with forged tags, every tag length, read errors, no key, END items) and inline
// frames (96-bit IV, 16-byte tag, protect and validate). The H powers of each hash go ahead of
// its first hash item. Where the core asks the inline port for gaps (inl_port_gaps), a
// protected frame's first slot follows a cycle without an inline slot while the request is up.
// Lent slots at random: AES slots (hkey_aes), raw products (hkey_mul) and IV hashes (iv_hash).
// Random gaps, random priority collisions, random backpressure on the four
// outputs, idle periods that close the clock gate. Expected output blocks, results and lent
// results come from the reference model (jice_ref_gcm, jice_ref_ghash, jice_ref_gf128), never
// from the design. Sections measure, with the look-aside stream saturating the core: the wait of
// each inline item (zero at an unrolled AES: it enters in the cycle it is offered), its
// output-block latency and the frame result latency after the LEN item; and check that a stalled
// output of one stream does not stop the other; and, under a back-to-back inline stream, the
// completion time of look-aside jobs against the bound of the look-aside minimum share.
// Plusargs: +seed=N, +jobs=N (random section), +la_share=N, +share_frames=N, +verbose.
`include "jice_assert.svh"
module tb_jice_gcm_core;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;
  import jice_core_tb_pkg::*;

  localparam int unsigned Lanes = SpecGhashLanes;
  localparam int unsigned MulStages = SpecGhashMulStages;
  // AES latency of the specification: four stages per round of the largest key size
  // (doc/aes.rst); an upper bound for the iterative AES
  localparam int unsigned AesLatency = 4 * (SpecAesKeySizes[2] ? 14 : (SpecAesKeySizes[1] ? 12 :
                                                                      10));
  // Core latencies of doc/core.rst at an unrolled AES with the outputs ready
  localparam int unsigned OblkLatency = AesLatency + 1;
  localparam int unsigned InlResLatency = AesLatency + Lanes + MulStages;
  localparam int unsigned LaResLatency = AesLatency + Lanes + MulStages + 1;
  localparam longint StallLimit = 20000;
  localparam int unsigned ShareJobs = 4;  // look-aside jobs posted under the inline stream
  localparam int unsigned La = 0;
  localparam int unsigned Inl = 1;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")
  // RTL encodings against the specification's (fails the build naming the field)
  jice_ref_spec_check u_spec_check ();

  logic          clk_i;
  logic          rst_ni;
  logic          item_valid;
  logic          item_ready;
  jice_item_t    item;
  jice_aes_op_t  aes_op;
  logic          hpow_valid;
  logic          hpow_ready;
  jice_hpow_t    hpow;
  logic          iv_hash_valid;
  logic          iv_hash_ready;
  jice_ghlend_t  iv_hash;
  logic          iv_hash_res_valid;
  logic [127:0]  iv_hash_res;
  logic          hkey_aes_valid;
  logic          hkey_aes_ready;
  jice_aeslend_t hkey_aes;
  logic          hkey_aes_res_valid;
  logic [127:0]  hkey_aes_res;
  logic          hkey_mul_valid;
  logic          hkey_mul_ready;
  jice_ghlend_t  hkey_mul;
  logic          hkey_mul_res_valid;
  logic [127:0]  hkey_mul_res;
  logic          oblk_valid;
  logic          oblk_ready;
  jice_oblk_t    oblk;
  logic          jres_valid;
  logic          jres_ready;
  jice_jres_t    jres;
  logic          inl_item_valid;
  logic          inl_item_ready;
  jice_item_t    inl_item;
  jice_aes_op_t  inl_aes_op;
  logic          inl_item_j0;
  logic [127:0]  inl_icv;
  logic          inl_hpow_valid;
  logic          inl_hpow_ready;
  jice_hpow_t    inl_hpow;
  logic          inl_oblk_valid;
  logic          inl_oblk_ready;
  jice_oblk_t    inl_oblk;
  logic          inl_res_valid;
  logic          inl_res_ready;
  jice_jres_t    inl_res;
  logic          inl_busy;
  logic          inl_gap_req;
  logic          idle;
  logic          key_purge;
  logic [$bits(item.job)-1:0] hpow_job;

  // Look-aside minimum share of the core input (+la_share=N; 0, strict priority, by default)
  logic [7:0] la_share;
  initial begin
    int unsigned n;
    n = 0;
    void'($value$plusargs("la_share=%d", n));
    la_share = 8'(n);
  end

  jice_gcm_core #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .test_en_i         (1'b0),
    .key_purge_i       (key_purge),
    .item_valid_i      (item_valid),
    .item_ready_o      (item_ready),
    .item_i            (item),
    .aes_op_i          (aes_op),
    .hpow_valid_i      (hpow_valid),
    .hpow_ready_o      (hpow_ready),
    .hpow_job_i        (hpow_job),
    .hpow_i            (hpow),
    .iv_hash_valid_i       (iv_hash_valid),
    .iv_hash_ready_o       (iv_hash_ready),
    .iv_hash_i             (iv_hash),
    .iv_hash_res_valid_o   (iv_hash_res_valid),
    .iv_hash_res_o         (iv_hash_res),
    .hkey_aes_valid_i    (hkey_aes_valid),
    .hkey_aes_ready_o    (hkey_aes_ready),
    .hkey_aes_i          (hkey_aes),
    .hkey_aes_res_valid_o(hkey_aes_res_valid),
    .hkey_aes_res_o      (hkey_aes_res),
    .hkey_aes_soon_i     (1'b0),
    .hkey_mul_valid_i    (hkey_mul_valid),
    .hkey_mul_ready_o    (hkey_mul_ready),
    .hkey_mul_i          (hkey_mul),
    .hkey_mul_res_valid_o(hkey_mul_res_valid),
    .hkey_mul_res_o      (hkey_mul_res),
    .oblk_valid_o      (oblk_valid),
    .oblk_ready_i      (oblk_ready),
    .oblk_o            (oblk),
    .jres_valid_o      (jres_valid),
    .jres_ready_i      (jres_ready),
    .jres_o            (jres),
    .inl_item_valid_i  (inl_item_valid),
    .inl_item_ready_o  (inl_item_ready),
    .inl_item_i        (inl_item),
    .inl_aes_op_i      (inl_aes_op),
    .inl_item_j0_i     (inl_item_j0),
    .inl_icv_i         (inl_icv),
    .inl_hpow_valid_i  (inl_hpow_valid),
    .inl_hpow_ready_o  (inl_hpow_ready),
    .inl_hpow_i        (inl_hpow),
    .inl_oblk_valid_o  (inl_oblk_valid),
    .inl_oblk_ready_i  (inl_oblk_ready),
    .inl_oblk_o        (inl_oblk),
    .inl_res_valid_o   (inl_res_valid),
    .inl_res_ready_i   (inl_res_ready),
    .inl_res_o         (inl_res),
    .inl_busy_i        (inl_busy),
    .inl_gap_req_o     (inl_gap_req),
    .la_share_i        (la_share),
    .idle_o            (idle)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // -----------------------------------------------------------------------------------------------
  // Test state and knobs of the current section
  // -----------------------------------------------------------------------------------------------
  jice_core_tb_job todo     [2][$];  // jobs to send per stream
  jice_core_tb_job hpow_todo[2][$];  // jobs whose H powers are still to be pushed
  jice_core_tb_job wait_res [2][$];  // jobs sent, result awaited, in order
  jice_oblk_t      exp_oblk [2][$];  // expected output blocks per stream
  longint          text_taken[2][$];  // cycle each TEXT item was taken (output-block latency)
  bit [127:0]      exp_hkey_aes[$];
  bit [127:0]      exp_hkey_mul[$];
  bit [127:0]      exp_iv_hash[$];

  int unsigned item_gap_pct[2];  // chance of a gap before an item
  int unsigned job_gap_max[2];   // largest gap before a job (cycles)
  int unsigned ready_pct[4];     // oblk, jres, inl_oblk, inl_res: chance of ready per cycle
  bit          stall[4];         // ready held low
  int unsigned hpow_delay_max;   // random delay of each H-power push
  bit          lend_on;
  bit          lend_dense = 1'b0;  // raw products and IV hashes requested back to back
  bit          hkey_aes_off;       // lent AES slots paused (the other lent traffic runs)
  bit          use_busy;         // raise inl_busy ahead of a frame after a gap
  bit          measure;          // record inline latencies and require zero waits

  int unsigned errors = 0;
  longint      last_progress = 0;
  bit          verbose = 1'b0;
  int unsigned n_items[2];
  int unsigned n_res[2];
  int unsigned n_lend_res = 0;
  // measurements
  int unsigned n_inl_meas = 0;
  int unsigned n_inl_wait = 0;       // inline items that waited a cycle or more
  // J0 slots that waited exactly one cycle with the look-aside share set (counted apart)
  int unsigned n_inl_share_held = 0;
  int unsigned n_collide = 0;        // cycles with an item of each stream valid
  int unsigned n_inl_j0 = 0;         // inline J0 slots taken (frames started)
  // AES input cycles (the AES can take an input: every cycle at an unrolled AES), counted in
  // total and, per look-aside item, from its offer to the cycle before its take
  longint      n_aes_in = 0;
  int unsigned la_in_wait = 0;
  int unsigned la_in_wait_max = 0;
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.aes_in_ready) begin
      n_aes_in++;
      if (item_valid && !item_ready) la_in_wait++;
    end
    if (item_valid && item_ready) begin
      if (la_in_wait > la_in_wait_max) la_in_wait_max = la_in_wait;
      la_in_wait = 0;
    end
  end
  longint      inl_last_take = 0;    // cycle of the last inline item taken
  int unsigned n_meas_cycles = 0;
  longint      inl_wait_max = 0;
  longint      oblk_lat_min[2];
  longint      oblk_lat_max[2];
  longint      res_lat_min[2];
  longint      res_lat_max[2];
  int unsigned n_res_lat[2];
  int unsigned n_oblk_lat[2];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // Job tags as the formatter holds them: a tag's next H-power set goes only after the result of
  // its previous job (the core's H-power table is indexed by job tag)
  bit          tag_busy[SpecMaxJobs];

  // Key purge pulses: random while purge_on (no result may change), or one forced pulse
  bit          purge_on;
  bit          purge_force;
  int unsigned n_purge = 0;
  always @(posedge clk_i) begin
    key_purge <= purge_force || (purge_on && ($urandom_range(99, 0) < 2));
    if (key_purge) n_purge++;
  end

  // Refusals of the look-aside H-power write port. The specification allows them only while the
  // tables are zeroed after reset and while a key purge zeroes the taken entries (at most
  // MaxJobs cycles after the pulse); a refusal outside those windows is a conflict with the
  // zeroing of taken entries, which is done lazily in cycles without a write.
  int unsigned n_hpow_offered = 0;  // cycles with a set offered
  int unsigned n_hpow_refused = 0;  // ... refused outside the two windows
  longint      refuse_ok_until = 0;
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      refuse_ok_until <= cycle + SpecMaxJobs + 16;
    end else begin
      if (key_purge && (cycle + SpecMaxJobs + 2 > refuse_ok_until)) begin
        refuse_ok_until <= cycle + SpecMaxJobs + 2;
      end
      if (hpow_valid) begin
        n_hpow_offered++;
        if (!hpow_ready && (cycle > refuse_ok_until)) n_hpow_refused++;
      end
    end
  end

  // No stale H: once no set is waiting and the zeroing has had MaxJobs cycles, every entry of the
  // look-aside table is zero without a purge (flop mapping: the macro models keep their words)
  task automatic check_tables_zeroed();
`ifndef JICE_ASAP7_MACROS
    foreach (u_dut.u_hpow.u_la_table.g_flops.mem[i]) begin
      if (u_dut.u_hpow.u_la_table.g_flops.mem[i] != '0) begin
        fail($sformatf("idle: look-aside H-power entry %0d holds a taken set", i));
      end
    end
`endif
  endtask

  // -----------------------------------------------------------------------------------------------
  // Drivers
  // -----------------------------------------------------------------------------------------------
  task automatic drive_item(int unsigned s, jice_item_t it, jice_aes_op_t op, bit j0,
                            bit [127:0] icv);
    if (s == La) begin
      item_valid <= 1'b1;
      item       <= it;
      aes_op     <= op;
    end else begin
      inl_item_valid <= 1'b1;
      inl_item       <= it;
      inl_aes_op     <= op;
      inl_item_j0    <= j0;
      inl_icv        <= icv;
    end
  endtask

  task automatic drop_item(int unsigned s);
    if (s == La) item_valid <= 1'b0;
    else inl_item_valid <= 1'b0;
  endtask

  function automatic bit item_ready_of(int unsigned s);
    return (s == La) ? item_ready : inl_item_ready;
  endfunction

  // Items of one stream, job after job; the first hash item waits for the job's H powers
  task automatic item_driver(int unsigned s);
    forever begin
      jice_core_tb_job j;
      if (todo[s].size() == 0) begin
        drop_item(s);
        if (s == Inl) inl_busy <= 1'b0;
        while (todo[s].size() == 0) @(posedge clk_i);
      end
      j = todo[s].pop_front();
      if (job_gap_max[s] > 0 && $urandom_range(1, 0) != 0) begin
        drop_item(s);
        if (s == Inl) inl_busy <= 1'b0;
        repeat ($urandom_range(job_gap_max[s], 1)) @(posedge clk_i);
      end
      // The inline port reports a frame a few cycles before its first item
      if (s == Inl && use_busy && !inl_busy) begin
        inl_busy <= 1'b1;
        repeat (3) @(posedge clk_i);
      end
      // A CMAC job waits for its job tag with nothing offered (the last item of the job before
      // must not be offered again)
      if (j.is_cmac && !j.tag_claimed) begin
        drop_item(s);
        while (!j.tag_claimed) @(posedge clk_i);
      end
      wait_res[s].push_back(j);
      foreach (j.exp_oblk[i]) exp_oblk[s].push_back(j.exp_oblk[i]);
      foreach (j.items[i]) begin
        longint offered;
        bit     gap;
        gap = (item_gap_pct[s] > 0) && ($urandom_range(99, 0) < item_gap_pct[s]);
        if (gap || (j.has_hash && i == j.first_hash && !j.hpow_done)) begin
          drop_item(s);
          if (gap) repeat ($urandom_range(3, 1)) @(posedge clk_i);
          while (j.has_hash && i == j.first_hash && !j.hpow_done) @(posedge clk_i);
        end
        if (s == Inl && j.j0s[i] && (j.items[i].dir == 1'b0) && inl_gap_req) begin
          // the inline port's gap before a protected frame
          drop_item(s);
          @(posedge clk_i);
        end
        drive_item(s, j.items[i], j.ops[i], j.j0s[i], j.icvs[i]);
        @(posedge clk_i);
        offered = cycle;
        while (!item_ready_of(s)) @(posedge clk_i);
        n_items[s]++;
        if (s == Inl) begin
          inl_last_take = cycle;
          if (j.j0s[i]) n_inl_j0++;
        end
        if (i == j.len_idx) j.len_taken = cycle;
        if (j.items[i].kind == ITEM_TEXT) text_taken[s].push_back(cycle);
        if (s == Inl && measure) begin
          n_inl_meas++;
          if ((la_share != '0) && j.j0s[i] && (cycle == offered + 1)) n_inl_share_held++;
          else if (cycle != offered) n_inl_wait++;
          if (cycle - offered > inl_wait_max) inl_wait_max = cycle - offered;
        end
      end
    end
  endtask

  // H powers of one stream in job order, ahead of the items (at most the FIFO depth ahead)
  task automatic hpow_driver(int unsigned s);
    forever begin
      jice_core_tb_job j;
      if (s == La) hpow_valid <= 1'b0;
      else inl_hpow_valid <= 1'b0;
      while (hpow_todo[s].size() == 0) @(posedge clk_i);
      j = hpow_todo[s].pop_front();
      if (hpow_delay_max > 0) repeat ($urandom_range(hpow_delay_max, 0)) @(posedge clk_i);
      if (s == La && j.is_cmac) begin
        // A CMAC job pushes no H powers; its tag is claimed in job order with the others
        while (tag_busy[j.items[0].job]) @(posedge clk_i);
        tag_busy[j.items[0].job] = 1'b1;
        j.tag_claimed = 1'b1;
        continue;
      end
      if (s == La) begin
        while (tag_busy[j.items[0].job]) @(posedge clk_i);
        tag_busy[j.items[0].job] = 1'b1;
        hpow_valid <= 1'b1;
        hpow_job   <= j.items[0].job;
        hpow       <= j.hpow;
      end else begin
        inl_hpow_valid <= 1'b1;
        inl_hpow       <= j.hpow;
      end
      @(posedge clk_i);
      while (!((s == La) ? hpow_ready : inl_hpow_ready)) @(posedge clk_i);
      j.hpow_done = 1'b1;
    end
  endtask

  // Output readiness: random per cycle, or held low
  task automatic ready_driver();
    forever begin
      oblk_ready     <= !stall[0] && ($urandom_range(99, 0) < ready_pct[0]);
      jres_ready     <= !stall[1] && ($urandom_range(99, 0) < ready_pct[1]);
      inl_oblk_ready <= !stall[2] && ($urandom_range(99, 0) < ready_pct[2]);
      inl_res_ready  <= !stall[3] && ($urandom_range(99, 0) < ready_pct[3]);
      @(posedge clk_i);
    end
  endtask

  // Lent AES slots: E(key, blk) of a random key of a built size
  task automatic hkey_aes_driver();
    forever begin
      jice_aeslend_t l;
      jice_ref_gcm   g;
      hkey_aes_valid <= 1'b0;
      repeat ($urandom_range(40, 1)) @(posedge clk_i);
      while (!lend_on || hkey_aes_off) @(posedge clk_i);
      l.blk      = {$urandom(), $urandom(), $urandom(), $urandom()};
      l.key      = jice_core_tb_job::rand_key();
      l.key_size = jice_core_tb_job::rand_key_size();
      g          = jice_ref_gcm::get(l.key, jice_ref_spec::key_size_e'(l.key_size));
      hkey_aes_valid <= 1'b1;
      hkey_aes       <= l;
      @(posedge clk_i);
      while (!hkey_aes_ready) @(posedge clk_i);
      exp_hkey_aes.push_back(g.aes.encrypt(l.blk));
    end
  endtask

  // Lent raw products x * h
  task automatic hkey_mul_driver();
    forever begin
      jice_ghlend_t l;
      hkey_mul_valid <= 1'b0;
      repeat (lend_dense ? 1 : $urandom_range(30, 1)) @(posedge clk_i);
      while (!lend_on) @(posedge clk_i);
      l       = '0;
      l.x     = {$urandom(), $urandom(), $urandom(), $urandom()};
      l.h     = {$urandom(), $urandom(), $urandom(), $urandom()};
      l.raw   = 1'b1;
      hkey_mul_valid <= 1'b1;
      hkey_mul       <= l;
      @(posedge clk_i);
      while (!hkey_mul_ready) @(posedge clk_i);
      exp_hkey_mul.push_back(jice_ref_gf128::mul(l.x, l.h));
    end
  endtask

  // IV hashes, one at a time: the IV (not 96 bits) zero padded and the length block, block i of
  // n with H^min(q, n - i) in the slot; the result is awaited before the next
  task automatic iv_hash_driver();
    forever begin
      jice_ref_bytes_t  iv;
      jice_ref_blocks_t blks;
      jice_ref_hpow     hp;
      jice_ref_ghash    gh;
      bit [127:0]       h;
      iv_hash_valid <= 1'b0;
      repeat (lend_dense ? 1 : $urandom_range(60, 1)) @(posedge clk_i);
      while (!lend_on) @(posedge clk_i);
      iv = jice_core_tb_job::rand_bytes($urandom_range(1, 0) ? $urandom_range(11, 1) :
                                        $urandom_range(64, 13));
      blks = jice_ref_util::to_blocks(iv);
      blks.push_back({64'h0, 64'(iv.size()) * 64'd8});
      h  = {$urandom(), $urandom(), $urandom(), $urandom()};
      hp = new(h, Lanes);
      gh = new(h);
      exp_iv_hash.push_back(gh.hash_blocks(blks));
      foreach (blks[i]) begin
        jice_ghlend_t l;
        l.x     = blks[i];
        l.h     = hp.pw[hp.pow_of(i, blks.size())-1];
        l.raw   = 1'b0;
        l.first = (i == 0);
        l.last  = (i == blks.size() - 1);
        iv_hash_valid <= 1'b1;
        iv_hash       <= l;
        @(posedge clk_i);
        while (!iv_hash_ready) @(posedge clk_i);
      end
      iv_hash_valid <= 1'b0;
      while (exp_iv_hash.size() != 0) @(posedge clk_i);
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Monitors
  // -----------------------------------------------------------------------------------------------
  bit     inl_oblk_seen = 1'b0;  // the current inline output block was valid before
  longint inl_oblk_first;
  bit     res_seen[2];
  bit     oblk_seen[2];

  function automatic void check_oblk(int unsigned s, jice_oblk_t got);
    jice_oblk_t e;
    if (exp_oblk[s].size() == 0) begin
      fail($sformatf("stream %0d: output block without a TEXT item", s));
      return;
    end
    e = exp_oblk[s].pop_front();
    if (got !== e) begin
      fail($sformatf(
           "stream %0d output block: got %h/%0d/%0d expected %h/%0d/%0d",
           s,
           got.data,
           got.nbytes,
           got.last,
           e.data,
           e.nbytes,
           e.last
           ));
    end
  endfunction

  function automatic void check_res(int unsigned s, jice_jres_t got);
    jice_core_tb_job j;
    if (wait_res[s].size() == 0) begin
      fail($sformatf("stream %0d: result without a job", s));
      return;
    end
    j = wait_res[s].pop_front();
    if (s == La && (j.has_hash || j.is_cmac)) tag_busy[j.items[0].job] = 1'b0;
    if (got !== j.exp_res) begin
      fail($sformatf(
           "stream %0d result of %s: got job %0d %s/%s tag %h len %0d",
           s,
           j.desc,
           got.job,
           got.status.name(),
           got.detail.name(),
           got.tag,
           got.tag_len
           ));
      fail($sformatf(
           "  expected job %0d %s/%s tag %h len %0d",
           j.exp_res.job,
           j.exp_res.status.name(),
           j.exp_res.detail.name(),
           j.exp_res.tag,
           j.exp_res.tag_len
           ));
    end
    if (measure && j.has_hash && j.len_taken >= 0 && j.n_hash >= Lanes) begin
      longint lat;
      lat = j.res_valid - j.len_taken;
      if (lat < res_lat_min[s]) res_lat_min[s] = lat;
      if (lat > res_lat_max[s]) res_lat_max[s] = lat;
      n_res_lat[s]++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (verbose && rst_ni) begin
      $display("@%0d la %0d/%0d inl %0d/%0d hk %0d/%0d idle %0d", cycle, item_valid, item_ready,
               inl_item_valid, inl_item_ready, hkey_aes_valid, hkey_aes_ready, idle);
      $display("    oblk %0d/%0d jres %0d/%0d inl oblk %0d/%0d inl res %0d/%0d", oblk_valid,
               oblk_ready, jres_valid, jres_ready, inl_oblk_valid, inl_oblk_ready, inl_res_valid,
               inl_res_ready);
    end
    if (rst_ni && measure) begin
      n_meas_cycles++;
      if (item_valid && inl_item_valid) n_collide++;
    end
    if (rst_ni) begin
      // first valid cycle of each output block and result, for the latencies
      for (int unsigned s = 0; s < 2; s++) begin
        logic v;
        logic r;
        v = (s == La) ? oblk_valid : inl_oblk_valid;
        r = (s == La) ? oblk_ready : inl_oblk_ready;
        if (v && !oblk_seen[s]) begin
          oblk_seen[s] = 1'b1;
          if (text_taken[s].size() != 0) begin
            longint lat;
            lat = cycle - text_taken[s].pop_front();
            if (measure) begin
              if (lat < oblk_lat_min[s]) oblk_lat_min[s] = lat;
              if (lat > oblk_lat_max[s]) oblk_lat_max[s] = lat;
              n_oblk_lat[s]++;
            end
          end
        end
        if (v && r) oblk_seen[s] = 1'b0;
        v = (s == La) ? jres_valid : inl_res_valid;
        r = (s == La) ? jres_ready : inl_res_ready;
        if (v && !res_seen[s] && wait_res[s].size() != 0) begin
          res_seen[s] = 1'b1;
          wait_res[s][0].res_valid = cycle;
        end
        if (v && r) res_seen[s] = 1'b0;
      end
      if (oblk_valid && oblk_ready) begin
        last_progress = cycle;
        check_oblk(La, oblk);
      end
      if (inl_oblk_valid && inl_oblk_ready) begin
        last_progress = cycle;
        check_oblk(Inl, inl_oblk);
      end
      if (jres_valid && jres_ready) begin
        last_progress = cycle;
        n_res[La]++;
        check_res(La, jres);
      end
      if (inl_res_valid && inl_res_ready) begin
        last_progress = cycle;
        n_res[Inl]++;
        check_res(Inl, inl_res);
      end
      if (hkey_aes_res_valid) begin
        n_lend_res++;
        if (exp_hkey_aes.size() == 0) fail("hkey_aes result without a slot");
        else if (hkey_aes_res !== exp_hkey_aes.pop_front()) fail("hkey_aes result differs");
      end
      if (hkey_mul_res_valid) begin
        n_lend_res++;
        if (exp_hkey_mul.size() == 0) fail("hkey_mul result without a slot");
        else if (hkey_mul_res !== exp_hkey_mul.pop_front()) fail("hkey_mul result differs");
      end
      if (iv_hash_res_valid) begin
        n_lend_res++;
        if (exp_iv_hash.size() == 0) fail("iv_hash result without an IV hash");
        else if (iv_hash_res !== exp_iv_hash.pop_front()) fail("iv_hash result differs");
      end
    end
  end

  // Lent slots towards GHASH (crypto core document, "Credits and FIFO depths"): a slot is offered
  // only while the look-aside pending FIFO holds fewer than LendBurst + 1 blocks (LendBurst = 5);
  // an offer that GHASH keeps waiting stays offered. Probed on the lend port and the FIFO count.
  localparam int unsigned SpecLendBurst = 5;
  bit          lend_wait_q = 1'b0;  // an offer was kept waiting at the last edge
  int unsigned n_lend_offers = 0;   // new offers checked
  int unsigned n_lend_near = 0;     // ... with the FIFO one block below the limit or above

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      lend_wait_q <= 1'b0;
    end else begin
      if (u_dut.u_lend.gh_valid_o && !lend_wait_q) begin
        n_lend_offers++;
        if (32'(u_dut.pend_count) >= SpecLendBurst) n_lend_near++;
        if (32'(u_dut.pend_count) >= SpecLendBurst + 1) begin
          fail($sformatf(
               "lent slot offered with %0d blocks in the pending FIFO (limit %0d)",
               u_dut.pend_count,
               SpecLendBurst + 1
               ));
        end
      end
      lend_wait_q <= u_dut.u_lend.gh_valid_o && !u_dut.u_lend.gh_ready_i;
    end
  end

  // Holding registers of H material named in the crypto core document, section "Key material":
  // zero after a purge with nothing in flight
  task automatic check_purged();
    if (u_dut.u_lend.u_entries.a_data_q != '0 || u_dut.u_lend.u_entries.b_data_q != '0) begin
      fail("purge: lent-slot register kept");
    end
    if (u_dut.u_hpow.la_rd_data != '0) fail("purge: look-aside H-power read register kept");
    if (u_dut.u_hpow.inl_rd_data != '0) fail("purge: inline H-power read register kept");
`ifndef JICE_ASAP7_MACROS
    // The flop mapping of the tables (the macro mapping keeps its words inside the macro models):
    // every entry, as the tables are zeroed after reset and each entry once its hash started
    foreach (u_dut.u_hpow.u_la_table.g_flops.mem[i]) begin
      if (u_dut.u_hpow.u_la_table.g_flops.mem[i] != '0) begin
        fail($sformatf("purge: look-aside H-power entry %0d kept", i));
      end
    end
    foreach (u_dut.u_hpow.u_inl_table.g_flops.mem[i]) begin
      if (u_dut.u_hpow.u_inl_table.g_flops.mem[i] != '0) begin
        fail($sformatf("purge: inline H-power entry %0d kept", i));
      end
    end
`endif
    // Tag-unit entries (E(K,J0), then the tag block) of both streams
    foreach (u_dut.u_la_out.u_tag.blk_q[i]) begin
      if (u_dut.u_la_out.u_tag.blk_q[i] != '0)
        fail($sformatf("purge: look-aside tag entry %0d", i));
    end
    foreach (u_dut.u_inl_out.u_tag.blk_q[i]) begin
      if (u_dut.u_inl_out.u_tag.blk_q[i] != '0) fail($sformatf("purge: inline tag entry %0d", i));
    end
    if (u_dut.u_ghash.g_stream[0].u_lookahead.hpow_q != '0) fail("purge: GHASH powers kept");
    if (u_dut.u_ghash.g_stream[1].u_lookahead.hpow_q != '0) fail("purge: GHASH powers kept");
    if (u_dut.u_ghash.res_q != '0) fail("purge: GHASH lent result kept");
    if (u_dut.u_ghash.u_mul.p_q != '0) fail("purge: GHASH product register kept");
  endtask

  // -----------------------------------------------------------------------------------------------
  // Sections
  // -----------------------------------------------------------------------------------------------
  function automatic bit jobs_done();
    for (int unsigned s = 0; s < 2; s++) begin
      if (todo[s].size() != 0 || wait_res[s].size() != 0 || exp_oblk[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit lend_done();
    return (exp_hkey_aes.size() == 0) && (exp_hkey_mul.size() == 0) && (exp_iv_hash.size() == 0);
  endfunction

  // Wait for every job of the section, then stop the lent traffic until its results are back
  task automatic drain(string name);
    bit lends;
    last_progress = cycle;
    while (!jobs_done()) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) begin
        $display("ERROR: section %s: %0d cycles without progress; todo %0d/%0d, results %0d/%0d",
                 name, StallLimit, todo[La].size(), todo[Inl].size(), wait_res[La].size(),
                 wait_res[Inl].size());
        $display("TEST FAILED");
        $finish;
      end
    end
    lends   = lend_on;
    lend_on = 1'b0;
    repeat (100) @(posedge clk_i);
    if (!lend_done()) begin
      fail($sformatf(
           "section %s: lent results missing: %0d AES, %0d products, %0d IV hashes",
           name,
           exp_hkey_aes.size(),
           exp_hkey_mul.size(),
           exp_iv_hash.size()
           ));
      exp_hkey_aes.delete();
      exp_hkey_mul.delete();
      exp_iv_hash.delete();
    end
    lend_on = lends;
  endtask

  int unsigned job_tag = 0;

  function automatic void add_jobs(int unsigned n, int unsigned max_len, int unsigned pct_err);
    for (int unsigned i = 0; i < n; i++) begin
      jice_core_tb_job j;
      j = jice_core_tb_job::lookaside(job_tag % SpecMaxJobs, max_len, pct_err);
      job_tag++;
      todo[La].push_back(j);
      if (j.has_hash || j.is_cmac) hpow_todo[La].push_back(j);
    end
  endfunction

  function automatic void add_frames(int unsigned n, int unsigned min_len, int unsigned max_len);
    for (int unsigned i = 0; i < n; i++) begin
      jice_core_tb_job j;
      j = jice_core_tb_job::frame(min_len, max_len);
      todo[Inl].push_back(j);
      hpow_todo[Inl].push_back(j);
    end
  endfunction

  function automatic void knobs(int unsigned gap_la, int unsigned gap_inl, int unsigned jgap_la,
                                int unsigned jgap_inl, int unsigned rdy, int unsigned hdelay,
                                bit lends);
    item_gap_pct[La]  = gap_la;
    item_gap_pct[Inl] = gap_inl;
    job_gap_max[La]   = jgap_la;
    job_gap_max[Inl]  = jgap_inl;
    foreach (ready_pct[i]) ready_pct[i] = rdy;
    foreach (stall[i]) stall[i] = 1'b0;
    hpow_delay_max = hdelay;
    lend_on        = lends;
  endfunction

  task automatic report(string name, longint t0);
    $display("section %-34s done at %0d (%0d cycles), items %0d/%0d, results %0d/%0d", name, cycle,
             cycle - t0, n_items[La], n_items[Inl], n_res[La], n_res[Inl]);
  endtask

  function automatic void clear_meas();
    n_inl_meas   = 0;
    n_inl_wait   = 0;
    n_inl_share_held = 0;
    inl_wait_max = 0;
    n_collide    = 0;
    n_meas_cycles = 0;
    for (int unsigned s = 0; s < 2; s++) begin
      oblk_lat_min[s] = 1 << 30;
      oblk_lat_max[s] = 0;
      res_lat_min[s]  = 1 << 30;
      res_lat_max[s]  = 0;
      n_res_lat[s]    = 0;
      n_oblk_lat[s]   = 0;
    end
  endfunction

  // Inline frames while look-aside jobs saturate the core: the latencies of the inline stream
  task automatic saturation(string name, int unsigned n_frames, int unsigned min_len,
                            int unsigned max_len);
    longint t0;
    t0 = cycle;
    clear_meas();
    knobs(0, 0, 0, 40, 100, 0, 1'b0);
    measure = 1'b1;
    add_jobs(n_frames * 4, 256, 0);
    fork
      begin
        // frames start once the look-aside stream runs
        repeat (AesLatency) @(posedge clk_i);
        add_frames(n_frames, min_len, max_len);
      end
    join
    drain(name);
    measure = 1'b0;
    report(name, t0);
    $display("INFO %s: %0d inline items, %0d waited (longest %0d cycles)", name, n_inl_meas,
             n_inl_wait, inl_wait_max);
    $display("INFO %s: %0d J0 slots held one cycle for the look-aside share (N = %0d)", name,
             n_inl_share_held, la_share);
    // with the share set the look-aside stream saturates too: some J0 slot must have given
    // its cycle, and no other inline slot may wait
    if ((la_share != '0) && (n_inl_share_held == 0)) begin
      fail($sformatf("%s: no J0 slot was held for the look-aside share", name));
    end
    $display("INFO %s: both streams valid in %0d of %0d cycles", name, n_collide, n_meas_cycles);
    $display("INFO %s: inline item -> output block %0d..%0d cycles (%0d blocks)", name,
             oblk_lat_min[Inl], oblk_lat_max[Inl], n_oblk_lat[Inl]);
    $display("INFO %s: inline LEN taken at t -> frame result valid at t + %0d..%0d (%0d frames)",
             name, res_lat_min[Inl], res_lat_max[Inl], n_res_lat[Inl]);
    $display("INFO %s: look-aside LEN taken at t -> job result valid at t + %0d..%0d", name,
             res_lat_min[La], res_lat_max[La]);
    if (SpecAesUnrolled) begin
      if (n_inl_wait != 0) fail($sformatf("%s: %0d inline items waited", name, n_inl_wait));
      if (oblk_lat_max[Inl] != OblkLatency || oblk_lat_min[Inl] != OblkLatency) begin
        fail($sformatf(
             "%s: inline output-block latency %0d..%0d, expected %0d",
             name,
             oblk_lat_min[Inl],
             oblk_lat_max[Inl],
             OblkLatency
             ));
      end
      if (res_lat_max[Inl] != InlResLatency || res_lat_min[Inl] != InlResLatency) begin
        fail($sformatf(
             "%s: inline result latency %0d..%0d, expected %0d",
             name,
             res_lat_min[Inl],
             res_lat_max[Inl],
             InlResLatency
             ));
      end
    end
  endtask


  // Look-aside jobs under a back-to-back inline stream (crypto core document, "Look-aside
  // minimum share"): protected 64-byte frames (AAD 28, 36 data bytes, AES-256) offered without a
  // gap; once five frames have started, four look-aside encryptions of 64 bytes with 16-byte AAD
  // and a 96-bit IV. With INL_LA_SHARE.N > 0 each look-aside item waits at most N + F AES input
  // cycles (cycles in which the AES can take an input) and the last job's result is valid within
  // (I + G + 2q + A) (N + F + 1) + LA + q + L + 1 AES input cycles of the posting: I and G the
  // AES items and GHASH blocks of the four jobs, F the frame's slots, A = 0 at an unrolled AES
  // and 4 at the iterative one.
  task automatic share_bound(string name, int unsigned n_frames);
    jice_core_tb_job jobs[ShareJobs];
    jice_core_tb_job fr;
    longint          t0;
    longint          t_post;
    longint          t_stream_end;
    longint          done_max;
    longint          bound;
    longint          a_post;
    longint          a_done;
    bit              res_seen_q;
    int unsigned     j0_start;
    int unsigned     n_la_items;
    int unsigned     n_la_blocks;
    int unsigned     frame_slots;
    int unsigned     period;
    int unsigned     extra;
    string           figs;
    t0 = cycle;
    clear_meas();
    knobs(0, 0, 0, 0, 100, 0, 1'b0);
    j0_start   = n_inl_j0;
    a_done     = -1;
    res_seen_q = 1'b0;
    for (int unsigned i = 0; i < n_frames; i++) begin
      fr = jice_core_tb_job::frame_protect(28, 36);
      todo[Inl].push_back(fr);
      hpow_todo[Inl].push_back(fr);
    end
    frame_slots = fr.items.size();
    while (n_inl_j0 < j0_start + 5) @(posedge clk_i);
    n_la_items  = 0;
    n_la_blocks = 0;
    for (int unsigned i = 0; i < ShareJobs; i++) begin
      jobs[i] = jice_core_tb_job::la_encrypt(job_tag % SpecMaxJobs, 16, 64);
      job_tag++;
      n_la_items += jobs[i].items.size();
      n_la_blocks += jobs[i].n_hash;
      todo[La].push_back(jobs[i]);
      hpow_todo[La].push_back(jobs[i]);
    end
    t_post = cycle;
    a_post = n_aes_in;
    la_in_wait_max = 0;
    fork
      begin
        int unsigned seen;
        seen = 0;
        while (seen < ShareJobs) begin
          @(posedge clk_i);
          if (jres_valid && !res_seen_q) begin
            seen++;
            if (seen == ShareJobs) a_done = n_aes_in - a_post;
          end
          res_seen_q = jres_valid && !jres_ready;
        end
      end
    join_none
    drain(name);
    t_stream_end = inl_last_take;
    done_max = 0;
    figs = "";
    foreach (jobs[i]) begin
      figs = {figs, $sformatf(" %0d", jobs[i].res_valid - t_post)};
      if (jobs[i].res_valid - t_post > done_max) done_max = jobs[i].res_valid - t_post;
    end
    period = la_share + frame_slots + 1;
    extra  = SpecAesUnrolled ? 0 : 4;
    bound  = longint'(n_la_items + n_la_blocks + 2 * Lanes + extra) * period + AesLatency + Lanes +
             MulStages + 1;
    report(name, t0);
    $display("INFO %s: N = %0d, %0d frames of %0d slots, %0d cycles from the first frame to the",
             name, la_share, n_frames, frame_slots, t_stream_end - t0);
    $display("INFO %s: last inline item (%0.3f cycles per frame); jobs posted at +%0d", name,
             real'(t_stream_end - t0) / real'(n_frames), t_post - t0);
    $display("INFO %s: job results valid at +%s cycles after posting (stream ends at +%0d)", name,
             figs, t_stream_end - t_post);
    $display("INFO %s: last result after %0d AES input cycles; a look-aside item waited at most",
             name, a_done);
    $display("INFO %s: %0d AES input cycles", name, la_in_wait_max);
    if (la_share != '0) begin
      $display("INFO %s: bound %0d AES input cycles (I %0d, G %0d, P %0d), item wait bound %0d",
               name, bound, n_la_items, n_la_blocks, period, la_share + frame_slots);
      if ((a_done < 0) || (a_done > bound)) begin
        fail($sformatf(
             "%s: the look-aside jobs took %0d AES input cycles, bound %0d", name, a_done, bound));
      end
      if (la_in_wait_max > la_share + frame_slots) begin
        fail($sformatf(
             "%s: a look-aside item waited %0d AES input cycles, bound %0d",
             name,
             la_in_wait_max,
             la_share + frame_slots
             ));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned njobs;
    int unsigned share_frames;
    longint t0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", njobs)) njobs = 400;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    $display("jice_gcm_core: config %s, AES latency %0d, q %0d, L %0d, seed %0d", ConfigName,
             AesLatency, Lanes, MulStages, seed);
    item_valid     = 1'b0;
    item           = '0;
    aes_op         = '0;
    hpow_valid     = 1'b0;
    hpow           = '0;
    iv_hash_valid      = 1'b0;
    iv_hash            = '0;
    hkey_aes_valid   = 1'b0;
    hkey_aes         = '0;
    hkey_mul_valid   = 1'b0;
    hkey_mul         = '0;
    oblk_ready     = 1'b0;
    jres_ready     = 1'b0;
    inl_item_valid = 1'b0;
    inl_item       = '0;
    inl_aes_op     = '0;
    inl_item_j0    = 1'b0;
    inl_icv        = '0;
    inl_hpow_valid = 1'b0;
    inl_hpow       = '0;
    inl_oblk_ready = 1'b0;
    inl_res_ready  = 1'b0;
    inl_busy       = 1'b0;
    hpow_job       = '0;
    hkey_aes_off     = 1'b0;
    purge_on       = 1'b0;
    purge_force    = 1'b0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    measure        = 1'b0;
    use_busy       = 1'b0;
    knobs(0, 0, 0, 0, 100, 0, 1'b0);
    for (int unsigned s = 0; s < 2; s++) begin
      n_items[s]   = 0;
      n_res[s]     = 0;
      res_seen[s]  = 1'b0;
      oblk_seen[s] = 1'b0;
    end
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);
    fork
      item_driver(La);
      item_driver(Inl);
      hpow_driver(La);
      hpow_driver(Inl);
      ready_driver();
      hkey_aes_driver();
      hkey_mul_driver();
      iv_hash_driver();
    join_none

    // Each stream alone, then both, no backpressure
    t0 = cycle;
    clear_meas();
    measure = 1'b1;
    add_jobs(40, 100, 10);
    drain("look-aside alone");
    measure = 1'b0;
    report("look-aside alone", t0);
    $display("INFO look-aside alone: LEN taken at t -> job result valid at t + %0d..%0d (%0d jobs)",
             res_lat_min[La], res_lat_max[La], n_res_lat[La]);
    if (SpecAesUnrolled && (res_lat_min[La] != LaResLatency || res_lat_max[La] != LaResLatency))
    begin
      fail($sformatf(
           "look-aside result latency %0d..%0d, expected %0d",
           res_lat_min[La],
           res_lat_max[La],
           LaResLatency
           ));
    end
    t0 = cycle;
    add_frames(40, 20, 200);
    drain("inline alone");
    report("inline alone", t0);
    t0 = cycle;
    add_jobs(40, 100, 10);
    add_frames(40, 20, 200);
    drain("both streams");
    report("both streams", t0);

    // Inline frames of 64 bytes and longer while look-aside jobs saturate the core
    saturation("saturated, 64-byte frames", 40, 64, 64);
    saturation("saturated, frames of 64..600 bytes", 30, 64, 600);

    // Look-aside jobs under a back-to-back inline stream
    if (!$value$plusargs("share_frames=%d", share_frames))
      share_frames = SpecAesUnrolled ? 400 : 60;
    share_bound("look-aside under an inline stream", share_frames);

    // Idle periods that close the clock gate; the inline port reports each frame ahead
    t0 = cycle;
    clear_meas();
    knobs(0, 0, 30, 30, 100, 0, 1'b0);
    use_busy = 1'b1;
    measure  = 1'b1;
    add_jobs(20, 64, 0);
    add_frames(20, 64, 200);
    drain("idle gaps");
    measure  = 1'b0;
    use_busy = 1'b0;
    report("idle gaps, inline busy ahead", t0);
    if (SpecAesUnrolled && n_inl_wait != 0) begin
      fail($sformatf("idle gaps: %0d inline items waited", n_inl_wait));
    end

    // Lent GHASH slots alone, with gaps that close the clock gate: a raw product or IV-hash
    // block that arrives while the gate is closed must open it
    t0 = cycle;
    knobs(0, 0, 0, 0, 100, 0, 1'b1);
    hkey_aes_off = 1'b1;
    repeat (1500) @(posedge clk_i);
    lend_on = 1'b0;
    repeat (200) @(posedge clk_i);
    if (!lend_done() || hkey_mul_valid || iv_hash_valid) begin
      fail("lent slots alone: a lent request waited behind the closed clock gate");
    end
    hkey_aes_off = 1'b0;
    report("lent slots alone", t0);

    // A stalled write DMA does not stop the inline stream, nor a stalled inline egress the
    // look-aside stream
    t0 = cycle;
    knobs(0, 0, 0, 0, 100, 0, 1'b0);
    stall[0] = 1'b1;
    stall[1] = 1'b1;
    add_jobs(60, 200, 0);
    add_frames(60, 64, 300);
    while (wait_res[Inl].size() != 0 || todo[Inl].size() != 0) begin
      @(posedge clk_i);
      if (cycle - t0 > StallLimit) begin
        fail("inline frames stopped behind the stalled look-aside outputs");
        break;
      end
    end
    stall[0] = 1'b0;
    stall[1] = 1'b0;
    drain("look-aside stalled");
    report("look-aside outputs stalled", t0);
    t0 = cycle;
    stall[2] = 1'b1;
    stall[3] = 1'b1;
    add_frames(60, 64, 300);
    add_jobs(60, 200, 0);
    while (wait_res[La].size() != 0 || todo[La].size() != 0) begin
      @(posedge clk_i);
      if (cycle - t0 > StallLimit) begin
        fail("look-aside jobs stopped behind the stalled inline outputs");
        break;
      end
    end
    stall[2] = 1'b0;
    stall[3] = 1'b0;
    drain("inline stalled");
    report("inline outputs stalled", t0);

    // Random: collisions, gaps, backpressure, lent slots, errors; from here on AES-CMAC jobs
    // (generate and verify, MAC lengths 1 to 16, forged MACs, read errors) mixed with the GCM jobs
    jice_core_tb_job::cmac_pct = 30;
    t0 = cycle;
    knobs(20, 20, 6, 20, 70, 4, 1'b1);
    add_jobs(njobs, 120, 15);
    add_frames(njobs / 2, 20, 300);
    drain("random");
    report("random", t0);
    t0 = cycle;
    knobs(3, 3, 2, 4, 40, 1, 1'b1);
    add_jobs(njobs / 2, 60, 15);
    add_frames(njobs / 2, 20, 120);
    drain("random, heavy backpressure");
    report("random, heavy backpressure", t0);
    t0 = cycle;
    knobs(0, 0, 0, 0, 95, 0, 1'b1);
    add_jobs(njobs / 2, 40, 10);
    add_frames(njobs / 4, 20, 80);
    drain("random, dense");
    lend_on = 1'b0;
    report("random, dense, lent slots", t0);

    // Lent slots requested back to back while both streams saturate the core: at an unrolled AES
    // the slots take the multiplier ahead of look-aside blocks until the pending FIFO holds
    // LendBurst + 1 blocks, where further slots must wait (checked on every offer)
    begin
      int unsigned near0;
      t0    = cycle;
      near0 = n_lend_near;
      knobs(0, 0, 0, 0, 100, 0, 1'b1);
      lend_dense = 1'b1;
      add_jobs(njobs / 4, 40, 10);
      add_frames(njobs / 8, 20, 80);
      drain("lent slots back to back");
      lend_dense = 1'b0;
      lend_on    = 1'b0;
      // The iterative AES leaves gaps of several cycles between look-aside blocks: the FIFO
      // stays below the limit there, which only the unrolled pipeline reaches
      if (SpecAesUnrolled && (n_lend_near == near0)) begin
        fail($sformatf("lent slots back to back: no offer with %0d pending blocks", SpecLendBurst));
      end
      report("lent slots back to back", t0);
    end

    // GMAC-only (16-byte AAD: J0, AAD, LEN) and empty jobs (J0, LEN) back to back, H powers
    // offered at once: one item per cycle, no bubble between jobs
    begin
      int unsigned n_short;
      int unsigned short_items;
      longint      r0;
      longint      r1;
      real         cyc_per_job;
      real         items_per_job;
      t0 = cycle;
      knobs(0, 0, 0, 0, 100, 0, 1'b0);
      n_short     = 300;
      short_items = 0;
      for (int unsigned i = 0; i < n_short; i++) begin
        jice_core_tb_job j;
        j =
          jice_core_tb_job::short_job(job_tag % SpecMaxJobs, ($urandom_range(1, 0) != 0) ? 16 : 0);
        job_tag++;
        short_items += j.items.size();
        todo[La].push_back(j);
        hpow_todo[La].push_back(j);
      end
      r0 = -1;
      r1 = -1;
      fork
        begin
          int unsigned seen;
          seen = 0;
          while (seen < n_short) begin
            @(posedge clk_i);
            if (jres_valid && jres_ready) begin
              seen++;
              if (seen == 11) r0 = cycle;
              if (seen == n_short - 10) r1 = cycle;
            end
          end
        end
      join_none
      drain("short jobs");
      report("GMAC-only and empty jobs", t0);
      cyc_per_job   = real'(r1 - r0) / real'(n_short - 21);
      items_per_job = real'(short_items) / real'(n_short);
      $display("INFO short jobs: %0.3f cycles per job for %0.3f items per job (%0d jobs)",
               cyc_per_job, items_per_job, n_short);
      // The iterative AES takes every item through its loop (four slots of Nr rounds each), so
      // there the AES sets the rate; the unrolled one takes an item per cycle
      if (r0 < 0 || r1 < 0 || (SpecAesUnrolled && (cyc_per_job > items_per_job * 1.05 + 0.05)))
      begin
        fail($sformatf(
             "short jobs: %0.3f cycles per job for %0.3f items per job", cyc_per_job, items_per_job
             ));
      end
    end

    // Key purge pulses under traffic: every result and lent result stays right
    t0 = cycle;
    knobs(3, 3, 2, 4, 80, 1, 1'b1);
    purge_on = 1'b1;
    add_jobs(njobs / 2, 60, 15);
    add_frames(njobs / 4, 20, 120);
    drain("key purges");
    purge_on = 1'b0;
    lend_on  = 1'b0;
    report("random with key purges", t0);
    if (n_purge == 0) fail("no key purge pulse");

    // Idle at the end: every credit home
    repeat (20) @(posedge clk_i);
    if (!idle) fail("idle_o low after every result");
    repeat (SpecMaxJobs) @(posedge clk_i);
    check_tables_zeroed();
    $display("INFO look-aside H-power write port: %0d of %0d offered cycles refused outside %s",
             n_hpow_refused, n_hpow_offered, "the zeroing after reset and after a key purge");
    if (n_hpow_refused != 0) begin
      fail($sformatf("%0d H-power writes refused by the zeroing of taken entries", n_hpow_refused));
    end
    // A purge with nothing in flight leaves no H power in the core's holding registers
    purge_force = 1'b1;
    @(posedge clk_i);
    purge_force = 1'b0;
    repeat (4) @(posedge clk_i);
    check_purged();
    if (n_lend_res == 0) fail("no lent result");
    if (n_lend_offers == 0) fail("no lent slot offer checked against the pending FIFO limit");

    // Reset under traffic, then a purge: the sets, E(K,J0) entries and lent operands of the lost
    // jobs are cleared as well. The senders are held off from the reset on (their queues are
    // left as they are: no result is checked after this point).
    t0 = cycle;
    knobs(0, 0, 0, 0, 50, 0, 1'b1);
    add_jobs(24, 60, 0);
    add_frames(6, 64, 200);
    repeat (60) @(posedge clk_i);
    force item_valid = 1'b0;
    force inl_item_valid = 1'b0;
    force hpow_valid = 1'b0;
    force inl_hpow_valid = 1'b0;
    force iv_hash_valid = 1'b0;
    force hkey_aes_valid = 1'b0;
    force hkey_mul_valid = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    // The tables are zeroed within MaxJobs cycles of the reset
    repeat (SpecMaxJobs + 8) @(posedge clk_i);
    purge_force = 1'b1;
    @(posedge clk_i);
    purge_force = 1'b0;
    repeat (4) @(posedge clk_i);
    check_purged();
    report("reset under traffic, purge", t0);
    $display(
      "jice_gcm_core: %0d look-aside items, %0d inline items, %0d + %0d results, %0d lent results",
      n_items[La], n_items[Inl], n_res[La], n_res[Inl], n_lend_res);
    $display("jice_gcm_core: %0d lent slot offers checked, %0d with %0d or more pending blocks",
             n_lend_offers, n_lend_near, SpecLendBurst);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_gcm_core
