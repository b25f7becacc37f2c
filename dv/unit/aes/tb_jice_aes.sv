// Unit testbench of jice_aes in the configuration of the test (jice_tb_cfg_pkg: the DUT takes
// TbCfg; the testbench uses the specification's SpecAesUnrolled and SpecAesKeySizes, and the build
// fails when TbCfg differs from them).
//
// Directed: FIPS 197 appendix C for every built key size. Random: a new key and key size on
// every block (all built sizes; key bits unused by the size are random and must be ignored),
// random counter blocks, random in_active, random gaps and bursts, a reset in the middle of
// traffic, key purge pulses at random during traffic and while idle, a phase with test_en_i set.
// Checked against jice_ref_aes: out_block_o of active slots, out_meta_o of every slot, the order,
// the output count, no output without an input. The latency is measured on the first block and,
// for the unrolled pipeline, must stay constant. For the iterative unit the driver honours
// in_ready_o (valid and payload held until the transfer). Stage banks (doc/aes.rst, "Key
// material"), probed by name after every edge: from the blocks in flight the testbench knows
// which stage each block occupies (the pipeline and the loop never stall) and whether it still
// needs its key; a bank that no such block loaded must be zero after a purge or with test_en_i
// set, and otherwise must hold its value (its clock gate stayed closed). A cycle watchdog ends
// the test. Plusargs: +seed=N, +blocks=N (random blocks), +max_cycles=N.
`include "jice_assert.svh"
module tb_jice_aes;

  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  localparam bit Unrolled = SpecAesUnrolled;
  localparam bit [2:0] KeySizes = SpecAesKeySizes;
  localparam int unsigned MetaWidth = 24;
  localparam longint unsigned StallLimit = 2000;  // cycles without output, blocks in flight
  // Rounds of the largest built key size (FIPS 197: Nr = 10, 12, 14) and stages probed
  localparam int unsigned NumRounds = KeySizes[2] ? 14 : KeySizes[1] ? 12 : 10;
  localparam int unsigned StagesPerRound = 4;
  localparam int unsigned NumStages = Unrolled ? StagesPerRound * NumRounds : StagesPerRound;
  localparam int unsigned BankWidth = 512;

  typedef struct {
    logic [MetaWidth-1:0] meta;
    logic                 active;
    logic [127:0]         block;
    longint unsigned      cycle;
    jice_key_size_e       size;
  } exp_t;

  logic                 clk_i;
  logic                 rst_ni;
  logic                 test_en;
  logic                 key_purge;
  logic                 in_valid;
  logic                 in_ready;
  logic                 in_active;
  jice_aes_op_t         in_op;
  logic [MetaWidth-1:0] in_meta;
  logic                 out_valid;
  logic [127:0]         out_block;
  logic [MetaWidth-1:0] out_meta;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")
  // Key-size codes that the test drives, typed from the specification (jice_ref_spec); these
  // names hide the RTL package's, and the build compares the two encodings (jice_ref_spec_check)
  localparam jice_key_size_e KEY_128 = jice_key_size_e'(jice_ref_spec::KEY_128);
  localparam jice_key_size_e KEY_192 = jice_key_size_e'(jice_ref_spec::KEY_192);
  localparam jice_key_size_e KEY_256 = jice_key_size_e'(jice_ref_spec::KEY_256);
  jice_ref_spec_check u_spec_check ();

  jice_aes #(
    .Cfg      (TbCfg),
    .MetaWidth(MetaWidth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en),
    .key_purge_i (key_purge),
    .in_valid_i  (in_valid),
    .in_ready_o  (in_ready),
    .in_active_i (in_active),
    .in_op_i     (in_op),
    .in_meta_i   (in_meta),
    .out_valid_o (out_valid),
    .out_block_o (out_block),
    .out_meta_o  (out_meta)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  exp_t            expq[$];
  int unsigned     errors = 0;
  int unsigned     n_in = 0;
  int unsigned     n_out = 0;
  int unsigned     n_active = 0;
  int unsigned     n_flushed = 0;       // slots in flight at the reset, never to come out
  int unsigned     n_backpressure = 0;  // cycles with in_valid high and in_ready low
  int unsigned     n_size[3];
  longint          latency = -1;
  longint          lat_min = -1;
  longint          lat_max = -1;
  longint unsigned last_out_cycle = 0;
  longint unsigned max_cycles;
  bit              in_reset = 1'b1;
  bit              verbose = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // With JICE_ASAP7_CELLS every bank clock gate is the platform's ICG cell (model in
  // dv/tech/asap7). The specification's count: 8 per round, less the last round's stage-4 key
  // bank in the unrolled pipeline (aes.rst, "Clock gates and register enables").
`ifdef JICE_ASAP7_CELLS
  string dut_scope;

  initial dut_scope = $sformatf("%m.u_dut");

  initial begin
    int unsigned n_icg;
    int unsigned n_exp;
    #1;
    n_exp = Unrolled ? 8 * NumRounds - 1 : 8;
    n_icg = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    $display("jice_aes: JICE_ASAP7_CELLS: %0d ICG cell models below u_dut (%0d expected)", n_icg,
             n_exp);
    if (n_icg != n_exp) fail("JICE_ASAP7_CELLS: ICG cell count differs from the specification");
  end
