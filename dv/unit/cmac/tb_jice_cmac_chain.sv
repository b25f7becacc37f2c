// Unit testbench of jice_cmac_chain with the AES pipeline of the test's configuration (TbCfg).
//
// The testbench acts as formatter and AES admission. Formatter: SP 800-38B written here from the
// standard (section 6.1: L = E(K, 0^128), K1, K2 by the doubling with R_128 = 0x87; section 6.2:
// last block XOR K1 when complete, else padded 10* and XOR K2; an empty message is one padded
// block), with the reference model's AES (jice_ref_aes). Each job draws a key and a built key
// size, a message and a free job tag; its blocks go out as ITEM_CMAC items, contiguous or
// interleaved with up to eight other messages, with random gaps; the driver holds a refused
// item. Admission: random filler slots (inactive, marked in the AES meta) take the AES input
// ahead of the chain's request, as inline items would. Expected MAC: the whole CMAC computed by
// the testbench from the message bytes (C_i chained over all blocks), checked on each mac_valid_o
// by job tag. Directed: the SP 800-38B appendix D examples for every built key size (typed in,
// also checked against the testbench's own algorithm). Measured (printed): one 4 KiB message
// alone (cycles per block, LA + 1 at zonal-gateway required), eight 4 KiB messages interleaved
// and sent whole in turn (blocks per LA + 1 cycles; at least 7.5 and 6.5), 16-byte and 64-byte
// AES-256 messages back to back (cycles per job). Every job must end with one MAC; busy_o low at
// the end; the pool's fast path (unrolled), link read from the link write and, body-controller,
// free FIFO bypass each taken. Watchdog on every wait.
// Plusargs: +seed=N, +jobs=N (random jobs), +max_cycles=N.
`include "jice_assert.svh"
module tb_jice_cmac_chain;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;
  import jice_cmac_pkg::*;

  `JICE_CFG_TYPEDEFS(TbCfg)

  localparam int unsigned NumRounds = SpecAesKeySizes[2] ? 14 : SpecAesKeySizes[1] ? 12 : 10;
  localparam int unsigned AesLatency = 4 * NumRounds;  // AES pipeline specification
  localparam int unsigned BlockTime = AesLatency + 1;  // CMAC chaining unit, "Latency"
  localparam int unsigned JobTagWidth = jice_job_tag_width(TbCfg);
  localparam int unsigned NumTags = SpecMaxJobs;
  localparam int unsigned MetaWidth = CmacMetaWidth + 1;  // top bit: a filler slot
  localparam longint unsigned StallLimit = 20000;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")

  typedef struct {
    bit [127:0]     mac;
    int unsigned    nbytes;
    jice_key_size_e size;
    longint unsigned start;
  } exp_t;

  logic                   clk_i;
  logic                   rst_ni;
  logic                   in_valid;
  logic                   in_ready;
  jice_item_t             in_item;
  jice_aes_op_t           in_op;
  logic                   aes_valid;
  logic                   aes_ready;
  jice_aes_op_t           aes_op;
  jice_cmac_meta_t        aes_meta;
  logic                   ret_valid;
  logic                   mac_valid;
  logic [JobTagWidth-1:0] mac_job;
  logic [127:0]           mac;
  logic                   busy;
  // AES and admission model
  logic                   a_in_valid;
  logic                   a_in_ready;
  logic                   a_in_active;
  jice_aes_op_t           a_in_op;
  logic [MetaWidth-1:0]   a_in_meta;
  logic                   a_out_valid;
  logic [127:0]           a_out_block;
  logic [MetaWidth-1:0]   a_out_meta;
  logic                   fill_want;

  jice_cmac_chain #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_item_i  (in_item),
    .in_aes_op_i(in_op),
    .aes_valid_o(aes_valid),
    .aes_ready_i(aes_ready),
    .aes_op_o   (aes_op),
    .aes_meta_o (aes_meta),
    .ret_valid_i(ret_valid),
    .ret_meta_i (jice_cmac_meta_t'(a_out_meta[CmacMetaWidth-1:0])),
    .ret_block_i(a_out_block),
    .mac_valid_o(mac_valid),
    .mac_job_o  (mac_job),
    .mac_o      (mac),
    .busy_o     (busy)
  );

  // Admission: a filler slot (inactive) goes first when it wants the AES, then the chain
  assign aes_ready   = a_in_ready && !fill_want;
  assign a_in_valid  = (fill_want || aes_valid) && a_in_ready;
  assign a_in_active = !fill_want;
  assign a_in_op     = aes_op;
  assign a_in_meta   = fill_want ? {1'b1, CmacMetaWidth'(0)} : {1'b0, aes_meta};
  assign ret_valid   = a_out_valid && !a_out_meta[MetaWidth-1];

  jice_aes #(
    .Cfg      (TbCfg),
    .MetaWidth(MetaWidth)
  ) u_aes (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .key_purge_i(1'b0),
    .in_valid_i (a_in_valid),
    .in_ready_o (a_in_ready),
    .in_active_i(a_in_active),
    .in_op_i    (a_in_op),
    .in_meta_i  (a_in_meta),
    .out_valid_o(a_out_valid),
    .out_block_o(a_out_block),
    .out_meta_o (a_out_meta)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;


  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  int unsigned     errors = 0;
  int unsigned     n_jobs = 0;      // jobs sent
  int unsigned     n_macs = 0;      // MACs checked
  int unsigned     n_blocks = 0;    // blocks sent
  int unsigned     n_refused = 0;   // cycles with in_valid and no in_ready
  int unsigned     n_fill = 0;      // filler slots that took the AES input
  int unsigned     n_lost = 0;      // chain requests that lost the AES input to a filler
  int unsigned     n_size[3];
  int unsigned     n_partial = 0;
  int unsigned     n_empty = 0;
  int unsigned     max_busy = 0;    // most slots busy at once
  int unsigned     n_fast = 0;      // picks of a slot in the cycle its block leaves the AES
  int unsigned     n_link_byp = 0;  // link reads of the link written in the same cycle
  int unsigned     n_alloc_byp = 0;  // returned entries handed out past the empty free FIFO
  longint unsigned max_cycles;
  longint unsigned last_mac_cycle = 0;
  longint unsigned start_cycle = 0;
  bit              started = 1'b0;  // out of the first reset: the watchdog runs
  longint unsigned last_mac_done = 0;
  int unsigned     fill_pct = 0;
  exp_t            exp_by_tag[int unsigned];
  // Transfers of the block input as the design sees them at the rising edge; the driver reads
  // the count before it offers a block and waits until it moves
  int unsigned     n_taken = 0;
  bit              tag_busy[NumTags];
  bit              verbose = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // SP 800-38B, written from the standard
  // -----------------------------------------------------------------------------------------------
  // Doubling in GF(2^128) with R_128 = 0^120 || 10000111 (section 6.1, steps 3 and 4)
  function automatic bit [127:0] dbl(bit [127:0] x);
    return {x[126:0], 1'b0} ^ (x[127] ? 128'h87 : 128'h0);
  endfunction

  function automatic jice_ref_aes new_aes(bit [255:0] key, jice_key_size_e size);
    jice_ref_aes a;
    a = new(
      jice_ref_aes::key_used(
        key, jice_ref_spec::key_size_e'(size)
      ),
      jice_ref_spec::key_size_e'(size)
    );
    return a;
  endfunction

  // Message blocks M_1..M_n* as the formatter sends them (section 6.2, steps 1 to 4)
  function automatic void cmac_blocks(jice_ref_aes a, byte unsigned msg[],
                                      output bit [127:0] blk[$]);
    bit [127:0] l;
    bit [127:0] k1;
    bit [127:0] k2;
    int unsigned n;
    bit complete;
    l  = a.encrypt('0);
    k1 = dbl(l);
    k2 = dbl(k1);
    n  = (msg.size() == 0) ? 1 : (msg.size() + 15) / 16;
    complete = (msg.size() != 0) && (msg.size() % 16 == 0);
    blk.delete();
    for (int unsigned i = 0; i < n; i++) begin
      bit [127:0] b;
      b = '0;
      for (int unsigned j = 0; j < 16; j++) begin
        if (16 * i + j < msg.size()) begin
          b[127-8*j-:8] = msg[16*i+j];
        end else if (16 * i + j == msg.size()) begin
          b[127-8*j-:8] = 8'h80;  // padding 10*
        end
      end
      if (i == n - 1) b ^= complete ? k1 : k2;
      blk.push_back(b);
    end
  endfunction

  // T = C_n with C_0 = 0 and C_i = E(K, C_(i-1) XOR M_i) (section 6.2, steps 5 to 7)
  function automatic bit [127:0] cmac(jice_ref_aes a, byte unsigned msg[]);
    bit [127:0] blk[$];
    bit [127:0] c;
    cmac_blocks(a, msg, blk);
    c = '0;
    foreach (blk[i]) c = a.encrypt(c ^ blk[i]);
    return c;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Monitor: MACs by job tag
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk_i) begin
    int unsigned nb;
    if (rst_ni) begin
      if (fill_want && a_in_ready) n_fill++;
      if (fill_want && aes_valid && a_in_ready) n_lost++;
      if (in_valid && !in_ready) n_refused++;
      if (in_valid && in_ready) n_taken++;
      if (verbose && in_valid && in_ready) begin
        $display("@%0d block in: job tag %0d first %0d last %0d", cycle, in_item.job,
                 in_item.hash_first, in_item.hash_last);
      end
      if (u_dut.pick_fast) n_fast++;
      if (u_dut.link_rd && u_dut.link_byp) n_link_byp++;
      if (u_dut.alloc_byp) n_alloc_byp++;
      nb = $countones(u_dut.busy_q);
      if (nb > max_busy) max_busy = nb;
      if (mac_valid) begin
        int unsigned t;
        t = int'(mac_job);
        last_mac_cycle = cycle;
        if (!exp_by_tag.exists(t)) begin
          fail($sformatf("MAC %h for job tag %0d without a message in flight", mac, t));
        end else begin
          if (mac !== exp_by_tag[t].mac) begin
            fail($sformatf(
                 "job tag %0d (%0d bytes, key size %0d): MAC %h expected %h",
                 t,
                 exp_by_tag[t].nbytes,
                 exp_by_tag[t].size,
                 mac,
                 exp_by_tag[t].mac
                 ));
          end else if (verbose) begin
            $display("@%0d job tag %0d MAC %h ok", cycle, t, mac);
          end
          exp_by_tag.delete(t);
          tag_busy[t] = 1'b0;
          n_macs++;
          last_mac_done = cycle;
        end
      end
    end
  end

  always @(negedge clk_i) begin
    if (verbose && in_valid) begin
      $display("@%0d offered: job tag %0d first %0d last %0d (open %0d live %0d)", cycle,
               in_item.job, in_item.hash_first, in_item.hash_last, u_dut.job_open_q[in_item.job],
               u_dut.job_live_q[in_item.job]);
    end
  end

  // Filler slots at fill_pct percent of the cycles
  always @(posedge clk_i) begin
    fill_want <= rst_ni && ($urandom_range(99, 0) < fill_pct);
  end

  // Watchdog: total cycles and no MAC while messages are in flight
  always @(posedge clk_i) begin
    // cycle starts from the random initial state: counted from the first cycle after reset
    if (started && longint'(cycle - start_cycle) > longint'(max_cycles)) begin
      $display("ERROR: watchdog, %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (started && exp_by_tag.num() > 0 &&
        longint'(cycle - last_mac_cycle) > longint'(StallLimit)) begin
      $display("ERROR: no MAC for %0d cycles with %0d messages in flight (cycle %0d, last MAC %0d)",
               StallLimit, exp_by_tag.num(), cycle, last_mac_cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Driver
  // -----------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned    tag;
    bit [255:0]     key;
    jice_key_size_e size;
    bit [127:0]     blk[$];
    int unsigned    next;
  } msg_t;

  function automatic jice_key_size_e rand_size();
    jice_key_size_e s;
    do begin
      s = jice_key_size_e'($urandom_range(2, 0));
    end while (!SpecAesKeySizes[s]);
    return s;
  endfunction

  function automatic bit [255:0] rand_256();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // Wait for a free job tag and take it
  task automatic take_tag(output int unsigned tag);
    longint unsigned t0;
    t0 = cycle;
    forever begin
      for (int unsigned i = 0; i < NumTags; i++) begin
        int unsigned t;
        t = (i + n_jobs) % NumTags;
        if (!tag_busy[t]) begin
          tag_busy[t] = 1'b1;
          tag = t;
          return;
        end
      end
      // A wait for a job tag shows no block (the taken one is not offered again); gaps and
      // drains start with idle, which drops the valid too
      in_valid <= 1'b0;
      @(negedge clk_i);
      if (longint'(cycle - t0) > longint'(StallLimit)) begin
        $display("ERROR: watchdog, no free job tag for %0d cycles", StallLimit);
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  // A new message: key, tag, blocks and its expected MAC
  task automatic new_msg(output msg_t m, input byte unsigned msg[], input bit [255:0] key,
                         input jice_key_size_e size);
    jice_ref_aes a;
    exp_t e;
    take_tag(m.tag);
    a = new_aes(key, size);
    cmac_blocks(a, msg, m.blk);
    m.key  = key;
    m.size = size;
    m.next = 0;
    e.mac    = cmac(a, msg);
    e.nbytes = msg.size();
    e.size   = size;
    e.start  = cycle;
    exp_by_tag[m.tag] = e;
    n_jobs++;
    n_size[size]++;
    if (msg.size() == 0) n_empty++;
    else if (msg.size() % 16 != 0) n_partial++;
  endtask

  // Offer the next block of m and hold it until it is taken
  task automatic send_raw(int unsigned tag, bit [255:0] key, jice_key_size_e size, bit [127:0] blk,
                          bit first, bit last);
    longint unsigned t0;
    int unsigned     n0;
    n0 = n_taken;
    in_valid           <= 1'b1;
    in_item            <= '0;
    in_item.kind       <= ITEM_CMAC;
    in_item.data       <= blk;
    in_item.nbytes     <= 5'd16;
    in_item.hash_first <= first;
    in_item.hash_last  <= last;
    in_item.job_last   <= last;
    in_item.job        <= JobTagWidth'(tag);
    in_item.tag_len    <= 5'd16;
    in_item.status     <= ST_OK;
    in_op.key          <= key;
    in_op.key_size     <= size;
    in_op.ctr          <= {$urandom(), $urandom(), $urandom(), $urandom()};  // ignored
    t0 = cycle;
    @(negedge clk_i);
    while (n_taken == n0) begin
      @(negedge clk_i);
      if (longint'(cycle - t0) > longint'(StallLimit)) begin
        $display("ERROR: watchdog, block refused for %0d cycles (cycle %0d, from %0d, n0 %0d)",
                 StallLimit, cycle, t0, n0);
        $display("TEST FAILED");
        $finish;
      end
    end
    n_blocks++;
  endtask

  task automatic send_block(inout msg_t m);
    send_raw(m.tag, m.key, m.size, m.blk[m.next], m.next == 0, m.next == m.blk.size() - 1);
    m.next++;
  endtask

  task automatic idle(int unsigned n);
    in_valid     <= 1'b0;
    in_item.data <= {$urandom(), $urandom(), $urandom(), $urandom()};
    in_item.job  <= JobTagWidth'($urandom());
    repeat (n) @(negedge clk_i);
  endtask

  function automatic void rand_msg(int unsigned len, output byte unsigned msg[]);
    msg = new[len];
    foreach (msg[i]) msg[i] = 8'($urandom());
  endfunction

  // Messages one after another, each block back to back or with gaps
  task automatic run_contiguous(int unsigned njobs, int unsigned min_len, int unsigned max_len,
                                int unsigned fixed_size, int unsigned gap_pct);
    for (int unsigned j = 0; j < njobs; j++) begin
      msg_t m;
      byte unsigned msg[];
      jice_key_size_e size;
      size = (fixed_size < 3) ? jice_key_size_e'(fixed_size) : rand_size();
      rand_msg($urandom_range(max_len, min_len), msg);
      new_msg(m, msg, rand_256(), size);
      while (m.next < m.blk.size()) begin
        if ($urandom_range(99, 0) < gap_pct) idle($urandom_range(4, 1));
        send_block(m);
      end
    end
    idle(1);
  endtask

  // Up to width messages open at once, their blocks interleaved at random (round robin when rr).
  // Item contract: an interleaving formatter keeps at most as many messages open as the unit has
  // slots (a first block waiting for a slot would stop the blocks of the open messages).
  task automatic run_interleaved(int unsigned njobs, int unsigned width_req, int unsigned min_len,
                                 int unsigned max_len, bit rr, int unsigned gap_pct);
    localparam int unsigned MaxOpen = 16;
    bit [127:0] pool_blk[MaxOpen][$];
    int unsigned pool_next[MaxOpen];
    int unsigned pool_tag[MaxOpen];
    bit [255:0] pool_key[MaxOpen];
    jice_key_size_e pool_size[MaxOpen];
    bit pool_act[MaxOpen];
    int unsigned n_open;
    int unsigned started;
    int unsigned turn;
    int unsigned width;
    width = (width_req < jice_cmac_slots(TbCfg)) ? width_req : jice_cmac_slots(TbCfg);
    if (width > MaxOpen) width = MaxOpen;
    foreach (pool_act[w]) pool_act[w] = 1'b0;
    n_open  = 0;
    started = 0;
    turn    = 0;
    while (started < njobs || n_open > 0) begin
      int unsigned w;
      for (int unsigned i = 0; i < width; i++) begin
        if (!pool_act[i] && started < njobs) begin
          msg_t m;
          byte unsigned msg[];
          rand_msg($urandom_range(max_len, min_len), msg);
          new_msg(m, msg, rand_256(), rand_size());
          pool_blk[i]  = m.blk;
          pool_next[i] = 0;
          pool_tag[i]  = m.tag;
          pool_key[i]  = m.key;
          pool_size[i] = m.size;
          pool_act[i]  = 1'b1;
          n_open++;
          started++;
        end
      end
      // The next open message after the last one served (rr), or from a random start
      w = rr ? (turn % width) : $urandom_range(width - 1, 0);
      while (!pool_act[w]) w = (w + 1) % width;
      turn = w + 1;
      if ($urandom_range(99, 0) < gap_pct) idle($urandom_range(4, 1));
      send_raw(pool_tag[w], pool_key[w], pool_size[w], pool_blk[w][pool_next[w]], pool_next[w] == 0,
               pool_next[w] == pool_blk[w].size() - 1);
      pool_next[w]++;
      if (pool_next[w] == pool_blk[w].size()) begin
        pool_act[w] = 1'b0;
        n_open--;
      end
    end
    idle(1);
  endtask

  task automatic drain();
    longint unsigned t0;
    t0 = cycle;
    while (exp_by_tag.num() > 0 || busy) begin
      @(negedge clk_i);
      if (longint'(cycle - t0) > 10 * longint'(StallLimit)) begin
        $display("ERROR: watchdog, drain of %0d messages", exp_by_tag.num());
        $display("TEST FAILED");
        $finish;
      end
    end
    repeat (4) @(negedge clk_i);
  endtask

  // SP 800-38B appendix D (AES-128 D.1, AES-192 D.2, AES-256 D.3): message lengths 0, 16, 40
  // and 64 bytes of one message, MACs typed in; the testbench's algorithm must give them too
  task automatic appendix_d();
    bit [511:0] m;
    bit [255:0] key[3];
    bit [127:0] vec[3][4];
    int unsigned lens[4];
    m = {128'h6bc1bee22e409f96e93d7e117393172a, 128'hae2d8a571e03ac9c9eb76fac45af8e51,
         128'h30c81c46a35ce411e5fbc1191a0a52ef, 128'hf69f2445df4f9b17ad2b417be66c3710};
    key[0] = {128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h0};
    key[1] = {192'h8e73b0f7da0e6452c810f32b809079e562f8ead2522c6b7b, 64'h0};
    key[2] = 256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4;
    vec[0] = '{128'hbb1d6929e95937287fa37d129b756746, 128'h070a16b46b4d4144f79bdd9dd04a287c,
               128'hdfa66747de9ae63030ca32611497c827, 128'h51f0bebf7e3b9d92fc49741779363cfe};
    vec[1] = '{128'hd17ddf46adaacde531cac483de7a9367, 128'h9e99a7bf31e710900662f65e617c5184,
               128'h8a1de5be2eb31aad089a82e6ee908b0e, 128'ha1d5df0eed790f794d77589659f39a11};
    vec[2] = '{128'h028962f61b7bf89efc6b551f4667d983, 128'h28a7023f452e8f82bd4bf28d8c37c35c,
               128'haaf3d8f1de5640c232f5b169b9c911e6, 128'he1992190549f6ed5696a2c056c315410};
    lens = '{0, 16, 40, 64};
    for (int unsigned s = 0; s < 3; s++) begin
      if (!SpecAesKeySizes[s]) continue;
      for (int unsigned v = 0; v < 4; v++) begin
        byte unsigned msg[];
        msg_t mm;
        jice_ref_aes a;
        msg = new[lens[v]];
        foreach (msg[i]) msg[i] = m[511-8*i-:8];
        a = new_aes(key[s], jice_key_size_e'(s));
        if (cmac(a, msg) != vec[s][v]) begin
          fail($sformatf("testbench CMAC differs from SP 800-38B D.%0d, %0d bytes", s + 1, lens[v]
               ));
        end
        new_msg(mm, msg, key[s], jice_key_size_e'(s));
        exp_by_tag[mm.tag].mac = vec[s][v];  // the DUT must give the typed-in value
        while (mm.next < mm.blk.size()) send_block(mm);
      end
    end
    idle(1);
    drain();
    $display("SP 800-38B appendix D examples: %0d MACs checked", n_macs);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Measurements (CMAC chaining unit document, "Latency"), AES input free
  // -----------------------------------------------------------------------------------------------
  task automatic measure();
    longint unsigned t0;
    int unsigned j0;
    real per;
    fill_pct = 0;
    // One 4 KiB message alone: the chain's own rate, one block per LA + 1 cycles
    t0 = cycle;
    j0 = n_macs;
    run_contiguous(1, 4096, 4096, 3, 0);
    drain();
    per = real'(last_mac_done - t0) / 256.0;
    $display("PERF one 4 KiB message alone: %0.3f cycles per block (LA + 1 = %0d)", per, BlockTime);
    if (SpecAesUnrolled && (per > real'(BlockTime) + 0.05)) begin
      fail($sformatf("one 4 KiB message: %0.3f cycles per block, specified %0d", per, BlockTime));
    end
    // Eight 4 KiB messages, blocks interleaved in round robin (at most Slots open at once)
    t0 = cycle;
    run_interleaved(8, 8, 4096, 4096, 1'b1, 0);
    drain();
    per = 8.0 * 256.0 * real'(BlockTime) / real'(last_mac_done - t0);
    $display("PERF eight 4 KiB messages interleaved: %0.3f blocks per %0d cycles (target 8)", per,
             BlockTime);
    $display("PERF eight 4 KiB messages interleaved: %0.3f cycles per block",
             real'(last_mac_done - t0) / (8.0 * 256.0));
    if (SpecAesUnrolled && (per < 7.5)) begin
      fail($sformatf("eight 4 KiB messages: %0.3f blocks per AES latency, target 8", per));
    end
    // Eight 4 KiB messages, each sent whole after the other (as the formatter sends them): the
    // block pool holds the pending blocks, so each message starts as soon as its first block is
    // in and they chain side by side; without the pool they would run one after the other
    t0 = cycle;
    run_contiguous(8, 4096, 4096, 3, 0);
    drain();
    per = 8.0 * 256.0 * real'(BlockTime) / real'(last_mac_done - t0);
    $display("PERF eight 4 KiB messages sent whole in turn: %0.3f blocks per %0d cycles", per,
             BlockTime);
    // The last message starts about 7 x 256 cycles after the first: at most about 7.1
    if (SpecAesUnrolled && (per < 6.5)) begin
      fail($sformatf("eight 4 KiB messages sent in turn: %0.3f blocks per AES latency", per));
    end
    // 16-byte messages, a new key on every job
    t0 = cycle;
    j0 = n_macs;
    run_contiguous(400, 16, 16, 3, 0);
    drain();
    per = real'(last_mac_done - t0) / real'(n_macs - j0);
    $display("PERF 16-byte messages back to back: %0.3f cycles per job (chaining unit alone)", per);
    // 64-byte messages with AES-256 keys
    if (SpecAesKeySizes[2]) begin
      t0 = cycle;
      j0 = n_macs;
      run_contiguous(300, 64, 64, 2, 0);
      drain();
      per = real'(last_mac_done - t0) / real'(n_macs - j0);
      $display(
        "PERF 64-byte AES-256 messages back to back: %0.3f cycles per job, %0d slots busy at most",
        per, max_busy);
      if (SpecAesUnrolled && (per > 16.0)) begin
        fail($sformatf("64-byte AES-256 messages: %0.3f cycles per job, target 16", per));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned njobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", njobs)) njobs = 3000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd400 * njobs + 2000000;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    $display("jice_cmac_chain: config %s, %0d slots, seed %0d, %0d random jobs", ConfigName,
             jice_cmac_slots(TbCfg), seed, njobs);
    in_valid = 1'b0;
    in_item  = '0;
    in_op    = '0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    rst_ni = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(negedge clk_i);
    last_mac_cycle = cycle;
    start_cycle    = cycle;
    started        = 1'b1;

    appendix_d();
    measure();
    // Random: contiguous and interleaved, short, partial, empty and long messages, fillers
    for (int unsigned p = 0; p < 6; p++) begin
      int unsigned nj;
      nj = njobs / 6;
      fill_pct = (p % 3 == 0) ? 0 : (p % 3 == 1) ? 30 : 80;
      case (p)
        0: run_contiguous(nj, 0, 80, 3, 20);
        1: run_interleaved(nj, 8, 0, 80, 1'b0, 10);
        2: run_contiguous(nj, 0, 40, 3, 50);
        3: run_interleaved(nj, 4, 0, 700, 1'b0, 5);
        4: run_interleaved(nj, 12, 0, 100, 1'b0, 0);
        default: run_contiguous(nj / 4, 0, 1000, 3, 0);
      endcase
      drain();
      $display(
        "phase %0d (fillers %0d %%): %0d MACs so far, %0d refused cycles, %0d lost to fillers", p,
        fill_pct, n_macs, n_refused, n_lost);
    end
    drain();

    $display("jobs %0d, MACs %0d, blocks %0d, most slots busy %0d", n_jobs, n_macs, n_blocks,
             max_busy);
    $display("jobs by key: AES-128 %0d, AES-192 %0d, AES-256 %0d; %0d empty, %0d partial",
             n_size[0], n_size[1], n_size[2], n_empty, n_partial);
    $display("fast picks %0d, link reads of the link being written %0d, free FIFO passed by %0d",
             n_fast, n_link_byp, n_alloc_byp);
    // The pool's paths that the registered pick adds: the fast path (unrolled AES), a link read
    // in the cycle the link is written, a returned entry handed out at once (pool empty: the
    // eight 4 KiB messages fill the body-controller pool of 512 entries)
    if (SpecAesUnrolled && (n_fast == 0)) fail("no pick in the cycle a block leaves the AES");
    if (n_link_byp == 0) fail("no link read in the cycle the link was written");
    if (!SpecAesUnrolled && (n_alloc_byp == 0)) fail("no entry handed out past the free FIFO");
    if (n_macs != n_jobs) fail($sformatf("%0d jobs but %0d MACs", n_jobs, n_macs));
    if (busy) fail("busy_o set at the end");
    if (max_busy < jice_cmac_slots(TbCfg)) begin
      fail($sformatf(
           "never all %0d slots busy (most %0d): the full slot case was not reached",
           jice_cmac_slots(
             TbCfg
           ),
           max_busy
           ));
    end
    if (n_lost == 0) fail("no chain request lost the AES input: admission wait not exercised");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule : tb_jice_cmac_chain
