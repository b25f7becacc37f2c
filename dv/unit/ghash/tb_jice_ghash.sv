// Unit testbench of jice_ghash in the configuration of the test (jice_tb_cfg_pkg: the DUT takes
// TbCfg; the testbench uses q = SpecGhashLanes lanes and L = SpecGhashMulStages multiplier
// stages of the specification, and the build fails when TbCfg differs from them).
//
// Two data streams (port index 0 look-aside, 1 inline) and lent slots. The senders give first
// and last flags only and, once per data hash, the powers H^1..H^q; an IV hash gives each block
// its multiplier H^pow in the lent slot. Sections: lent slots alone; every length residue mod q
// on each stream alone and on both; back-to-back hashes (no ready low allowed on a stream alone,
// and never on the inline stream); one-block hashes; lent slots inside hashes; random mixtures
// with the streams interleaved block by block, random gaps, late H powers and lent slots.
// Expected values come from the reference model (the sequential GHASH of the blocks, the product
// x * h). Timing is checked against the specification's schedule, computed by the test: a block
// can leave the look-ahead once q - 1 later blocks of its hash (or its hash's last block) have
// been offered and, for a first block, its H powers; one slot per cycle, inline block first,
// then a lent slot, then a look-aside block; a hash is valid L cycles after its last block left
// (as its last product leaves), a lent result L + 1 cycles after its slot. A cycle watchdog and
// a stall watchdog end the test. Last, key purge pulses under traffic (results still checked);
// then, idle, edges with test_en_i set, and a purge: after each, the registers holding H powers or
// products (nonzero before) must be zero. Plusargs: +seed=N, +hashes=N, +max_cycles=N, +verbose.
`include "jice_assert.svh"
module tb_jice_ghash;

  import jice_pkg::*;
  import jice_ghash_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;
  import jice_ghash_tb_pkg::*;

  localparam int unsigned Lanes = SpecGhashLanes;
  localparam int unsigned MulStages = SpecGhashMulStages;
  localparam int unsigned Streams = 2;
  localparam int unsigned La = 0;  // look-aside stream: port index 0 (doc/ghash.rst)
  localparam int unsigned Inl = 1;  // inline stream: port index 1, priority at the multiplier
  localparam longint unsigned StallLimit = 500;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")

  logic                clk_i;
  logic                rst_ni;
  logic [Streams-1:0]  blk_valid;
  logic [Streams-1:0]  blk_ready;
  jice_ghash_blk_t     blk            [Streams];
  logic [Streams-1:0]  hpow_valid;
  logic [Streams-1:0]  hpow_ready;
  jice_ghash_tb_hpow_t hpow           [Streams];
  logic                lend_valid;
  logic                lend_ready;
  jice_ghlend_t        lend;
  logic                lend_id;
  logic [Streams-1:0]  hash_valid;
  logic [127:0]        hash;
  logic                lend_res_valid;
  logic [127:0]        lend_res;
  logic                lend_res_id;
  logic                busy;
  logic                purge;     // key purge pulses (random in the random sections)
  logic                test_en;   // clock gates forced open (one idle phase)
  bit                  purge_on;
  bit                  purge_force;

  jice_ghash #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .test_en_i       (test_en),
    .purge_i         (purge),
    .blk_valid_i     (blk_valid),
    .blk_ready_o     (blk_ready),
    .blk_i           (blk),
    .hpow_valid_i    (hpow_valid),
    .hpow_ready_o    (hpow_ready),
    .hpow_i          (hpow),
    .lend_valid_i    (lend_valid),
    .lend_ready_o    (lend_ready),
    .lend_i          (lend),
    .lend_id_i       (lend_id),
    .hash_valid_o    (hash_valid),
    .hash_o          (hash),
    .lend_res_valid_o(lend_res_valid),
    .lend_res_o      (lend_res),
    .lend_res_id_o   (lend_res_id),
    .busy_o          (busy)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Key purge pulses at random: registers with work of a hash in flight must keep it (every
  // result is still checked), idle ones are zeroed (probed after the last section)
  int unsigned n_purge = 0;
  always @(posedge clk_i) begin
    purge <= purge_force || (purge_on && ($urandom_range(99, 0) < 3));
    if (purge) n_purge++;
  end

  // Registers that hold H powers or products: zero after a purge with nothing in flight, and
  // after idle edges with test_en_i set (every gate open, nothing loaded)
  function automatic int unsigned count_h_regs_nonzero();
    int unsigned n;
    bit [127:0]  regs[$];
    n = 0;
    regs.push_back(u_dut.g_next_acc[0].copy_q);
    regs.push_back(u_dut.g_next_acc[1].copy_q);
    regs.push_back(u_dut.next_acc_iv_q);
    regs.push_back(u_dut.res_q);
    regs.push_back(u_dut.u_mul.p_q);
    for (int unsigned j = 0; j < Lanes; j++) begin
      regs.push_back(u_dut.iv_acc_q[j]);
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned k = 0; k < 2; k++) regs.push_back(u_dut.acc_q[s][k][j]);
      end
    end
    foreach (regs[i]) begin
      if (regs[i] != '0) n++;
    end
    if (u_dut.g_stream[0].u_lookahead.hpow_q != '0) n++;
    if (u_dut.g_stream[1].u_lookahead.hpow_q != '0) n++;
    return n;
  endfunction

  task automatic check_cleared(string what);
    int unsigned n;
    n = count_h_regs_nonzero();
    if (n != 0) fail($sformatf("%s: %0d registers of the probe list not zero", what, n));
  endtask

  // Stimulus and expectations
  jice_ghash_tb_hash data_q      [Streams][$];  // data hashes per stream in issue order
  int unsigned       hpow_taken  [Streams];  // H-power sets taken per stream
  int unsigned       acc_hash    [Streams];  // hash and block of the next block to be taken
  int unsigned       acc_blk     [Streams];
  int unsigned       n_hash      [Streams];  // hash results seen per stream
  int unsigned       n_blk       [Streams];
  int unsigned       n_stall     [Streams];  // cycles with valid high and ready low
  bit                strict      [Streams];  // section that must see no ready low
  int unsigned       n_strict_stall[Streams];
  bit [127:0]        exp_lend    [2][$];  // expected lent results per ID, in request order
  longint            exp_lend_cyc[2][$];  // and the cycle each must appear
  bit                lend_busy_cyc[longint];  // cycles with a lent slot valid
  int unsigned       errors = 0;
  int unsigned       n_lend = 0;
  int unsigned       n_lend_res = 0;
  int unsigned       n_hpow_late = 0;  // first blocks that waited for their H powers
  longint            tail_min[Streams];
  longint            tail_max[Streams];
  longint            last_progress = 0;
  longint            max_cycles;
  bit                verbose = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // With JICE_ASAP7_CELLS every clock gate is the platform's ICG cell (model in dv/tech/asap7).
  // The specification's count (ghash.rst, "Clock gates and key purge"): L multiplier banks, 5q
  // lane accumulators, 3 accumulator copies, 2 power registers, 2 (q - 1) look-ahead entries and
  // the lent result register.
`ifdef JICE_ASAP7_CELLS
  string dut_scope;

  initial dut_scope = $sformatf("%m.u_dut");

  initial begin
    int unsigned n_icg;
    int unsigned n_exp;
    #1;
    n_exp = MulStages + 5 * Lanes + 3 + 2 + 2 * (Lanes - 1) + 1;
    n_icg = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    $display("jice_ghash: JICE_ASAP7_CELLS: %0d ICG cell models below u_dut (%0d expected)", n_icg,
             n_exp);
    if (n_icg != n_exp) fail("JICE_ASAP7_CELLS: ICG cell count differs from the specification");
  end
