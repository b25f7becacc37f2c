// Test of jice_wdma, run in one simulation, phase by phase, each drained before the next:
//   directed  one segment at every start offset 0..15 with lengths 1..34; 1..8 segments of
//             1..100 bytes; tags of every legal length straddling 4 KiB boundaries; completion
//             records unaligned and straddling; jobs without output; every result status; long
//             jobs up to 65535 bytes; buffers across page-number carries (bit 32, bit 40)
//   errors    SLVERR/DECERR on data, tag and completion writes at a high rate, then checked that
//             each kind was hit
//   tag_err   jobs whose data writes fail, the job result given only after the error response:
//             no tag written, ST_WR_ERR; clean jobs between them write their tags
//   tag_last  jobs whose last data write fails, with write responses 150..300 cycles late and
//             the job result given with the data: no tag write of such a job on the bus, the
//             tag AW of every job after all its data responses; clean jobs between them
//   random    random jobs under changing AW/W/B backpressure, write response latency 1..150 and
//             input gaps on all four streams, with occasional write errors
//   reset     reset asserted in the middle of traffic, three times, then fresh traffic
//   stale     the design alone reset while write responses are due (the slave keeps them and
//             answers, and drops the half-written bursts): each response is dropped and pulses
//             stale_rsp_o, then fresh traffic is correct
//   bench     AW and W always ready, inputs always valid, 50-cycle write responses, long jobs
//   small     400 jobs of 64 bytes with 16-byte tags, aligned, as bench: cycles per job from the
//             first input to the last completion event, at most +small_max_cpj (the look-aside
//             small-job target of the requirements, one job per 10 cycles at zonal-gateway; 0
//             reports only): the tag's wait for its job's data responses overlaps other jobs
//   cpl_page  completion records straddling a 4 KiB boundary (two bursts), with random jobs
//   mac       jobs without output that write only a MAC (CMAC generate) of every length 1..16
//             at every offset of a 16-byte block, straddling 4 KiB boundaries and at a page's
//             end, back to back, and CMAC verify jobs (no MAC write, ST_OK and ST_AUTH_FAIL)
//             between them; the random phase mixes such jobs in
// Other phases place records 16-byte aligned (ring slots) or unaligned within one page.
// The four input streams are fed independently (random valid gaps), in job order. The write
// slave checks every written byte, that no data AW comes before its bytes were delivered, the
// tag rule and the completion ordering; jice_tb_wdma_sb checks events and memory. Checks in
// every cycle: idle_o low while an accepted job has no event, stale_rsp_o only in the stale
// phase, watchdog. Plusargs: +seed=N, +max_cycles=N, +bench_min_pm=N (fail the benchmark below
// N/1000 beats per cycle; 0 reports only), +small_max_cpj=N, +phases=MASK (bit 0 directed,
// 1 errors, 2 random, 3 reset, 4 bench, 5 cpl_page (not in the default mask), 6 tag_err,
// 7 stale, 8 tag_last, 9 small, 10 mac), +trace.
class jice_tb_wdma_test;

  virtual jice_tb_rst_if rst_vif;
  virtual jice_tb_wdma_port_if vif;
  jice_tb_byte_mem mem;
  jice_tb_axi_wr_slave slv;
  jice_tb_wdma_sb sb;
  jice_tb_addr_alloc alloc;
  jice_tb_hs_src #(jice_wjob_t) wjob_src;
  jice_tb_hs_src #(jice_seg_t) seg_src;
  jice_tb_hs_src #(jice_oblk_t) oblk_src;
  jice_tb_hs_src #(jice_jres_t) jres_src;

  int unsigned next_seq = 0;
  int unsigned n_accepted = 0;  // write jobs taken by the design
  longint unsigned max_cycles = 4_000_000;
  int unsigned wd_limit = 20_000;
  longint unsigned last_progress = 0;
  bit in_reset = 1'b0;
  bit shuffle = 1'b0;
  int unsigned shuffle_period = 900;
  int unsigned bench_min_pm = 950;
  int unsigned small_max_cpj = 10;
  bit [10:0] phases = 11'h7df;
  bit cpl_page = 1'b0;  // completion records may straddle a 4 KiB boundary
  // output blocks not yet transferred, with their jobs (block index in the job)
  jice_tb_wjob blk_job[$];
  int unsigned blk_idx[$];
  // reset of the design alone: the slave keeps running and its responses are stale
  bit dut_reset_only = 1'b0;
  bit stale_window = 1'b0;  // stale responses expected
  bit b_xfer = 1'b0;  // a B transfers at the coming edge
  int unsigned n_b_live = 0;  // B transfers taken by the design out of reset
  int unsigned n_stale = 0;  // stale_rsp_o pulses

  function new(virtual jice_tb_rst_if rst_vif_i, virtual jice_tb_wdma_port_if vif_i,
               virtual jice_tb_axi_wr_if axi_vif_i);
    rst_vif = rst_vif_i;
    vif = vif_i;
    mem = new();
    slv = new(axi_vif_i, mem);
    sb = new(slv, mem);
    alloc = new(64'h0000_0020_0000);
    alloc.guard = sb.guard;
    wjob_src = new();
    seg_src = new();
    oblk_src = new();
    jres_src = new();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("bench_min_pm=%d", bench_min_pm));
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("small_max_cpj=%d", small_max_cpj));
    slv.trace = $test$plusargs("trace");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------------------------
  function void set_errors(int unsigned data_pm, int unsigned tag_pm, int unsigned cpl_pm);
    slv.err_pm[jice_tb_axi_wr_slave::KindData] = data_pm;
    slv.err_pm[jice_tb_axi_wr_slave::KindTag] = tag_pm;
    slv.err_pm[jice_tb_axi_wr_slave::KindCpl] = cpl_pm;
  endfunction

  function void knobs_random();
    int unsigned pick[4];
    pick = '{100, 80, 50, 15};
    slv.pct_aw_ready = pick[$urandom_range(3, 0)];
    slv.pct_w_ready = pick[$urandom_range(3, 0)];
    slv.pct_b_valid = pick[$urandom_range(3, 0)];
    slv.b_lat_min = $urandom_range(20, 1);
    slv.b_lat_max = slv.b_lat_min + $urandom_range(130, 0);
    slv.reorder_b = jice_tb_chance(50);
    pick = '{100, 70, 30, 5};
    wjob_src.pct_valid = pick[$urandom_range(3, 0)];
    seg_src.pct_valid = pick[$urandom_range(3, 0)];
    oblk_src.pct_valid = pick[$urandom_range(3, 0)];
    jres_src.pct_valid = pick[$urandom_range(3, 0)];
  endfunction

  function void knobs_fast();
    slv.pct_aw_ready = 100;
    slv.pct_w_ready = 100;
    slv.pct_b_valid = 100;
    slv.b_lat_min = 50;
    slv.b_lat_max = 50;
    slv.reorder_b = 1'b0;
    wjob_src.pct_valid = 100;
    seg_src.pct_valid = 100;
    oblk_src.pct_valid = 100;
    jres_src.pct_valid = 100;
  endfunction

  function bit inputs_empty();
    return wjob_src.empty() && seg_src.empty() && oblk_src.empty() && jres_src.empty();
  endfunction

  // The output block accepted by the design: its bytes are available from this cycle on
  function void on_oblk();
    jice_tb_wjob j;
    int unsigned b;
    j = blk_job.pop_front();
    b = blk_idx.pop_front();
    for (int unsigned k = b * BlockBytes; k < (b + 1) * BlockBytes && k < j.oaddr.size(); k++) begin
      slv.data_avail[j.oaddr[k]] = jice_tb_report::cycle;
    end
  endfunction

  function void checks_per_cycle();
    longint unsigned now;
    now = jice_tb_report::cycle;
    if (vif.stale && !stale_window) begin
      jice_tb_report::fail("stale_rsp_o pulsed with no reset of the design alone before it");
    end
    if (vif.idle && n_accepted > sb.n_evt && now > wjob_src.last_cycle + 2) begin
      jice_tb_report::fail(
        $sformatf("idle_o high with %0d accepted jobs not completed", n_accepted - sb.n_evt));
    end
    if (sb.pending.size() == 0) last_progress = now;
    if (now - last_progress > wd_limit) begin
      jice_tb_report::fail($sformatf(
                           {
                             "watchdog: no input transfer or completion for %0d cycles;",
                             " %0d jobs pending, next %s; inputs left: %0d wjob %0d seg",
                             " %0d oblk %0d jres"
                           },
                           wd_limit,
                           sb.pending.size(),
                           sb.pending[0].describe(),
                           wjob_src.q.size(),
                           seg_src.q.size(),
                           oblk_src.q.size(),
                           jres_src.q.size()
                           ));
      jice_tb_report::final_report("wdma");
      $finish;
    end
    if (now > max_cycles) begin
      jice_tb_report::fail($sformatf("cycle limit %0d reached", max_cycles));
      jice_tb_report::final_report("wdma");
      $finish;
    end
  endfunction

  task automatic cycle();
    bit moved;
    @(negedge rst_vif.clk_i);
    jice_tb_report::cycle++;
    // The B of the last edge counts when the design was out of reset at that edge (rst_ni
    // changes only between a sample and the following edge)
    if (b_xfer && rst_vif.rst_ni) n_b_live++;
    if (vif.stale && rst_vif.rst_ni) n_stale++;
    if (in_reset) begin
      vif.wjob_valid = 1'b0;
      vif.seg_valid = 1'b0;
      vif.oblk_valid = 1'b0;
      vif.jres_valid = 1'b0;
      if (dut_reset_only) begin
        slv.drive();
        #1;
        b_xfer = slv.vif.b_valid && slv.vif.b_ready;
        slv.sample();
      end else begin
        slv.reset();
        #1;
        b_xfer = 1'b0;
      end
      return;
    end
    if (shuffle && jice_tb_report::cycle % shuffle_period == 0) knobs_random();
    wjob_src.drive();
    seg_src.drive();
    oblk_src.drive();
    jres_src.drive();
    vif.wjob_valid = wjob_src.valid;
    vif.wjob = wjob_src.item;
    vif.seg_valid = seg_src.valid;
    vif.seg = seg_src.item;
    vif.oblk_valid = oblk_src.valid;
    vif.oblk = oblk_src.item;
    vif.jres_valid = jres_src.valid;
    vif.jres = jres_src.item;
    slv.drive();
    #1;
    moved = 1'b0;
    if (wjob_src.sample(vif.wjob_ready)) begin
      n_accepted++;
      moved = 1'b1;
    end
    if (seg_src.sample(vif.seg_ready)) moved = 1'b1;
    if (oblk_src.sample(vif.oblk_ready)) begin
      on_oblk();
      moved = 1'b1;
    end
    if (jres_src.sample(vif.jres_ready)) moved = 1'b1;
    b_xfer = slv.vif.b_valid && slv.vif.b_ready;
    slv.sample();
    if (vif.cpl_evt_valid) begin
      if (slv.trace) begin
        jice_tb_report::info($sformatf(
                             "completion event q %0d idx %0d status %s cpl_err %0d",
                             vif.cpl_evt.qid,
                             vif.cpl_evt.idx,
                             vif.cpl_evt.status.name(),
                             vif.cpl_evt.cpl_err
                             ));
      end
      sb.on_evt(vif.cpl_evt);
      moved = 1'b1;
    end
    if (moved) last_progress = jice_tb_report::cycle;
    checks_per_cycle();
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  task automatic drain(string phase);
    int unsigned k;
    while (!(sb.pending.size() == 0 && inputs_empty() && slv.quiet())) cycle();
    k = 0;
    while (!vif.idle && k < 16) begin
      cycle();
      k++;
    end
    if (!vif.idle)
      jice_tb_report::fail($sformatf("%s: idle_o low 16 cycles after the drain", phase));
  endtask

  // Reset of the design for n cycles; with dut_only the slave keeps its bursts and answers them
  task automatic do_reset(int unsigned n, bit dut_only = 1'b0);
    in_reset = 1'b1;
    dut_reset_only = dut_only;
    rst_vif.rst_ni = 1'b0;
    wjob_src.reset();
    seg_src.reset();
    oblk_src.reset();
    jres_src.reset();
    blk_job.delete();
    blk_idx.delete();
    if (dut_only) slv.dut_reset();
    else slv.reset();
    sb.drop_all(dut_only);
    n_accepted = sb.n_evt;
    run_cycles(n);
    rst_vif.rst_ni = 1'b1;
    in_reset = 1'b0;
    dut_reset_only = 1'b0;
    last_progress = jice_tb_report::cycle;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------------------------
  function jice_tb_addr_alloc::place_e place_of(int p);
    if (p < 0) return alloc.rand_place();
    return jice_tb_addr_alloc::place_e'(p);
  endfunction

  // Lengths of nsegs segments (1 <= nsegs <= n) adding up to n
  function void split(int unsigned n, int unsigned nsegs, ref int unsigned lens[$]);
    int unsigned cuts[$];
    int unsigned c;
    int unsigned prev;
    bit          dup;
    while (cuts.size() < nsegs - 1) begin
      c = $urandom_range(n - 1, 1);
      dup = 1'b0;
      foreach (cuts[i]) if (cuts[i] == c) dup = 1'b1;
      if (!dup) cuts.push_back(c);
    end
    cuts.sort();
    prev = 0;
    foreach (cuts[i]) begin
      lens.push_back(cuts[i] - prev);
      prev = cuts[i];
    end
    lens.push_back(n - prev);
  endfunction

  // A job; placement arguments are jice_tb_addr_alloc::place_e values or -1 for random
  function jice_tb_wjob make_job(int unsigned text_len, int unsigned nsegs, status_e st,
                                 detail_e det, bit tag_wr, int seg_place = -1, int tag_place = -1,
                                 int cpl_place = -1, int seg_off = -1, int tag_len = -1);
    jice_tb_wjob     j;
    int unsigned     lens[$];
    int unsigned     tag_lens[7];
    jice_seg_t       sg;
    longint unsigned a;
    j = new(next_seq++);
    tag_lens = '{4, 8, 12, 13, 14, 15, 16};
    j.wj.qid = QueueWidth'($urandom_range(SpecNumQueues - 1, 0));
    j.wj.idx = IdxWidth'($urandom());
    j.wj.cookie = $urandom();
    j.wj.irq = 1'($urandom());
    j.wj.cpl_phase = 1'($urandom());
    j.wj.tag_wr = tag_wr;
    j.wj.tag_len = 5'((tag_len < 0) ? tag_lens[$urandom_range(6, 0)] : tag_len);
    j.wj.text_len = LenWidth'(text_len);
    if (text_len > 0) begin
      if (nsegs > text_len) nsegs = text_len;
      if (nsegs > MaxListEntries) nsegs = MaxListEntries;
      if (nsegs == 0) nsegs = 1;
      split(text_len, nsegs, lens);
      foreach (lens[i]) begin
        if (i > 0 && jice_tb_chance(15)) begin
          a = longint'(j.segs[i-1].addr) + 32'(j.segs[i-1].len);  // contiguous with the previous
          alloc.jump(a + lens[i]);
        end else if (seg_off >= 0) begin
          a = alloc.take(lens[i] + 16, jice_tb_addr_alloc::PLACE_ALIGNED, 16) + seg_off;
        end else begin
          a = alloc.take(lens[i], place_of(seg_place));
        end
        sg.addr = AddrWidth'(a);
        sg.len = LenWidth'(lens[i]);
        j.segs.push_back(sg);
      end
    end
    j.wj.dst_segs = 4'(j.segs.size());
    j.wj.tag_ptr = AddrWidth'(alloc.take(32'(j.wj.tag_len), place_of(tag_place)));
    if (cpl_place < 0) begin
      a = jice_tb_chance(80) ? alloc.take(CplBytes, jice_tb_addr_alloc::PLACE_ALIGNED, 16) :
        alloc.take(CplBytes, alloc.rand_place());
    end else begin
      a = alloc.take(CplBytes, place_of(cpl_place), 16);
    end
    // records across a 4 KiB boundary only in the phase that asks for them
    if (!cpl_page && (a & 64'hfff) > 64'(4096 - CplBytes)) begin
      a = alloc.take(CplBytes, jice_tb_addr_alloc::PLACE_PAGE_END);
    end
    j.wj.cpl_addr = AddrWidth'(a);
    j.make_output();
    j.make_result(st, det);
    return j;
  endfunction

  function void rand_status(output status_e st, output detail_e det, output bit no_data);
    int unsigned r;
    r = $urandom_range(99, 0);
    det = MAL_NONE;
    no_data = 1'b0;
    if (r < 80) st = ST_OK;
    else if (r < 84) st = ST_AUTH_FAIL;
    else if (r < 88) st = ST_RD_ERR;
    else if (r < 92) st = ST_NO_KEY;
    else if (r < 96) begin
      st = ST_MALFORMED;
      det = detail_e'($urandom_range(11, 1));
      no_data = 1'b1;
    end else begin
      st = ST_DESC_RD_ERR;
      no_data = 1'b1;
    end
  endfunction

  function int unsigned rand_len();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 8) return 0;
    if (r < 70) return $urandom_range(300, 1);
    if (r < 95) return $urandom_range(1500, 301);
    return $urandom_range(5000, 1501);
  endfunction

  function jice_tb_wjob rand_job();
    status_e st;
    detail_e    det;
    bit           no_data;
    rand_status(st, det, no_data);
    // a CMAC job: no output, a MAC of 1..16 bytes written (generate) or not (verify)
    if (jice_tb_chance(10)) begin
      return make_job(0, 0, st, det, jice_tb_chance(60), -1, -1, -1, -1,
                      $urandom_range(MacMaxBytes, MacMinBytes));
    end
    return make_job(no_data ? 0 : rand_len(), $urandom_range(8, 1), st, det, jice_tb_chance(70));
  endfunction

  // Queues the job on the four inputs; with_result 0 leaves its result to push_result
  function void issue(jice_tb_wjob j, bit with_result = 1'b1);
    sb.add(j);
    wjob_src.push(j.wj);
    foreach (j.segs[i]) seg_src.push(j.segs[i]);
    foreach (j.blks[i]) begin
      oblk_src.push(j.blks[i]);
      blk_job.push_back(j);
      blk_idx.push_back(i);
    end
    if (with_result) push_result(j);
  endfunction

  function void push_result(jice_tb_wjob j);
    jres_src.push(j.jr);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic phase_directed();
    jice_tb_wjob j;
    int unsigned tag_lens[7];
    status_e sts[6];
    jice_tb_report::info("phase directed");
    knobs_random();
    shuffle = 1'b1;
    tag_lens = '{4, 8, 12, 13, 14, 15, 16};
    // every start offset within a 16-byte block against short lengths
    for (int unsigned off = 0; off < BlockBytes; off++) begin
      for (int unsigned n = 1; n <= 2 * BlockBytes + 2; n++) begin
        issue(make_job(n, 1, ST_OK, MAL_NONE, jice_tb_chance(70), -1, -1, -1, off));
      end
    end
    drain("directed, offsets");
    // one to eight short segments
    for (int unsigned nseg = 1; nseg <= MaxListEntries; nseg++) begin
      repeat (40) begin
        issue(make_job($urandom_range(100, nseg), nseg, ST_OK, MAL_NONE, jice_tb_chance(70)));
      end
    end
    // tags of every length straddling a page boundary, records straddling and unaligned
    foreach (tag_lens[t]) begin
      repeat (6) begin
        j = make_job(
          $urandom_range(
            64, 0
          ),
          2,
          ST_OK,
          MAL_NONE,
          1'b1,
          -1,
          jice_tb_addr_alloc::PLACE_STRADDLE,
          -1,
          -1,
          tag_lens[t]
        );
        issue(j);
      end
    end
    repeat (20) begin
      issue(make_job(
            $urandom_range(64, 1), 1, ST_OK, MAL_NONE, 1'b1, -1, -1, jice_tb_addr_alloc::PLACE_ANY
            ));
      issue(
        make_job(
        $urandom_range(64, 1), 1, ST_OK, MAL_NONE, 1'b1, -1, -1, jice_tb_addr_alloc::PLACE_PAGE_END
        ));
    end
    // jobs without output: tag only, nothing but the record
    repeat (20) begin
      issue(make_job(0, 0, ST_OK, MAL_NONE, 1'b1));
      issue(make_job(0, 0, ST_OK, MAL_NONE, 1'b0));
      issue(make_job($urandom_range(40, 1), 2, ST_OK, MAL_NONE, 1'b0));
    end
    // every result status
    sts = '{ST_AUTH_FAIL, ST_RD_ERR, ST_NO_KEY, ST_MALFORMED, ST_DESC_RD_ERR, ST_OK};
    foreach (sts[s]) begin
      repeat (10) begin
        if (sts[s] == ST_MALFORMED || sts[s] == ST_DESC_RD_ERR) begin
          issue(make_job(
                0,
                0,
                sts[s],
                (sts[s] == ST_MALFORMED) ? detail_e'($urandom_range(
                  7, 1
                )) : MAL_NONE,
                1'($urandom())
                ));
        end else begin
          issue(make_job($urandom_range(200, 1), $urandom_range(3, 1), sts[s], MAL_NONE, 1'b1));
        end
      end
    end
    drain("directed, segments, tags, records, statuses");
    // long jobs
    repeat (6) begin
      issue(make_job($urandom_range(9000, 1000), $urandom_range(8, 1), ST_OK, MAL_NONE, 1'b1));
    end
    issue(make_job(65535, 1, ST_OK, MAL_NONE, 1'b1));
    issue(make_job(65535, 8, ST_OK, MAL_NONE, 1'b1));
    // page-number carries at bit 32 and bit 40 of the address
    alloc.jump(64'h0000_ffff_f000);
    repeat (10)
      issue(make_job($urandom_range(3000, 1), $urandom_range(8, 1), ST_OK, MAL_NONE, 1'b1));
    alloc.jump(64'h00ff_ffff_f000);
    repeat (10)
      issue(make_job($urandom_range(3000, 1), $urandom_range(8, 1), ST_OK, MAL_NONE, 1'b1));
    alloc.jump(64'h0001_0002_0000);
    drain("directed, long jobs");
    shuffle = 1'b0;
  endtask

  // CMAC jobs: MAC writes of every length at every offset and across page boundaries
  task automatic phase_mac();
    jice_tb_wjob j;
    longint unsigned a;
    jice_tb_report::info("phase mac");
    knobs_random();
    for (int unsigned len = MacMinBytes; len <= MacMaxBytes; len++) begin
      for (int unsigned off = 0; off < BlockBytes; off++) begin
        j = make_job(0, 0, ST_OK, MAL_NONE, 1'b1, -1, -1, -1, -1, int'(len));
        a = alloc.take(len + BlockBytes, jice_tb_addr_alloc::PLACE_ALIGNED, 16) + off;
        j.wj.tag_ptr = AddrWidth'(a);
        issue(j);
      end
      repeat (4) begin
        issue(make_job(
              0, 0, ST_OK, MAL_NONE, 1'b1, -1, jice_tb_addr_alloc::PLACE_STRADDLE, -1, -1, int'(len)
              ));
        issue(make_job(
              0, 0, ST_OK, MAL_NONE, 1'b1, -1, jice_tb_addr_alloc::PLACE_PAGE_END, -1, -1, int'(len)
              ));
      end
      // verify jobs: the record only, whichever the outcome
      issue(make_job(0, 0, ST_OK, MAL_NONE, 1'b0, -1, -1, -1, -1, int'(len)));
      issue(make_job(0, 0, ST_AUTH_FAIL, MAL_NONE, 1'b0, -1, -1, -1, -1, int'(len)));
      // a MAC job whose result is an error writes no MAC
      issue(make_job(0, 0, ST_RD_ERR, MAL_NONE, 1'b1, -1, -1, -1, -1, int'(len)));
    end
    drain("mac");
  endtask

  task automatic phase_errors();
    int unsigned n0[3];
    jice_tb_report::info("phase errors");
    for (int k = 0; k < 3; k++) n0[k] = slv.n_err[k];
    knobs_random();
    shuffle = 1'b1;
    set_errors(150, 250, 250);
    repeat (300) issue(rand_job());
    drain("errors");
    set_errors(0, 0, 0);
    repeat (50) issue(rand_job());  // the engine goes on after errors
    drain("after errors");
    for (int k = 0; k < 3; k++) begin
      if (slv.n_err[k] == n0[k]) begin
        jice_tb_report::fail($sformatf("no error response was injected on write kind %0d", k));
      end
    end
    jice_tb_report::info($sformatf(
                         {
                           "errors: %0d data, %0d tag, %0d completion bursts; ",
                           "%0d jobs WR_ERR, %0d cpl_err"
                         },
                         slv.n_err[0],
                         slv.n_err[1],
                         slv.n_err[2],
                         sb.n_wr_err,
                         sb.n_cpl_err
                         ));
    shuffle = 1'b0;
  endtask

  task automatic phase_random();
    jice_tb_report::info("phase random");
    knobs_random();
    shuffle = 1'b1;
    set_errors(10, 20, 20);
    repeat (3) begin
      repeat (400) issue(rand_job());
      drain("random");
    end
    set_errors(0, 0, 0);
    shuffle = 1'b0;
  endtask

  task automatic phase_reset();
    jice_tb_report::info("phase reset");
    for (int unsigned r = 0; r < 3; r++) begin
      knobs_random();
      shuffle = 1'b1;
      set_errors(20, 20, 20);
      repeat (150) issue(rand_job());
      run_cycles($urandom_range(3000, 100));
      jice_tb_report::info($sformatf("reset with %0d jobs pending", sb.pending.size()));
      do_reset($urandom_range(10, 2));
      set_errors(0, 0, 0);
      repeat (100) issue(rand_job());
      drain("after reset");
    end
    shuffle = 1'b0;
  endtask

  // Data writes that fail before the job result arrives: the tag is not written (write DMA
  // specification, section "Completion status and error handling"). Each such job is fed
  // alone: its result waits until the design has taken an error response of its data.
  task automatic phase_tag_err();
    jice_tb_wjob     j;
    int unsigned     n0;
    longint unsigned t0;
    jice_tb_report::info("phase tag_err");
    knobs_random();
    slv.b_lat_min = 1;
    slv.b_lat_max = 40;
    set_errors(0, 0, 0);
    n0 = slv.n_tag_forbidden;
    for (int unsigned i = 0; i < 40; i++) begin
      j = make_job($urandom_range(600, 1), $urandom_range(3, 1), ST_OK, MAL_NONE, 1'b1);
      slv.force_data_err[j.seq] = 1'b1;
      issue(j, 1'b0);
      t0 = jice_tb_report::cycle;
      while (!slv.data_err.exists(
        j.seq
      ) || !slv.data_err[j.seq]) begin
        cycle();
        if (jice_tb_report::cycle - t0 > 20_000) begin
          jice_tb_report::fail($sformatf("tag_err: no data error response for %s", j.describe()));
          break;
        end
      end
      run_cycles($urandom_range(3, 0));
      push_result(j);
      // clean jobs between them write their tags
      repeat ($urandom_range(2, 0)) issue(rand_job());
    end
    drain("tag_err");
    if (slv.n_tag_forbidden - n0 < 40) begin
      jice_tb_report::fail(
        $sformatf(
        "tag_err: %0d of 40 jobs had their tag withheld as required", slv.n_tag_forbidden - n0));
    end
    jice_tb_report::info($sformatf(
                         "tag_err: %0d tags withheld after a data error (%0d required)",
                         slv.n_tag_withheld,
                         slv.n_tag_forbidden
                         ));
  endtask

  // An error response on the last data write of a job, arriving long after the job result: the
  // tag waits for the job's data responses and is not written (no AW, no W; the write slave
  // fails on a tag AW before the job's last data response or after a data error), the job ends
  // with ST_WR_ERR, and other jobs keep flowing and write their tags.
  task automatic phase_tag_last();
    jice_tb_wjob j;
    int unsigned n0;
    int unsigned n_forced;
    jice_tb_report::info("phase tag_last");
    knobs_random();
    slv.pct_b_valid = 100;
    slv.b_lat_min = 150;
    slv.b_lat_max = 300;
    wjob_src.pct_valid = 100;
    jres_src.pct_valid = 100;
    set_errors(0, 0, 0);
    n0 = slv.n_tag_forbidden;
    n_forced = 0;
    for (int unsigned i = 0; i < 40; i++) begin
      j = make_job($urandom_range(1500, 1), $urandom_range(3, 1), ST_OK, MAL_NONE, 1'b1);
      slv.force_last_data_err[j.seq] = 1'b1;
      n_forced++;
      issue(j);
      repeat ($urandom_range(2, 0)) issue(rand_job());
    end
    drain("tag_last");
    if (slv.n_tag_forbidden - n0 != n_forced) begin
      jice_tb_report::fail($sformatf(
                           "tag_last: %0d of %0d jobs with a failed last data write checked",
                           slv.n_tag_forbidden - n0,
                           n_forced
                           ));
    end
  endtask

  // Reset of the design alone with write responses due: the slave (the interconnect) keeps them
  // and answers after the reset. Each one is dropped and counted (stale_rsp_o), and traffic
  // after the responses have drained is correct. Assertions are off during the stale responses,
  // as the design flags each one (BStale_A); $assertoff takes no scope in Verilator, so all are
  // off.
  task automatic phase_stale();
    int unsigned     k;
    int unsigned     due;
    int unsigned     b0;
    int unsigned     s0;
    longint unsigned t0;
    jice_tb_report::info("phase stale");
    for (int unsigned r = 0; r < 3; r++) begin
      knobs_random();
      slv.b_lat_min = 40;
      slv.b_lat_max = 200;
      slv.pct_b_valid = 100;
      shuffle = 1'b0;
      set_errors(20, 20, 20);
      repeat (100) issue(rand_job());
      run_cycles($urandom_range(1500, 300));
      // a moment with responses due
      k = 0;
      while (slv.bq.size() < 4 && k < 20_000) begin
        cycle();
        k++;
      end
      if (slv.bq.size() < 4) jice_tb_report::fail("stale: fewer than 4 write responses due");
      due = slv.bq.size();
      $assertoff;
      stale_window = 1'b1;
      b0 = n_b_live;
      s0 = n_stale;
      do_reset($urandom_range(6, 2), 1'b1);
      t0 = jice_tb_report::cycle;
      while (!slv.quiet() && jice_tb_report::cycle - t0 < 5000) cycle();
      run_cycles(4);
      if (!slv.quiet()) jice_tb_report::fail("stale: the slave's responses did not drain");
      if (n_b_live == b0) jice_tb_report::fail("stale: no response arrived after the reset");
      if (n_stale - s0 != n_b_live - b0) begin
        jice_tb_report::fail(
          $sformatf(
          "stale: %0d responses after the reset, %0d stale pulses", n_b_live - b0, n_stale - s0));
      end
      if (!vif.idle) jice_tb_report::fail("stale: idle_o low after the stale responses");
      jice_tb_report::info(
        $sformatf("stale: %0d responses due at the reset, %0d after it, dropped", due, n_b_live - b0
        ));
      stale_window = 1'b0;
      $asserton;
      set_errors(0, 0, 0);
      knobs_random();
      shuffle = 1'b1;
      repeat (100) issue(rand_job());
      drain("after stale responses");
      shuffle = 1'b0;
    end
    if (slv.n_dropped_b == 0) jice_tb_report::fail("stale: no response of an abandoned job");
  endtask

  // Completion records straddling a 4 KiB boundary (written as two bursts; write DMA
  // specification, section "Tag and completion writes": addresses other than 16-byte aligned
  // are written correctly too)
  task automatic phase_cpl_page();
    jice_tb_report::info("phase cpl_page");
    cpl_page = 1'b1;
    knobs_random();
    shuffle = 1'b1;
    for (int unsigned i = 0; i < 40; i++) begin
      issue(make_job(
            $urandom_range(
              64, 0
            ),
            1,
            ST_OK,
            MAL_NONE,
            1'($urandom()),
            -1,
            -1,
            jice_tb_addr_alloc::PLACE_STRADDLE
            ));
      issue(rand_job());
    end
    drain("cpl_page");
    shuffle = 1'b0;
    cpl_page = 1'b0;
  endtask

  task automatic phase_bench();
    longint unsigned  w0;
    longint unsigned  span;
    int unsigned      beats;
    real              bpc;
    string            msg;
    jice_tb_report::info("phase bench");
    knobs_fast();
    set_errors(0, 0, 0);
    run_cycles(4);
    w0 = slv.n_w;
    for (int unsigned i = 0; i < 3; i++) begin
      issue(make_job(16384, 1, ST_OK, MAL_NONE, 1'b1, jice_tb_addr_alloc::PLACE_PAGE_START));
    end
    issue(make_job(65535, 1, ST_OK, MAL_NONE, 1'b1, jice_tb_addr_alloc::PLACE_PAGE_START));
    // first W beat of the bench: the W count moves past w0
    while (slv.n_w == w0) cycle();
    span = jice_tb_report::cycle;
    drain("bench");
    beats = 32'(slv.n_w - w0);
    span = slv.last_w_cyc - span + 1;
    bpc = real'(beats) / real'(span);
    msg = $sformatf("BENCH wdma beats_per_cycle=%0.3f (%s: %0d W beats in %0d cycles,", bpc,
                    ConfigName, beats, span);
    msg = {msg, " 3 x 16384 + 65535 output bytes with tags and records, AW/W always ready)"};
    $display("%s", msg);
    if (bench_min_pm > 0 && bpc < real'(bench_min_pm) / 1000.0) begin
      jice_tb_report::fail(
        $sformatf("benchmark: %0.3f beats per cycle, below %0.3f", bpc, real'(bench_min_pm) / 1000.0
        ));
    end
  endtask

  // Small jobs back to back: a tag waits one write response round trip for its job's data
  // responses while the data of the next jobs keeps flowing
  task automatic phase_small();
    localparam int unsigned NumJobs = 400;
    int unsigned     n0;
    longint unsigned t0;
    real             cpj;
    string           msg;
    jice_tb_report::info("phase small");
    knobs_fast();
    set_errors(0, 0, 0);
    run_cycles(4);
    n0 = sb.n_evt;
    for (int unsigned i = 0; i < NumJobs; i++) begin
      issue(make_job(
            64,
            1,
            ST_OK,
            MAL_NONE,
            1'b1,
            jice_tb_addr_alloc::PLACE_ALIGNED,
            jice_tb_addr_alloc::PLACE_ALIGNED,
            jice_tb_addr_alloc::PLACE_ALIGNED,
            -1,
            16
            ));
    end
    t0 = jice_tb_report::cycle;
    while (sb.n_evt - n0 < NumJobs && jice_tb_report::cycle - t0 < 100 * NumJobs) cycle();
    if (sb.n_evt - n0 < NumJobs) begin
      jice_tb_report::fail($sformatf("small: %0d of %0d jobs completed", sb.n_evt - n0, NumJobs));
    end
    cpj = real'(jice_tb_report::cycle - t0) / real'(NumJobs);
    drain("small");
    msg = $sformatf(
      "BENCH wdma small_job_cycles=%0.2f (%s: %0d jobs of 64 bytes, 16-byte tags,",
      cpj,
      ConfigName,
      NumJobs
    );
    $display("%s 50-cycle write responses, AW/W always ready)", msg);
    if (small_max_cpj > 0 && cpj > real'(small_max_cpj)) begin
      jice_tb_report::fail($sformatf(
                           "small jobs: %0.2f cycles per job, above %0d", cpj, small_max_cpj));
    end
  endtask

  task automatic run();
    string msg;
    msg = $sformatf("jice_wdma test: %s, DataBytes %0d, MaxJobs %0d", ConfigName, DataBytes,
                    SpecMaxJobs);
    jice_tb_report::info(msg);
    rst_vif.rst_ni = 1'b0;
    vif.wjob_valid = 1'b0;
    vif.seg_valid = 1'b0;
    vif.oblk_valid = 1'b0;
    vif.jres_valid = 1'b0;
    slv.reset();
    in_reset = 1'b1;
    run_cycles(5);
    rst_vif.rst_ni = 1'b1;
    in_reset = 1'b0;
    run_cycles(3);
    if (!vif.idle) jice_tb_report::fail("idle_o low after reset");
    if (phases[0]) phase_directed();
    if (phases[1]) phase_errors();
    if (phases[6]) phase_tag_err();
    if (phases[8]) phase_tag_last();
    if (phases[2]) phase_random();
    if (phases[3]) phase_reset();
    if (phases[7]) phase_stale();
    if (phases[4]) phase_bench();
    if (phases[9]) phase_small();
    if (phases[5]) phase_cpl_page();
    if (phases[10]) phase_mac();
    jice_tb_report::info($sformatf(
                         {
                           "%0d jobs completed (%0d tags), %0d AW, %0d W beats, bursts: ",
                           "%0d data %0d tag %0d completion"
                         },
                         sb.n_evt,
                         sb.n_tags,
                         slv.n_aw,
                         slv.n_w,
                         slv.n_bursts[0],
                         slv.n_bursts[1],
                         slv.n_bursts[2]
                         ));
    jice_tb_report::info(sb.stats());
    jice_tb_report::info($sformatf(
                         {
                           "%0d tags withheld after a data error (%0d required), %0d stale ",
                           "responses; data AW valid at least %0d cycles after its last block"
                         },
                         slv.n_tag_withheld,
                         slv.n_tag_forbidden,
                         n_stale,
                         slv.aw_lag_min
                         ));
    jice_tb_report::final_report("wdma");
  endtask

endclass : jice_tb_wdma_test
