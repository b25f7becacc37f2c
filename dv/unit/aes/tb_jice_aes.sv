// Unit testbench of jice_aes in the configuration of the test (jice_tb_cfg_pkg: the DUT takes
// TbCfg; the testbench uses the specification's SpecAesUnrolled and SpecAesKeySizes, and the build
// fails when TbCfg differs from them).
//
// Directed: FIPS 197 appendix C for every built key size. Random: a new key and key size on
// every block (all built sizes; key bits unused by the size are random and must be ignored),
// random counter blocks, random in_active, random gaps and bursts, a reset in the middle of
// traffic. Checked against jice_ref_aes: out_block_o of active slots, out_meta_o of every slot,
// the order, the output count, no output without an input. The latency is measured on the first
// block and, for the unrolled pipeline, must stay constant. For the iterative unit the driver
// honours in_ready_o (valid and payload held until the transfer). A cycle watchdog ends the test.
// Plusargs: +seed=N, +blocks=N (random blocks), +max_cycles=N.
`include "jice_assert.svh"
module tb_jice_aes;

  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  localparam bit Unrolled = SpecAesUnrolled;
  localparam bit [2:0] KeySizes = SpecAesKeySizes;
  localparam int unsigned MetaWidth = 24;
  localparam longint unsigned StallLimit = 2000;  // cycles without output, blocks in flight

  typedef struct {
    logic [MetaWidth-1:0] meta;
    logic                 active;
    logic [127:0]         block;
    longint unsigned      cycle;
    jice_key_size_e       size;
  } exp_t;

  logic                 clk_i;
  logic                 rst_ni;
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

  jice_aes #(
    .Cfg      (TbCfg),
    .MetaWidth(MetaWidth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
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
          a = new(jice_ref_aes::key_used(in_op.key, in_op.key_size), in_op.key_size);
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
    a = new({128'h000102030405060708090a0b0c0d0e0f, 128'h0}, KEY_128);
    if (a.encrypt(128'h00112233445566778899aabbccddeeff) != 128'h69c4e0d86a7b0430d8cdb78070b4c55a)
      fail("model AES-128 known answer");
    a = new({192'h000102030405060708090a0b0c0d0e0f1011121314151617, 64'h0}, KEY_192);
    if (a.encrypt(128'h00112233445566778899aabbccddeeff) != 128'hdda97ca4864cdfe06eaf70a0ec0d7191)
      fail("model AES-192 known answer");
    a = new(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f, KEY_256);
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
    // mixed density and inactive slots
    random_phase(nblk / 4, 70, 60, 5);
    random_phase(nblk / 4, 95, 80, 2);
    random_phase(nblk - nblk / 4 * 3 - nblk / 20, 50, 50, 3);
    fips197();
    idle(1);

    // drain
    while (expq.size() > 0) @(posedge clk_i);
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
    $display("jice_aes: active blocks of AES-128/192/256: %0d/%0d/%0d, latency %0d..%0d cycles",
             n_size[0], n_size[1], n_size[2], lat_min, lat_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_aes
