// Unit testbench of jice_ghash in the configuration it is built with (q = GhashLanes lanes,
// L = GhashMulStages multiplier stages).
//
// Sections: hashes of every length residue mod q (1 to 3q + 2 blocks and longer); back-to-back
// hashes (the next first block right after the previous last) of L + 2 blocks or more, which
// must see no ready low; one-block hashes back to back; random gaps; lent slots (raw multiplies
// and IV hashes) injected in the middle of data hashes; a random mixture. The sender gives each
// block pow = min(q, blocks left) and, once per data hash and before its first block, the powers
// H^1..H^q; an IV hash gives each block its multiplier H^pow in the lent slot. Expected values
// come from the reference model: the sequential GHASH of the blocks and the product x * h.
// Checked: hash values, order and count; lent results by ID, in order per ID, and count; no
// result without a request; the handshake contracts and the priority of lent slots (concurrent
// assertions). A cycle watchdog and a stall watchdog end the test.
// Plusargs: +seed=N, +hashes=N (hashes of the random sections), +max_cycles=N.
module tb_jice_ghash;

  `include "jice_assert.svh"

  import jice_pkg::*;
  import jice_cfg_pkg::*;
  import jice_ref_pkg::*;
  import jice_ghash_tb_pkg::*;

  localparam int unsigned Lanes = GhashLanes;
  localparam int unsigned MulStages = GhashMulStages;
  localparam longint unsigned StallLimit = 500;

  logic                clk_i;
  logic                rst_ni;
  logic                blk_valid;
  logic                blk_ready;
  logic [127:0]        blk;
  logic [PowWidth-1:0] blk_pow;
  logic                blk_first;
  logic                blk_last;
  logic                hpow_valid;
  logic                hpow_ready;
  jice_hpow_t          hpow;
  logic                lend_valid;
  logic                lend_ready;
  jice_ghlend_t        lend;
  logic                lend_id;
  logic                hash_valid;
  logic [127:0]        hash;
  logic                lend_res_valid;
  logic [127:0]        lend_res;
  logic                lend_res_id;

  jice_ghash #(
    .Lanes    (Lanes),
    .MulStages(MulStages)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .blk_valid_i      (blk_valid),
    .blk_ready_o      (blk_ready),
    .blk_i            (blk),
    .blk_pow_i        (blk_pow),
    .blk_first_i      (blk_first),
    .blk_last_i       (blk_last),
    .hpow_valid_i     (hpow_valid),
    .hpow_ready_o     (hpow_ready),
    .hpow_i           (hpow),
    .lend_valid_i     (lend_valid),
    .lend_ready_o     (lend_ready),
    .lend_i           (lend),
    .lend_id_i        (lend_id),
    .hash_valid_o     (hash_valid),
    .hash_o           (hash),
    .lend_res_valid_o (lend_res_valid),
    .lend_res_o       (lend_res),
    .lend_res_id_o    (lend_res_id)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Stimulus and expectations
  jice_ghash_tb_hash data_q[$];      // data hashes in issue order
  int unsigned       hpow_acc = 0;   // H-power words accepted
  int unsigned       hpow_shown = 0; // H-power words presented (valid high)
  int unsigned       n_first = 0;    // first blocks accepted
  int unsigned       n_hash = 0;     // hash results seen
  bit [127:0]        exp_lend[2][$]; // expected lent results per ID, in request order
  int unsigned       errors = 0;
  int unsigned       n_blk = 0;
  int unsigned       n_lend = 0;
  int unsigned       n_lend_res = 0;
  int unsigned       n_blk_stall = 0;     // cycles with blk_valid high and blk_ready low
  int unsigned       n_hpow_wait = 0;     // cycles the block driver waited for its H powers
  bit                strict = 1'b0;       // section that must see no blk_ready low
  int unsigned       n_strict_stall = 0;
  longint unsigned   last_progress = 0;
  longint unsigned   max_cycles;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // Handshake contracts of the testbench's own drivers, and the priority of lent slots
  `JICE_ASSERT(BlkHold_A, blk_valid && !blk_ready |=> blk_valid && $stable
                          ({blk, blk_pow, blk_first, blk_last}))
  `JICE_ASSERT(HpowHold_A, hpow_valid && !hpow_ready |=> hpow_valid && $stable(hpow))
  `JICE_ASSERT(LendHold_A, lend_valid && !lend_ready |=> lend_valid && $stable({lend, lend_id}))
  `JICE_ASSERT(LendPriority_A, blk_valid && blk_ready && lend_valid |-> lend_ready)
  `JICE_ASSERT(PowRange_A, blk_valid |-> 32'(blk_pow) >= 1 && 32'(blk_pow) <= Lanes)

  bit verbose = 1'b0;

  // Monitor
  always @(posedge clk_i) begin
    bit [127:0] e;
    if (verbose && (blk_valid || lend_valid || hpow_valid || hash_valid || lend_res_valid)) begin
      $display("@%0d blk %0d/%0d pow %0d f%0d l%0d | hpow %0d/%0d", cycle, blk_valid, blk_ready,
               blk_pow, blk_first, blk_last, hpow_valid, hpow_ready);
      $display("    lend %0d/%0d raw %0d f%0d l%0d id %0d | hash %0d | lres %0d id %0d",
               lend_valid, lend_ready, lend.raw, lend.first, lend.last, lend_id, hash_valid,
               lend_res_valid, lend_res_id);
    end
    if (rst_ni) begin
      if (blk_valid && blk_ready) begin
        n_blk++;
        if (blk_first) begin
          // H powers of this hash taken on this edge or earlier
          if (hpow_acc + (hpow_valid && hpow_ready ? 1 : 0) <= n_first) begin
            fail($sformatf("first block of hash %0d taken before its H powers", n_first));
          end
          n_first++;
        end
      end
      if (blk_valid && !blk_ready) begin
        n_blk_stall++;
        if (strict) n_strict_stall++;
      end
      if (lend_valid && lend_ready) n_lend++;
      if (hash_valid) begin
        last_progress = cycle;
        if (n_hash >= data_q.size()) begin
          fail($sformatf("hash %h without a data hash in flight", hash));
        end else if (hash !== data_q[n_hash].expected) begin
          fail($sformatf(
               "data hash %0d (%0d blocks): got %h expected %h",
               n_hash,
               data_q[n_hash].blocks.size(),
               hash,
               data_q[n_hash].expected
               ));
        end
        n_hash++;
      end
      if (lend_res_valid) begin
        last_progress = cycle;
        n_lend_res++;
        if (exp_lend[lend_res_id].size() == 0) begin
          fail($sformatf("lent result %h with ID %0d without a request", lend_res, lend_res_id));
        end else begin
          e = exp_lend[lend_res_id].pop_front();
          if (lend_res !== e) begin
            fail($sformatf("lent result ID %0d: got %h expected %h", lend_res_id, lend_res, e));
          end
        end
      end
    end
  end

  // Watchdogs
  always @(posedge clk_i) begin
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog, %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Drivers. Valid drops only before a gap, so that one time step never holds two nonblocking
  // writes of the same valid.
  task automatic drive_hpow(int unsigned first, int unsigned last, int unsigned max_gap);
    for (int unsigned k = first; k < last; k++) begin
      if (max_gap > 0 && $urandom_range(3, 0) == 0) begin
        hpow_valid <= 1'b0;
        repeat ($urandom_range(max_gap, 1)) @(posedge clk_i);
      end
      hpow_valid <= 1'b1;
      hpow       <= data_q[k].hpow();
      hpow_shown = k + 1;
      @(posedge clk_i);
      while (!hpow_ready) @(posedge clk_i);
      hpow_acc = k + 1;
    end
    hpow_valid <= 1'b0;
  endtask

  task automatic drive_blk(int unsigned first, int unsigned last, int unsigned gap_pct,
                           int unsigned max_gap);
    jice_ghash_tb_hash hs;
    for (int unsigned k = first; k < last; k++) begin
      hs = data_q[k];
      for (int unsigned i = 0; i < hs.blocks.size(); i++) begin
        if (gap_pct > 0 && $urandom_range(99, 0) < gap_pct) begin
          blk_valid <= 1'b0;
          blk       <= {$urandom(), $urandom(), $urandom(), $urandom()};
          repeat ($urandom_range(max_gap, 1)) @(posedge clk_i);
        end
        // the first block goes out once its H powers are presented: the unit may take both
        // on the same edge ("no later than the first item")
        if (i == 0 && hpow_shown <= k) begin
          blk_valid <= 1'b0;
          while (hpow_shown <= k) begin
            n_hpow_wait++;
            @(posedge clk_i);
          end
        end
        blk_valid <= 1'b1;
        blk       <= hs.blocks[i];
        blk_pow   <= PowWidth'(hs.pow_of(i));
        blk_first <= (i == 0);
        blk_last  <= (i == hs.blocks.size() - 1);
        @(posedge clk_i);
        while (!blk_ready) @(posedge clk_i);
      end
    end
    blk_valid <= 1'b0;
  endtask

  // One lent slot, held until taken; the expected result is queued on the transfer
  task automatic lend_slot(bit [127:0] x, bit [127:0] h, bit raw, bit first, bit last, bit id,
                           bit has_result, bit [127:0] result);
    lend_valid  <= 1'b1;
    lend.x      <= x;
    lend.h      <= h;
    lend.raw    <= raw;
    lend.first  <= first;
    lend.last   <= last;
    lend_id     <= id;
    @(posedge clk_i);
    while (!lend_ready) @(posedge clk_i);
    if (has_result) exp_lend[id].push_back(result);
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

  // Random lent traffic while the data drivers run: until stop is set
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

  // Wait until every hash and lent result is back
  task automatic drain();
    last_progress = cycle;
    while (n_hash < data_q.size() || exp_lend[0].size() > 0 || exp_lend[1].size() > 0) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) begin
        $display("ERROR: %0d cycles without a result; %0d of %0d hashes, %0d/%0d lent pending",
                 StallLimit, n_hash, data_q.size(), exp_lend[0].size(), exp_lend[1].size());
        $display("TEST FAILED");
        $finish;
      end
    end
    repeat (20) @(posedge clk_i);
  endtask

  // One section: data hashes of the given lengths, H powers early or just in time, block gaps,
  // lent traffic on or off
  task automatic section(string name, int unsigned lens[$], int unsigned hpow_gap,
                         int unsigned gap_pct, int unsigned max_gap, bit lends, bit strict_i);
    int unsigned first;
    int unsigned n0;
    int unsigned s0;
    first = data_q.size();
    n0 = n_blk;
    s0 = n_blk_stall;
    foreach (lens[i]) begin
      jice_ghash_tb_hash hs;
      hs = new(lens[i], Lanes);
      data_q.push_back(hs);
    end
    strict    = strict_i;
    lend_stop = 1'b0;
    fork
      drive_hpow(first, data_q.size(), hpow_gap);
      begin
        drive_blk(first, data_q.size(), gap_pct, max_gap);
        lend_stop = 1'b1;
      end
      if (lends) drive_lend(12);
    join
    strict = 1'b0;
    drain();
    $display("section %-28s %4d hashes, %6d blocks, %5d cycles of blk_ready low", name,
             lens.size(), n_blk - n0, n_blk_stall - s0);
  endtask

  initial begin
    int unsigned seed;
    int unsigned nhash;
    int unsigned lens[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hashes=%d", nhash)) nhash = 300;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd400 * nhash + 100000;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    $display("jice_ghash: config %s, q %0d, L %0d, seed %0d", ConfigName, Lanes, MulStages, seed);
    blk_valid  = 1'b0;
    blk        = '0;
    blk_pow    = '0;
    blk_first  = 1'b0;
    blk_last   = 1'b0;
    hpow_valid = 1'b0;
    hpow       = '0;
    lend_valid = 1'b0;
    lend       = '0;
    lend_id    = 1'b0;
    rst_ni     = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    // Lent slots alone: raw multiplies on both IDs, IV hashes of 1 to 3q + 1 blocks
    for (int unsigned i = 0; i < 8; i++) lend_raw(1'(i));
    lend_gap(1);
    for (int unsigned n = 1; n <= 3 * Lanes + 1; n++) lend_iv(n, 0);
    lend_gap(1);
    drain();

    // Every length residue mod q, with gaps, then back to back
    lens.delete();
    for (int unsigned n = 1; n <= 3 * Lanes + 2; n++) lens.push_back(n);
    for (int unsigned r = 0; r < Lanes; r++) lens.push_back(8 * Lanes + r);
    section("residues with gaps", lens, 3, 30, 4, 1'b0, 1'b0);
    section("residues back to back", lens, 0, 0, 1, 1'b0, 1'b0);

    // Back-to-back hashes of L + 2 blocks or more: no bubble allowed
    lens.delete();
    for (int unsigned i = 0; i < 24; i++)
    lens.push_back($urandom_range(3 * Lanes + 2, MulStages + 2));
    section("back to back, no bubble", lens, 0, 0, 1, 1'b0, 1'b1);
    if (n_strict_stall != 0) begin
      fail($sformatf("%0d cycles of blk_ready low between back-to-back hashes", n_strict_stall));
    end

    // One-block hashes back to back
    lens.delete();
    for (int unsigned i = 0; i < 32; i++) lens.push_back(1);
    section("one-block hashes", lens, 0, 0, 1, 1'b0, 1'b0);

    // Lent slots in the middle of long data hashes
    lens.delete();
    for (int unsigned i = 0; i < 12; i++) lens.push_back($urandom_range(60, 20));
    section("lent slots inside hashes", lens, 2, 10, 2, 1'b1, 1'b0);

    // Random mixture
    lens.delete();
    for (int unsigned i = 0; i < nhash; i++) begin
      lens.push_back($urandom_range(3) == 0 ? $urandom_range(4 * Lanes, 1) : $urandom_range(40, 1));
    end
    section("random gaps", lens, 4, 25, 5, 1'b0, 1'b0);
    section("random with lent slots", lens, 4, 25, 5, 1'b1, 1'b0);

    if (n_hash != data_q.size()) fail($sformatf("%0d hashes out of %0d", n_hash, data_q.size()));
    if (n_lend_res == 0) fail("no lent result");
    $display("jice_ghash: %0d hashes, %0d blocks, %0d lent slots, %0d lent results", n_hash, n_blk,
             n_lend, n_lend_res);
    $display("jice_ghash: %0d cycles the driver waited for H powers, %0d cycles of blk_ready low",
             n_hpow_wait, n_blk_stall);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_ghash