`endif

  // Handshake contracts of the testbench's own drivers (checked in the monitor: valid holds and
  // the payload is stable while ready is low)
  `JICE_ASSERT(LendHold_A, lend_valid && !lend_ready |=> lend_valid && $stable({lend, lend_id}))
  bit                  hold_blk [Streams];
  bit                  hold_hpow[Streams];
  jice_ghash_blk_t     prev_blk [Streams];
  jice_ghash_tb_hpow_t prev_hpow[Streams];

  always @(posedge clk_i) begin
    for (int unsigned s = 0; s < Streams; s++) begin
      if (rst_ni && hold_blk[s] && (!blk_valid[s] || blk[s] !== prev_blk[s])) begin
        fail($sformatf("stream %0d: block changed while not taken", s));
      end
      if (rst_ni && hold_hpow[s] && (!hpow_valid[s] || hpow[s] !== prev_hpow[s])) begin
        fail($sformatf("stream %0d: H powers changed while not taken", s));
      end
      hold_blk[s]  = blk_valid[s] && !blk_ready[s];
      hold_hpow[s] = hpow_valid[s] && !hpow_ready[s];
      prev_blk[s]  = blk[s];
      prev_hpow[s] = hpow[s];
    end
  end

  // Monitor: offer and take times, results
  always @(posedge clk_i) begin
    bit [127:0] e;
    longint     ec;
    if (verbose) begin
      $display("@%0d blk %b/%b f%0d%0d l%0d%0d hpow %b/%b lend %0d/%0d | hash %b lres %0d", cycle,
               blk_valid, blk_ready, blk[0].first, blk[1].first, blk[0].last, blk[1].last,
               hpow_valid, hpow_ready, lend_valid, lend_ready, hash_valid, lend_res_valid);
    end
    if (rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        jice_ghash_tb_hash hs;
        if (blk_valid[s]) begin
          hs = data_q[s][acc_hash[s]];
          if (hs.offered.size() == acc_blk[s]) hs.offered.push_back(cycle);
          if (blk_ready[s]) begin
            hs.accepted.push_back(cycle);
            n_blk[s]++;
            acc_blk[s]++;
            if (acc_blk[s] == hs.blocks.size()) begin
              acc_blk[s] = 0;
              acc_hash[s]++;
            end
          end else begin
            n_stall[s]++;
            if (strict[s]) n_strict_stall[s]++;
          end
        end
        if (hpow_valid[s]) begin
          hs = data_q[s][hpow_taken[s]];
          if (!hs.hpow_seen) begin
            hs.hpow_seen = 1'b1;
            hs.hpow_time = cycle;
          end
          if (hpow_ready[s]) hpow_taken[s]++;
        end
        if (hash_valid[s]) begin
          last_progress = cycle;
          if (n_hash[s] >= data_q[s].size()) begin
            fail($sformatf("stream %0d: hash %h without a data hash in flight", s, hash));
          end else begin
            hs = data_q[s][n_hash[s]];
            hs.result_time = cycle;
            if (hash !== hs.expected) begin
              fail($sformatf(
                   "stream %0d hash %0d (%0d blocks): got %h expected %h",
                   s,
                   n_hash[s],
                   hs.blocks.size(),
                   hash,
                   hs.expected
                   ));
            end
          end
          n_hash[s]++;
        end
      end
      if ($countones(hash_valid) > 1) fail("two hashes in one cycle");
      if (lend_valid) lend_busy_cyc[cycle] = 1'b1;
      if (lend_valid && lend_ready) n_lend++;
      if (lend_res_valid) begin
        last_progress = cycle;
        n_lend_res++;
        if (exp_lend[lend_res_id].size() == 0) begin
          fail($sformatf("lent result %h with ID %0d without a request", lend_res, lend_res_id));
        end else begin
          e  = exp_lend[lend_res_id].pop_front();
          ec = exp_lend_cyc[lend_res_id].pop_front();
          if (lend_res !== e) begin
            fail($sformatf("lent result ID %0d: got %h expected %h", lend_res_id, lend_res, e));
          end
          if (cycle != ec) begin
            fail(
              $sformatf(
              "lent result ID %0d at cycle %0d, expected %0d (slot + L + 1)", lend_res_id, cycle, ec
              ));
          end
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk_i) begin
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog, %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Drivers. Valid drops only before a gap, so that one time step never holds two nonblocking
  // writes of the same valid.
  task automatic drive_hpow(int unsigned s, int unsigned first, int unsigned last,
                            int unsigned max_gap);
    for (int unsigned k = first; k < last; k++) begin
      if (max_gap > 0 && $urandom_range(3, 0) == 0) begin
        hpow_valid[s] <= 1'b0;
        repeat ($urandom_range(max_gap, 1)) @(posedge clk_i);
      end
      hpow_valid[s] <= 1'b1;
      hpow[s]       <= data_q[s][k].hpow();
      @(posedge clk_i);
      while (!hpow_ready[s]) @(posedge clk_i);
    end
    hpow_valid[s] <= 1'b0;
  endtask

  task automatic drive_blk(int unsigned s, int unsigned first, int unsigned last,
                           int unsigned gap_pct, int unsigned max_gap);
    jice_ghash_tb_hash hs;
    for (int unsigned k = first; k < last; k++) begin
      hs = data_q[s][k];
      for (int unsigned i = 0; i < hs.blocks.size(); i++) begin
        if (gap_pct > 0 && $urandom_range(99, 0) < gap_pct) begin
          blk_valid[s] <= 1'b0;
          blk[s].data  <= {$urandom(), $urandom(), $urandom(), $urandom()};
          repeat ($urandom_range(max_gap, 1)) @(posedge clk_i);
        end
        blk_valid[s]  <= 1'b1;
        blk[s].data   <= hs.blocks[i];
        blk[s].first  <= (i == 0);
        blk[s].last   <= (i == hs.blocks.size() - 1);
        @(posedge clk_i);
        while (!blk_ready[s]) @(posedge clk_i);
      end
    end
    blk_valid[s] <= 1'b0;
  endtask

  // One lent slot, held until taken; the expected result is queued on the transfer
  task automatic lend_slot(bit [127:0] x, bit [127:0] h, bit raw, bit first, bit last, bit id,
                           bit has_result, bit [127:0] result);
    lend_valid <= 1'b1;
    lend.x     <= x;
    lend.h     <= h;
    lend.raw   <= raw;
    lend.first <= first;
    lend.last  <= last;
    lend_id    <= id;
    @(posedge clk_i);
    while (!lend_ready) @(posedge clk_i);
    // taken in the cycle the monitor samples at this edge (cycle has not advanced yet)
    if (has_result) begin
      exp_lend[id].push_back(result);
      exp_lend_cyc[id].push_back(cycle + MulStages + 1);
    end
  endtask

  task automatic lend_gap(int unsigned n);
    lend_valid <= 1'b0;
    lend.x     <= {$urandom(), $urandom(), $urandom(), $urandom()};
    repeat (n) @(posedge clk_i);
  endtask

  task automatic lend_raw(bit id);
    bit [127:0] x;
    bit [127:0] h;
    x = {$urandom(), $urandom(), $urandom(), $urandom()};
    h = {$urandom(), $urandom(), $urandom(), $urandom()};
    lend_slot(x, h, 1'b1, 1'b0, 1'b0, id, 1'b1, jice_ref_gf128::mul(x, h));
  endtask

  // An IV hash of n blocks on ID 0, raw multiplies (ID 1) between its blocks at random
  task automatic lend_iv(int unsigned n, int unsigned gap_pct);
    jice_ghash_tb_hash iv;
    iv = new(n, Lanes);
    for (int unsigned i = 0; i < n; i++) begin
      if ($urandom_range(99, 0) < gap_pct) lend_gap($urandom_range(3, 1));
      if ($urandom_range(3, 0) == 0) lend_raw(1'b1);
      lend_slot(iv.blocks[i], iv.h_of(i), 1'b0, i == 0, i == n - 1, 1'b0, i == n - 1, iv.expected);
    end
  endtask

  // Random lent traffic while the data drivers run: until lend_stop is set
  bit lend_stop;
  task automatic drive_lend(int unsigned max_gap);
    while (!lend_stop) begin
      lend_gap($urandom_range(max_gap, 1));
      if (lend_stop) break;
      case ($urandom_range(
        3, 0
      ))
        0, 1: lend_iv($urandom_range(3 * Lanes + 1, 1), 30);
        2: lend_raw(1'b1);
        default: lend_raw(exp_lend[0].size() == 0 ? 1'($urandom()) : 1'b1);
      endcase
    end
    lend_valid <= 1'b0;
  endtask

  function automatic bit all_done();
    for (int unsigned s = 0; s < Streams; s++) begin
      if (n_hash[s] < data_q[s].size()) return 1'b0;
    end
    return (exp_lend[0].size() == 0) && (exp_lend[1].size() == 0);
  endfunction

  // Wait until every hash and lent result is back
  task automatic drain();
    last_progress = cycle;
    while (!all_done()) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) begin
        $display("ERROR: %0d cycles without a result; hashes %0d/%0d and %0d/%0d, lent %0d/%0d",
                 StallLimit, n_hash[La], data_q[La].size(), n_hash[Inl], data_q[Inl].size(),
                 exp_lend[0].size(), exp_lend[1].size());
        $display("TEST FAILED");
        $finish;
      end
    end
    repeat (4) @(posedge clk_i);
    if (busy) fail("busy_o set with every result out");
    repeat (16) @(posedge clk_i);
  endtask

  // Specification schedule of the data blocks of one section: in stream order, a block leaves at
  // the earliest cycle when q - 1 later blocks of its hash or its hash's last block have been
  // offered, its H powers (first block) are offered, the stream's previous block has left and
  // the multiplier is free of a higher-priority slot; the hash is valid L cycles after its
  // last block left.
  bit inl_slot[longint];

  function automatic void check_schedule(int unsigned s, int unsigned first);
    longint prev;
    longint c;
    longint tail;
    prev = -1;
    for (int unsigned k = first; k < data_q[s].size(); k++) begin
      jice_ghash_tb_hash hs;
      int unsigned       n;
      hs = data_q[s][k];
      n  = hs.blocks.size();
      for (int unsigned i = 0; i < n; i++) begin
        int unsigned j;
        j = (i + Lanes - 1 < n - 1) ? i + Lanes - 1 : n - 1;
        c = hs.offered[j];
        if (i == 0 && hs.hpow_time > c) begin
          c = hs.hpow_time;
          n_hpow_late++;
        end
        if (c <= prev) c = prev + 1;
        if (s == La) begin
          while (inl_slot.exists(c) || lend_busy_cyc.exists(c)) c++;
        end else begin
          inl_slot[c] = 1'b1;
        end
        prev = c;
      end
      if (hs.result_time != prev + MulStages) begin
        fail($sformatf(
             "stream %0d hash %0d (%0d blocks): valid at %0d, schedule gives %0d",
             s,
             k,
             n,
             hs.result_time,
             prev + MulStages
             ));
      end
      tail = hs.result_time - hs.accepted[n-1];
      if (tail < tail_min[s]) tail_min[s] = tail;
      if (tail > tail_max[s]) tail_max[s] = tail;
    end
  endfunction

  // One section: data hashes of the given lengths on the streams named in mask, H powers with
  // random gaps up to hpow_gap, block gaps, lent traffic on or off
  task automatic section(string name, int unsigned lens[$], bit [Streams-1:0] mask,
                         int unsigned hpow_gap, int unsigned gap_pct, int unsigned max_gap,
                         bit lends, bit strict_i);
    int unsigned first   [Streams];
    int unsigned n0      [Streams];
    int unsigned s0      [Streams];
    for (int unsigned s = 0; s < Streams; s++) begin
      first[s] = data_q[s].size();
      n0[s]    = n_blk[s];
      s0[s]    = n_stall[s];
      if (mask[s]) begin
        foreach (lens[i]) begin
          jice_ghash_tb_hash hs;
          hs = new(lens[i], Lanes);
          data_q[s].push_back(hs);
        end
      end
    end
    // A stream alone, or the inline stream (priority), must never see ready low
    strict[La]  = strict_i && !mask[Inl] && !lends;
    strict[Inl] = strict_i;
    lend_stop   = 1'b0;
    inl_slot.delete();
    lend_busy_cyc.delete();
    fork
      if (mask[La]) drive_hpow(La, first[La], data_q[La].size(), hpow_gap);
      if (mask[Inl]) drive_hpow(Inl, first[Inl], data_q[Inl].size(), hpow_gap);
      begin
        fork
          if (mask[La]) drive_blk(La, first[La], data_q[La].size(), gap_pct, max_gap);
          if (mask[Inl]) drive_blk(Inl, first[Inl], data_q[Inl].size(), gap_pct, max_gap);
        join
        lend_stop = 1'b1;
      end
      if (lends) drive_lend(12);
    join
    strict[La]  = 1'b0;
    strict[Inl] = 1'b0;
    drain();
    check_schedule(Inl, first[Inl]);
    check_schedule(La, first[La]);
    $display("section %-28s streams %b%b: %0d hashes, blocks %0d/%0d, ready low %0d/%0d cycles",
             name, mask[1], mask[0], lens.size(), n_blk[La] - n0[La], n_blk[Inl] - n0[Inl],
             n_stall[La] - s0[La], n_stall[Inl] - s0[Inl]);
  endtask

  initial begin
    int unsigned seed;
    int unsigned nhash;
    int unsigned lens[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hashes=%d", nhash)) nhash = 300;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd1000 * nhash + 200000;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    $display("jice_ghash: config %s, q %0d, L %0d, seed %0d", ConfigName, Lanes, MulStages, seed);
    for (int unsigned s = 0; s < Streams; s++) begin
      blk_valid[s]      = 1'b0;
      blk[s]            = '0;
      hpow_valid[s]     = 1'b0;
      hpow[s]           = '0;
      hpow_taken[s]     = 0;
      acc_hash[s]       = 0;
      acc_blk[s]        = 0;
      n_hash[s]         = 0;
      n_blk[s]          = 0;
      n_stall[s]        = 0;
      strict[s]         = 1'b0;
      n_strict_stall[s] = 0;
      tail_min[s]       = 1 << 30;
      tail_max[s]       = 0;
    end
    lend_valid = 1'b0;
    lend       = '0;
    lend_id    = 1'b0;
    purge_on    = 1'b0;
    purge_force = 1'b0;
    test_en     = 1'b0;
    rst_ni      = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    // Lent slots alone: raw multiplies on both IDs, IV hashes of 1 to 3q + 1 blocks
    for (int unsigned i = 0; i < 8; i++) lend_raw(1'(i));
    lend_gap(1);
    for (int unsigned n = 1; n <= 3 * Lanes + 1; n++) lend_iv(n, 0);
    lend_gap(1);
    drain();

    // Every length residue mod q, with gaps, then back to back: each stream, then both
    lens.delete();
    for (int unsigned n = 1; n <= 3 * Lanes + 2; n++) lens.push_back(n);
    for (int unsigned r = 0; r < Lanes; r++) lens.push_back(8 * Lanes + r);
    section("residues with gaps", lens, 2'b01, 3, 30, 4, 1'b0, 1'b0);
    section("residues with gaps", lens, 2'b10, 3, 30, 4, 1'b0, 1'b0);
    section("residues with gaps", lens, 2'b11, 3, 30, 4, 1'b0, 1'b0);
    section("residues back to back", lens, 2'b01, 0, 0, 1, 1'b0, 1'b1);
    section("residues back to back", lens, 2'b10, 0, 0, 1, 1'b0, 1'b1);
    section("residues back to back", lens, 2'b11, 0, 0, 1, 1'b0, 1'b1);

    // Back-to-back hashes of any length: no bubble on a stream alone, none on the inline stream
    lens.delete();
    for (int unsigned i = 0; i < 40; i++) lens.push_back($urandom_range(3 * Lanes + 2, 1));
    section("back to back, no bubble", lens, 2'b01, 0, 0, 1, 1'b0, 1'b1);
    section("back to back, no bubble", lens, 2'b10, 0, 0, 1, 1'b0, 1'b1);
    section("back to back, both streams", lens, 2'b11, 0, 0, 1, 1'b0, 1'b1);
    section("inline with lent slots", lens, 2'b10, 0, 0, 1, 1'b1, 1'b1);

    // One-block hashes back to back
    lens.delete();
    for (int unsigned i = 0; i < 32; i++) lens.push_back(1);
    section("one-block hashes", lens, 2'b01, 0, 0, 1, 1'b0, 1'b1);
    section("one-block hashes", lens, 2'b11, 0, 0, 1, 1'b0, 1'b1);

    // Lent slots in the middle of long data hashes
    lens.delete();
    for (int unsigned i = 0; i < 12; i++) lens.push_back($urandom_range(60, 20));
    section("lent slots inside hashes", lens, 2'b01, 2, 10, 2, 1'b1, 1'b0);
    section("lent slots inside hashes", lens, 2'b11, 2, 10, 2, 1'b1, 1'b0);

    // Random mixtures: both streams interleaved block by block, late H powers, lent slots
    lens.delete();
    for (int unsigned i = 0; i < nhash; i++) begin
      lens.push_back($urandom_range(3) == 0 ? $urandom_range(4 * Lanes, 1) : $urandom_range(40, 1));
    end
    section("random gaps", lens, 2'b11, 4, 25, 5, 1'b0, 1'b0);
    section("random with lent slots", lens, 2'b11, 4, 25, 5, 1'b1, 1'b0);
    section("random, dense", lens, 2'b11, 1, 5, 2, 1'b1, 1'b0);

    // Key purge pulses under traffic (no result may change), then one with nothing in flight:
    // every power, accumulator, copy and result register is zero after it
    purge_on = 1'b1;
    section("random with key purges", lens, 2'b11, 2, 10, 3, 1'b1, 1'b0);
    purge_on = 1'b0;
    repeat (20) @(posedge clk_i);
    if (n_purge == 0) fail("no key purge pulse");
    // A few hashes without purges (a random pulse may have cleared everything), then idle with
    // their values still in the registers: test_en_i opens every gate, and the registers that
    // nothing loads take zero (test_en_i reaches each of their gates)
    lens.delete();
    for (int unsigned n = 1; n <= 2 * Lanes + 1; n++) lens.push_back(n);
    section("random before the scan check", lens, 2'b11, 2, 10, 3, 1'b1, 1'b0);
    repeat (20) @(posedge clk_i);
    if (count_h_regs_nonzero() == 0) fail("scan check: no register holds a value to clear");
    test_en = 1'b1;
    repeat (2) @(posedge clk_i);
    test_en = 1'b0;
    @(posedge clk_i);
    check_cleared("test_en_i with the unit idle");
    section("random after the scan check", lens, 2'b11, 2, 10, 3, 1'b1, 1'b0);
    repeat (20) @(posedge clk_i);
    if (count_h_regs_nonzero() == 0) fail("purge check: no register holds a value to clear");
    purge_force = 1'b1;
    @(posedge clk_i);
    purge_force = 1'b0;
    repeat (3) @(posedge clk_i);
    check_cleared("purge with the unit idle");

    for (int unsigned s = 0; s < Streams; s++) begin
      if (n_hash[s] != data_q[s].size()) begin
        fail($sformatf("stream %0d: %0d hashes out of %0d", s, n_hash[s], data_q[s].size()));
      end
      if (n_strict_stall[s] != 0) begin
        fail($sformatf(
             "stream %0d: %0d cycles of ready low where none is allowed", s, n_strict_stall[s]));
      end
      $display("jice_ghash: stream %0d: %0d hashes, %0d blocks, %0d cycles of ready low, tail", s,
               n_hash[s], n_blk[s], n_stall[s]);
      $display("  latency (last block taken -> hash valid) %0d..%0d cycles (q + L - 1 = %0d)",
               tail_min[s], tail_max[s], Lanes + MulStages - 1);
    end
    if (n_lend_res == 0) fail("no lent result");
    $display("jice_ghash: %0d lent slots, %0d lent results, %0d first blocks waited for H powers",
             n_lend, n_lend_res, n_hpow_late);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_ghash