`endif

  // Concurrent checks of the input contract and the unrolled pipeline's ready
  if (Unrolled) begin : g_unrolled
    `JICE_ASSERT(InReadyUnrolled_A, in_ready)
  end
  `JICE_ASSERT(InHold_A, in_valid && !in_ready |=> in_valid && $stable({in_op, in_meta, in_active}))

  // Monitor: transfers in and outputs out, compared in order
  always @(posedge clk_i) begin
    exp_t e;
    longint lat;
    if (rst_ni && !in_reset) begin
      if (verbose && (out_valid || in_valid)) begin
        $display("@%0d in_valid %0d ready %0d active %0d meta %h | out_valid %0d meta %h", cycle,
                 in_valid, in_ready, in_active, in_meta, out_valid, out_meta);
      end
      if (out_valid) begin
        n_out++;
        last_out_cycle = cycle;
        if (expq.size() == 0) begin
          fail($sformatf("output without an input in flight (meta %h)", out_meta));
        end else begin
          e = expq.pop_front();
          lat = longint'(cycle - e.cycle);
          if (latency < 0) begin
            latency = lat;
            $display("latency measured on the first block: %0d cycles", lat);
          end
          if (lat_min < 0 || lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
          if (Unrolled && lat != latency) begin
            fail($sformatf("latency %0d, first block had %0d (meta %h)", lat, latency, e.meta));
          end
          if (out_meta !== e.meta) begin
            fail($sformatf("meta %h expected %h (order or meta path)", out_meta, e.meta));
          end
          if (e.active && out_block !== e.block) begin
            fail($sformatf(
                 "AES-%0d block %h expected %h (meta %h)",
                 e.size == KEY_128 ? 128 : e.size == KEY_192 ? 192 : 256,
                 out_block,
                 e.block,
                 e.meta
                 ));
          end
        end
      end
      if (in_valid && !in_ready) n_backpressure++;
      if (in_valid && in_ready) begin
        e.meta   = in_meta;
        e.active = in_active;
        e.size   = in_op.key_size;
        e.cycle  = cycle;
        e.block  = '0;
        if (in_active) begin
          jice_ref_aes a;
          a = new(jice_ref_aes::key_used(in_op.key, jice_ref_spec::key_size_e'(in_op.key_size)),
                  jice_ref_spec::key_size_e'(in_op.key_size));
          e.block = a.encrypt(in_op.ctr);
          if (verbose) begin
            $display("  model: AES with %0d rounds, key %h ctr %h -> %h", a.nr, in_op.key,
                     in_op.ctr, e.block);
          end
          n_active++;
          n_size[in_op.key_size]++;
        end
        expq.push_back(e);
        n_in++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage banks, probed by name (doc/aes.rst, "Key material"). Index k - 1 is stage k: in the
  // unrolled pipeline stage s of round r is k = 4 (r - 1) + s, in the iterative loop k = s.
  // ---------------------------------------------------------------------------------------------
  logic [BankWidth-1:0] probe_data[NumStages];
  logic [BankWidth-1:0] probe_key [NumStages];

  if (Unrolled) begin : g_probe_unrolled
    for (genvar r = 1; r <= NumRounds; r++) begin : g_round
      `define TB_AES_ROUND u_dut.g_unrolled.u_aes.g_round[r].u_round
      assign probe_data[4*(r-1)+0] = BankWidth'(`TB_AES_ROUND.s1_data_q);
      assign probe_data[4*(r-1)+1] = BankWidth'(`TB_AES_ROUND.s2_data_q);
      assign probe_data[4*(r-1)+2] = BankWidth'(`TB_AES_ROUND.s3_data_q);
      assign probe_data[4*(r-1)+3] = BankWidth'(`TB_AES_ROUND.s4_data_q);
      assign probe_key[4*(r-1)+0] = BankWidth'({`TB_AES_ROUND.s1_key_sbox_q,
                                                `TB_AES_ROUND.s1_key_win_q});
      assign probe_key[4*(r-1)+1] = BankWidth'({`TB_AES_ROUND.s2_key_sbox_q,
                                                `TB_AES_ROUND.s2_key_win_q});
      assign probe_key[4*(r-1)+2] = BankWidth'({`TB_AES_ROUND.s3_sub_word_q,
                                                `TB_AES_ROUND.s3_key_win_q});
      assign probe_key[4*(r-1)+3] = BankWidth'({`TB_AES_ROUND.s4_sub_word_in_q,
                                                `TB_AES_ROUND.s4_key_win_q});
      `undef TB_AES_ROUND
    end
  end else begin : g_probe_iterative
    `define TB_AES_ROUND u_dut.g_iterative.u_aes.u_round
    assign probe_data[0] = BankWidth'(`TB_AES_ROUND.s1_data_q);
    assign probe_data[1] = BankWidth'(`TB_AES_ROUND.s2_data_q);
    assign probe_data[2] = BankWidth'(`TB_AES_ROUND.s3_data_q);
    assign probe_data[3] = BankWidth'(`TB_AES_ROUND.s4_data_q);
    assign probe_key[0] = BankWidth'({`TB_AES_ROUND.s1_key_sbox_q, `TB_AES_ROUND.s1_key_win_q});
    assign probe_key[1] = BankWidth'({`TB_AES_ROUND.s2_key_sbox_q, `TB_AES_ROUND.s2_key_win_q});
    assign probe_key[2] = BankWidth'({`TB_AES_ROUND.s3_sub_word_q, `TB_AES_ROUND.s3_key_win_q});
    assign probe_key[3] = BankWidth'({`TB_AES_ROUND.s4_sub_word_in_q,
                                      `TB_AES_ROUND.s4_key_win_q});
    `undef TB_AES_ROUND
  end

  // Key purge pulses at random, purge_per_mille per 1,000 cycles in the phases that set it
  int unsigned purge_per_mille = 0;
  always @(posedge clk_i) begin
    key_purge <= rst_ni && !in_reset && ($urandom_range(999, 0) < purge_per_mille);
  end

  // Purge and test enable as the last edge sampled them
  bit          purge_edge = 1'b0;
  bit          test_en_edge = 1'b0;
  bit          snap_valid = 1'b0;
  logic [BankWidth-1:0] snap_data[NumStages];
  logic [BankWidth-1:0] snap_key [NumStages];
  int unsigned n_purge = 0;        // purge edges checked
  int unsigned n_purge_busy = 0;   // ... with a loaded bank beside a bank that had to be zero
  int unsigned n_purge_idle = 0;   // ... with no block in flight
  int unsigned n_zero = 0;         // bank checks: zero after a purge or with test_en_i
  int unsigned n_held = 0;         // bank checks: value held by a closed gate
  int unsigned n_test_en = 0;      // edges checked with test_en_i set

  always @(posedge clk_i) begin
    purge_edge   <= key_purge;
    test_en_edge <= test_en;
  end

  function automatic int unsigned rounds_of(jice_key_size_e size);
    return (size == KEY_128) ? 10 : (size == KEY_192) ? 12 : 14;
  endfunction

  // One bank after an edge: a bank that no block in flight loaded at that edge is zero after a
  // purge or with test_en_i set (gate open, nothing loaded: cleared), else it holds its value.
  function automatic void check_bank(string kind, int unsigned k, logic [BankWidth-1:0] value,
                                     logic [BankWidth-1:0] snap, bit loaded);
    if (loaded) return;
    if (purge_edge || test_en_edge) begin
      n_zero++;
      if (value != '0) begin
        fail($sformatf(
             "%s bank of stage %0d not cleared (purge %0d, test_en %0d): %h",
             kind,
             k + 1,
             purge_edge,
             test_en_edge,
             value
             ));
      end
    end else if (snap_valid) begin
      n_held++;
      if (value != snap) begin
        fail($sformatf("%s bank of stage %0d changed with no block loading it", kind, k + 1));
      end
    end
  endfunction

  // After every edge: which banks did a block in flight load? A block that entered d cycles ago
  // is in stage d (unrolled) or loop stage (d - 1) mod 4 + 1 (iterative), in its round
  // (d - 1) / 4 + 1; it loads the data bank when active, the key bank when active and its
  // round is a key round (stages 1 to 3: round <= Nr; stage 4: round < Nr).
  always @(negedge clk_i) begin
    bit loaded_data[NumStages];
    bit loaded_key [NumStages];
    int unsigned n_loaded;
    int unsigned n_free;
    if (!rst_ni || in_reset) begin
      snap_valid = 1'b0;
    end else begin
      foreach (loaded_data[k]) begin
        loaded_data[k] = 1'b0;
        loaded_key[k]  = 1'b0;
      end
      foreach (expq[i]) begin
        longint unsigned d;
        int unsigned     k;
        int unsigned     rnd;
        int unsigned     st;
        d = cycle - expq[i].cycle;
        if (d < 1 || (Unrolled && d > NumStages)) begin
          fail($sformatf("block %h of cycle %0d out of the pipeline", expq[i].meta, expq[i].cycle));
          continue;
        end
        st  = int'((d - 1) % StagesPerRound) + 1;
        rnd = int'((d - 1) / StagesPerRound) + 1;
        k   = Unrolled ? int'(d) - 1 : st - 1;
        if (expq[i].active) begin
          loaded_data[k] = 1'b1;
          if ((st < 4 && rnd <= rounds_of(expq[i].size)) || rnd < rounds_of(expq[i].size)) begin
            loaded_key[k] = 1'b1;
          end
        end
      end
      n_loaded = 0;
      n_free   = 0;
      for (int unsigned k = 0; k < NumStages; k++) begin
        n_loaded += 32'(loaded_data[k]) + 32'(loaded_key[k]);
        n_free += 2 - 32'(loaded_data[k]) - 32'(loaded_key[k]);
        check_bank("data", k, probe_data[k], snap_data[k], loaded_data[k]);
        check_bank("key", k, probe_key[k], snap_key[k], loaded_key[k]);
        snap_data[k] = probe_data[k];
        snap_key[k]  = probe_key[k];
      end
      snap_valid = 1'b1;
      if (purge_edge) begin
        n_purge++;
        if (n_loaded > 0 && n_free > 0) n_purge_busy++;
        if (expq.size() == 0) n_purge_idle++;
      end
      if (test_en_edge) n_test_en++;
    end
  end

  // Watchdog: total cycles and stalls with blocks in flight
  always @(posedge clk_i) begin
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog, %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (rst_ni && !in_reset && expq.size() > 0 && cycle - last_out_cycle > StallLimit
        && cycle - expq[0].cycle > StallLimit) begin
      $display("ERROR: no output for %0d cycles with %0d blocks in flight", StallLimit,
               expq.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic jice_key_size_e rand_size();
    jice_key_size_e s;
    do begin
      s = jice_key_size_e'($urandom_range(2, 0));
    end while (!KeySizes[s]);
    return s;
  endfunction

  function automatic logic [255:0] rand_256();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // Present one slot and hold it until the transfer
  task automatic send(logic active, logic [127:0] ctr, logic [255:0] key, jice_key_size_e size,
                      logic [MetaWidth-1:0] meta);
    in_valid        <= 1'b1;
    in_active       <= active;
    in_op.ctr       <= ctr;
    in_op.key       <= key;
    in_op.key_size  <= size;
    in_meta         <= meta;
    @(posedge clk_i);
    while (!in_ready) @(posedge clk_i);
  endtask

  // Idle cycles: valid low, random payload (it must not matter). The only place valid drops,
  // so that one time step never holds two nonblocking writes of in_valid.
  task automatic idle(int unsigned n);
    in_valid  <= 1'b0;
    in_active <= 1'($urandom());
    in_op.ctr <= {$urandom(), $urandom(), $urandom(), $urandom()};
    in_meta   <= MetaWidth'($urandom());
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset(int unsigned n);
    in_reset = 1'b1;
    rst_ni <= 1'b0;
    idle(n);
    n_flushed += expq.size();
    expq.delete();
    rst_ni <= 1'b1;
    @(posedge clk_i);
    in_reset = 1'b0;
    last_out_cycle = cycle;
  endtask

  // One purge pulse with no block in flight (the random pulses are off here)
  task automatic key_purge_while_idle();
    @(negedge clk_i);
    force key_purge = 1'b1;
    @(negedge clk_i);
    release key_purge;
  endtask

  // FIPS 197 appendix C: plaintext 00112233..ff, key 000102..
  task automatic fips197();
    logic [255:0] k;
    k = 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f;
    if (KeySizes[0])
      send(1'b1, 128'h00112233445566778899aabbccddeeff, {k[255:128], 128'h0}, KEY_128, 24'hc00001);
    if (KeySizes[1])
      send(1'b1, 128'h00112233445566778899aabbccddeeff, {k[255:64], 64'h0}, KEY_192, 24'hc00002);
    if (KeySizes[2]) send(1'b1, 128'h00112233445566778899aabbccddeeff, k, KEY_256, 24'hc00003);
  endtask

  // Known-answer check of the model itself, so a model fault cannot hide a design fault
  function automatic void model_kat();
    jice_ref_aes a;
    a = new({128'h000102030405060708090a0b0c0d0e0f, 128'h0}, jice_ref_spec::KEY_128);
    if (a.encrypt(128'h00112233445566778899aabbccddeeff) != 128'h69c4e0d86a7b0430d8cdb78070b4c55a)
      fail("model AES-128 known answer");
    a = new({192'h000102030405060708090a0b0c0d0e0f1011121314151617, 64'h0}, jice_ref_spec::KEY_192);
    if (a.encrypt(128'h00112233445566778899aabbccddeeff) != 128'hdda97ca4864cdfe06eaf70a0ec0d7191)
      fail("model AES-192 known answer");
    a = new(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f,
            jice_ref_spec::KEY_256);
    if (a.encrypt(128'h00112233445566778899aabbccddeeff) != 128'h8ea2b7ca516745bfeafc49904b496089)
      fail("model AES-256 known answer");
  endfunction

  // Random blocks in phases of different input density
  task automatic random_phase(int unsigned nblk, int unsigned pct_valid, int unsigned pct_active,
                              int unsigned max_gap);
    for (int unsigned i = 0; i < nblk; i++) begin
      if ($urandom_range(99, 0) >= pct_valid) idle($urandom_range(max_gap, 1));
      send($urandom_range(99, 0) < pct_active, {$urandom(), $urandom(), $urandom(), $urandom()},
           rand_256(), rand_size(), MetaWidth'(n_in + 24'h100000));
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned nblk;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", nblk)) nblk = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd20 * nblk + 200000;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    $display("jice_aes: config %s, Unrolled %0d, KeySizes %b, seed %0d, %0d blocks", ConfigName,
             Unrolled, KeySizes, seed, nblk);
    model_kat();
    in_valid  = 1'b0;
    in_active = 1'b0;
    test_en   = 1'b0;
    key_purge = 1'b0;
    in_op     = '0;
    in_meta   = '0;
    rst_ni    = 1'b0;
    idle(5);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    in_reset = 1'b0;
    idle(3);

    fips197();
    idle(100);
    // back to back, every slot active
    random_phase(nblk / 4, 100, 100, 1);
    // sparse inputs, long gaps
    random_phase(nblk / 20, 10, 90, 40);
    // reset while blocks are in flight: they must not come out
    random_phase(40, 100, 100, 1);
    do_reset(4);
    idle(100);
    // mixed density and inactive slots, key purge pulses among the blocks
    purge_per_mille = 30;
    random_phase(nblk / 4, 70, 60, 5);
    random_phase(nblk / 4, 95, 80, 2);
    // the clock gates forced open: the banks no block loads are cleared on every edge
    test_en <= 1'b1;
    random_phase(nblk / 20, 80, 70, 3);
    test_en <= 1'b0;
    random_phase(nblk - nblk / 4 * 3 - nblk / 20 * 2, 50, 50, 3);
    purge_per_mille = 0;
    fips197();
    idle(1);

    // drain, then a purge of the idle unit: every bank must be zero
    while (expq.size() > 0) @(posedge clk_i);
    idle(20);
    key_purge_while_idle();
    idle(200);
    if (n_in != n_out + n_flushed) begin
      fail($sformatf("%0d inputs, %0d outputs, %0d dropped by the reset", n_in, n_out, n_flushed));
    end
    foreach (n_size[s]) begin
      if (KeySizes[s] && n_size[s] == 0) fail($sformatf("no block of key size %0d", s));
    end
    $display("jice_aes: %0d slots in, %0d out, %0d dropped by the reset, %0d active", n_in, n_out,
             n_flushed, n_active);
    $display("jice_aes: %0d cycles of in_ready_o low with a slot waiting", n_backpressure);
    if (!Unrolled && n_backpressure == 0) fail("the iterative unit never held back an input");
    $display("jice_aes: %0d purge edges checked (%0d with blocks in flight, %0d idle), %0d edges",
             n_purge, n_purge_busy, n_purge_idle, n_test_en, " with test_en_i");
    $display("jice_aes: bank checks: %0d zero after a purge or with test_en_i, %0d held", n_zero,
             n_held);
    if (n_purge_busy == 0 || n_purge_idle == 0 || n_test_en == 0 || n_zero == 0 ||
        n_held == 0) begin
      fail("the run missed a purge in traffic, a purge while idle, the test enable or held banks");
    end
    $display("jice_aes: active blocks of AES-128/192/256: %0d/%0d/%0d, latency %0d..%0d cycles",
             n_size[0], n_size[1], n_size[2], lat_min, lat_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_aes
