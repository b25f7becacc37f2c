// Unit testbench of jice_sched_decode (descriptor read-out and checks) in the configuration of
// the test.
//
// The testbench plays the scheduler's fetch stage (hand-overs of descriptors placed in a model
// of the prefetch buffer, one-cycle synchronous reads, random hand-over gaps and hold_i) and
// issue (random dec_ready_i). Descriptors are AES-GCM and AES-CMAC jobs, mostly legal, with
// zero, one or several faults drawn from every check of the programming model ("Descriptor",
// "AES-CMAC jobs", "Status codes"): reserved bits, IV and tag lengths, context number, GMAC
// with text, pointers at or above AddrWidth in used and in ignored words, misaligned list
// pointers, and for CMAC an AAD length, an IV length, MAC lengths 0 and 17..31 and the GMAC bit;
// some descriptors come with a read error. The expected status and detail come from the
// testbench's own reading of the specification (the first failing check in detail-code order,
// the CMAC checks replacing the GCM IV, tag and GMAC checks); every field of the decoded record,
// the completion address and the list walk request (gather jobs with ST_OK; no scatter list for
// CMAC) are compared as well. Every detail code must have been seen. Plusargs: +seed=N,
// +descs=N.
`include "jice_assert.svh"
`include "jice_sched_types.svh"
module tb_jice_sched_decode;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  localparam jice_cfg_t Cfg = TbCfg;
  localparam type pop_t = `JICE_SCHED_POP_T(Cfg);
  localparam type desc_t = `JICE_SCHED_DESC_T(Cfg);
  localparam type walk_t = `JICE_SCHED_WALK_T(Cfg);
  localparam int unsigned DW = SpecDataWidth;
  localparam int unsigned Beats = 512 / DW;
  localparam int unsigned QueueWidth = jice_queue_width(Cfg);
  localparam int unsigned SlotWidth = jice_sched_slot_width(Cfg.PrefetchDepth);
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned PfAddrWidth = QueueWidth + SlotWidth + BeatWidth;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")

  logic clk_i;
  logic rst_ni;
  logic pop_valid;
  logic pop_ready;
  pop_t pop;
  logic hold;
  logic pf_rd_en;
  logic [PfAddrWidth-1:0] pf_rd_addr;
  logic [DW-1:0] pf_rd_data;
  logic dec_valid;
  logic dec_ready;
  desc_t dec;
  logic walk_valid;
  walk_t walk;
  logic empty;

  jice_sched_decode #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (1'b0),
    .pop_valid_i (pop_valid),
    .pop_ready_o (pop_ready),
    .pop_i       (pop),
    .hold_i      (hold),
    .pf_rd_en_o  (pf_rd_en),
    .pf_rd_addr_o(pf_rd_addr),
    .pf_rd_data_i(pf_rd_data),
    .dec_valid_o (dec_valid),
    .dec_ready_i (dec_ready),
    .dec_o       (dec),
    .walk_valid_o(walk_valid),
    .walk_o      (walk),
    .empty_o     (empty)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  typedef struct {
    bit [63:0] w[8];
    bit err;
    int unsigned qid;
    int unsigned slot;
    int unsigned idx;
    longint unsigned cbase;
    int unsigned cpl_offs;
  } tb_desc_t;

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  bit [DW-1:0] pf_mem[int unsigned];
  tb_desc_t to_pop[$];
  tb_desc_t exp_dec[$];
  tb_desc_t exp_walk[$];
  int unsigned seen_detail[12];
  int unsigned n_cmac = 0;
  int unsigned n_ok = 0;
  int unsigned n_rd_err = 0;
  int unsigned n_walk = 0;
  int unsigned hold_pct = 5;
  int unsigned ready_pct = 70;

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
  // The specification's checks
  // -----------------------------------------------------------------------------------------------
  function automatic bit high(bit [63:0] p);
    return (p >> jice_ref_spec::AddrWidth) != 0;
  endfunction

  function automatic void expect_status(tb_desc_t d, output int unsigned st,
                                        output int unsigned det);
    bit [63:0] w0;
    bit cmac;
    bit gmac;
    bit gather;
    int unsigned iv_len;
    int unsigned tag_len;
    int unsigned aad_len;
    int unsigned text_len;
    int unsigned ctx;
    bit iv_ptr;
    w0 = d.w[0];
    cmac = w0[jice_ref_spec::CmacBit];
    gmac = w0[jice_ref_spec::GmacBit];
    gather = w0[jice_ref_spec::GatherBit];
    iv_len = 32'((w0 >> jice_ref_spec::IvLenLsb) & 64'h7f);
    tag_len = 32'((w0 >> jice_ref_spec::TagLenLsb) & 64'h1f);
    aad_len = 32'((w0 >> jice_ref_spec::AadLenLsb) & 64'hffff);
    text_len = 32'((w0 >> jice_ref_spec::TextLenLsb) & 64'hffff);
    ctx = 32'((w0 >> jice_ref_spec::CtxLsb) & 64'hff);
    iv_ptr = iv_len > jice_ref_spec::IvInlineBytes;
    st = 32'(jice_ref_spec::ST_MALFORMED);
    if (d.err) begin
      st = 32'(jice_ref_spec::ST_DESC_RD_ERR);
      det = 0;
    end else if ((w0 & jice_ref_spec::W0Reserved) != 0 ||
                 (d.w[1] & jice_ref_spec::W1Reserved) != 0 || (!cmac && iv_ptr && d.w[7] != 0))
    begin
      det = 1;
    end else if (!cmac && (iv_len < jice_ref_spec::IvMinBytes ||
                           iv_len > jice_ref_spec::IvMaxBytes)) begin
      det = 2;
    end else if (!cmac && !jice_ref_spec::tag_len_ok(tag_len)) begin
      det = 3;
    end else if (ctx >= SpecNumContexts) begin
      det = 4;
    end else if (!cmac && gmac && text_len != 0) begin
      det = 5;
    end else if (cmac ? ((text_len != 0 && high(
        d.w[3]
      )) || high(
        d.w[5]
      )) : ((aad_len != 0 && high(
        d.w[2]
      )) || (text_len != 0 && (high(
        d.w[3]
      ) || high(
        d.w[4]
      ))) || high(
        d.w[5]
      ) || (iv_ptr && high(
        d.w[6]
      )))) begin
      det = 6;
    end else if (gather && (cmac ? (text_len != 0 && d.w[3][3:0] != 0) :
                            ((aad_len != 0 && d.w[2][3:0] != 0) ||
                             (text_len != 0 && (d.w[3][3:0] != 0 || d.w[4][3:0] != 0))))) begin
      det = 7;
    end else if (cmac && aad_len != 0) begin
      det = 8;
    end else if (cmac && iv_len != 0) begin
      det = 9;
    end else if (cmac && !jice_ref_spec::mac_len_ok(tag_len)) begin
      det = 10;
    end else if (cmac && gmac) begin
      det = 11;
    end else begin
      st = 32'(jice_ref_spec::ST_OK);
      det = 0;
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Descriptors: legal, then faults
  // -----------------------------------------------------------------------------------------------
  function automatic bit [63:0] rand_ptr(bit aligned);
    bit [63:0] p;
    p = {$urandom(), $urandom()} & ((64'd1 << jice_ref_spec::AddrWidth) - 1);
    if (aligned) p[3:0] = '0;
    return p;
  endfunction

  function automatic bit [63:0] make_w0(int unsigned ctx, bit dir, bit gmac, bit gather, bit irq,
                                        bit cmac, int unsigned tag_len, int unsigned iv_len,
                                        int unsigned aad_len, int unsigned text_len);
    return (64'(ctx) << jice_ref_spec::CtxLsb) | (64'(dir) << jice_ref_spec::DirBit) |
           (64'(gmac) << jice_ref_spec::GmacBit) | (64'(gather) << jice_ref_spec::GatherBit) |
           (64'(irq) << jice_ref_spec::IrqBit) | (64'(cmac) << jice_ref_spec::CmacBit) |
           (64'(tag_len) << jice_ref_spec::TagLenLsb) | (64'(iv_len) << jice_ref_spec::IvLenLsb) |
           (64'(aad_len) << jice_ref_spec::AadLenLsb) |
           (64'(text_len) << jice_ref_spec::TextLenLsb);
  endfunction

  function automatic tb_desc_t rand_desc(int unsigned n);
    tb_desc_t d;
    bit cmac;
    bit gmac;
    bit gather;
    int unsigned tag_len;
    int unsigned iv_len;
    int unsigned aad_len;
    int unsigned text_len;
    int unsigned ctx;
    int unsigned tag_lens[7];
    int unsigned faults;
    int unsigned rsv_bits[$];
    tag_lens = '{4, 8, 12, 13, 14, 15, 16};
    cmac = chance(55);
    gather = chance(40);
    ctx = $urandom_range(SpecNumContexts - 1, 0);
    text_len = chance(15) ? 0 : (chance(50) ? $urandom_range(64, 1) : $urandom_range(65535, 1));
    if (cmac) begin
      gmac = 1'b0;
      tag_len = $urandom_range(jice_ref_spec::MacMaxBytes, jice_ref_spec::MacMinBytes);
      iv_len = 0;
      aad_len = 0;
    end else begin
      gmac = chance(15);
      if (gmac) text_len = 0;
      tag_len = tag_lens[$urandom_range(6, 0)];
      iv_len = chance(60) ? 12 : $urandom_range(jice_ref_spec::IvMaxBytes,
                                                jice_ref_spec::IvMinBytes);
      aad_len = chance(30) ? 0 : $urandom_range(1000, 1);
    end
    for (int unsigned i = 2; i < 8; i++) d.w[i] = rand_ptr(gather);
    // words a CMAC job ignores may hold anything
    if (cmac) begin
      d.w[2] = {$urandom(), $urandom()};
      d.w[4] = {$urandom(), $urandom()};
      d.w[6] = {$urandom(), $urandom()};
      d.w[7] = {$urandom(), $urandom()};
    end else if (iv_len <= jice_ref_spec::IvInlineBytes) begin
      d.w[6] = {$urandom(), $urandom()};
      d.w[7] = {$urandom(), $urandom()};
    end else begin
      d.w[7] = '0;
    end
    d.w[1] = 64'($urandom());
    d.err = chance(3);
    // faults: none (half), one, or several
    faults = chance(50) ? 0 : (chance(70) ? 1 : $urandom_range(4, 2));
    for (int unsigned f = 0; f < faults; f++) begin
      unique case ($urandom_range(
        12, 0
      ))
        0: begin
          for (int unsigned b = 0; b < 64; b++) begin
            if (jice_ref_spec::W0Reserved[b]) rsv_bits.push_back(b);
          end
        end
        1: d.w[1][32+$urandom_range(31, 0)] = 1'b1;
        2: begin
          iv_len = chance(50) ? 0 : $urandom_range(127, jice_ref_spec::IvMaxBytes + 1);
          if (cmac) iv_len = $urandom_range(127, 1);
        end
        3: tag_len = cmac ? (chance(30) ? 0 : $urandom_range(31, 17)) :
                            ((chance(50) ? $urandom_range(3, 0) : $urandom_range(31, 17)));
        4: if (SpecNumContexts < 256) ctx = $urandom_range(255, SpecNumContexts);
        5: begin
          gmac = 1'b1;
          if (!cmac && text_len == 0) text_len = $urandom_range(100, 1);
        end
        6: begin
          int unsigned hb;
          hb = jice_ref_spec::AddrWidth + $urandom_range(63 - jice_ref_spec::AddrWidth, 0);
          d.w[$urandom_range(7, 2)][hb] = 1'b1;
        end
        7: begin
          gather = 1'b1;
          d.w[$urandom_range(4, 2)][3:0] = 4'($urandom_range(15, 1));
        end
        8: aad_len = $urandom_range(65535, 1);
        9: d.w[7] = {$urandom(), $urandom()} | 64'h1;
        10: cmac = !cmac;
        11: d.w[5][63] = 1'b1;
        default: d.w[3][jice_ref_spec::AddrWidth] = 1'b1;
      endcase
    end
    d.w[0] = make_w0(ctx, 1'($urandom()), gmac, gather, 1'($urandom()), cmac, tag_len, iv_len,
                     aad_len, text_len);
    if (rsv_bits.size() != 0) d.w[0][rsv_bits[$urandom_range(rsv_bits.size()-1, 0)]] = 1'b1;
    d.qid = (n / Cfg.PrefetchDepth) % SpecNumQueues;
    d.slot = n % Cfg.PrefetchDepth;
    d.idx = $urandom_range(65535, 0);
    d.cbase = {$urandom(), $urandom()} & ((64'd1 << jice_ref_spec::AddrWidth) - 1) & ~64'hf;
    d.cpl_offs = $urandom_range(4095, 0) * 16;
    return d;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Checks of the decoded record and the walk request
  // -----------------------------------------------------------------------------------------------
  function automatic void check_dec(tb_desc_t d, desc_t o);
    int unsigned st;
    int unsigned det;
    bit [63:0] w0;
    longint unsigned cpl;
    string who;
    w0 = d.w[0];
    expect_status(d, st, det);
    who = $sformatf("descriptor q %0d idx %0d w0 %h", d.qid, d.idx, w0);
    if (32'(o.status) != st || 32'(o.detail) != det) begin
      fail($sformatf(
           "%s: status %0h detail %0d, expected %0h detail %0d", who, o.status, o.detail, st, det));
    end
    if (st == 32'(jice_ref_spec::ST_OK)) n_ok++;
    if (d.err) n_rd_err++;
    else if (st != 32'(jice_ref_spec::ST_OK)) seen_detail[det]++;
    if (w0[jice_ref_spec::CmacBit]) n_cmac++;
    cpl = (d.cbase + d.cpl_offs) & ((64'd1 << jice_ref_spec::AddrWidth) - 1);
    if (32'(o.qid) != d.qid || 32'(o.idx) != d.idx || longint'(o.cpl_addr) != cpl) begin
      fail({who, ": queue, index or completion address differs"});
    end
    if (o.cmac != w0[jice_ref_spec::CmacBit] || o.dir != w0[jice_ref_spec::DirBit] ||
        o.gmac != w0[jice_ref_spec::GmacBit] || o.gather != w0[jice_ref_spec::GatherBit]) begin
      fail({who, ": CMAC, DIR, GMAC or GATHER bit differs"});
    end
    if (32'(o.tag_len) != 32'((w0 >> jice_ref_spec::TagLenLsb) & 64'h1f) ||
        32'(o.iv_len) != 32'((w0 >> jice_ref_spec::IvLenLsb) & 64'h7f) ||
        32'(o.aad_len) != 32'((w0 >> jice_ref_spec::AadLenLsb) & 64'hffff) ||
        32'(o.text_len) != 32'((w0 >> jice_ref_spec::TextLenLsb) & 64'hffff)) begin
      fail({who, ": a length field differs"});
    end
    if (64'(o.text_ptr) != (d.w[3] & ((64'd1 << jice_ref_spec::AddrWidth) - 1)) ||
        64'(o.tag_ptr) != (d.w[5] & ((64'd1 << jice_ref_spec::AddrWidth) - 1))) begin
      fail({who, ": text or tag pointer differs"});
    end
    if (d.err) begin
      if (o.cookie != '0 || o.irq) fail({who, ": read error with a cookie or IRQ"});
    end else if (64'(o.cookie) != (d.w[1] & 64'hffff_ffff) || o.irq != w0[jice_ref_spec::IrqBit])
    begin
      fail({who, ": cookie or IRQ differs"});
    end
  endfunction

  function automatic void check_walk(tb_desc_t d, walk_t o);
    bit [63:0] w0;
    w0 = d.w[0];
    n_walk++;
    if (o.out_list != !w0[jice_ref_spec::CmacBit]) begin
      fail(
        $sformatf(
        "walk of idx %0d: out_list %0d for CMAC %0d", d.idx, o.out_list, w0[jice_ref_spec::CmacBit]
        ));
    end
    if (32'(o.qid) != d.qid ||
        64'(o.text_ptr) != (d.w[3] & ((64'd1 << jice_ref_spec::AddrWidth) - 1)) ||
        32'(o.text_len) != 32'((w0 >> jice_ref_spec::TextLenLsb) & 64'hffff)) begin
      fail($sformatf("walk of idx %0d: queue, text pointer or length differs", d.idx));
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Fetch, prefetch buffer and issue models
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      pop_valid <= 1'b0;
      dec_ready <= 1'b0;
      hold <= 1'b0;
    end else begin
      if (pf_rd_en) begin
        if (!pf_mem.exists(32'(pf_rd_addr))) fail("prefetch read of an empty slot");
        pf_rd_data <= pf_mem.exists(32'(pf_rd_addr)) ? pf_mem[32'(pf_rd_addr)] : '0;
      end
      // Walk requests leave as the checked descriptor enters the decode FIFO, ahead of its
      // hand-off to issue: their expectation is queued at the hand-over
      if (pop_valid && pop_ready) begin
        tb_desc_t d;
        int unsigned st;
        int unsigned det;
        d = to_pop.pop_front();
        expect_status(d, st, det);
        if (d.w[0][jice_ref_spec::GatherBit] && st == 32'(jice_ref_spec::ST_OK)) begin
          exp_walk.push_back(d);
        end
        exp_dec.push_back(d);
      end
      if (!pop_valid || pop_ready) begin
        pop_valid <= 1'b0;
        if (to_pop.size() != 0 && chance(80)) begin
          tb_desc_t d;
          bit [511:0] all;
          d = to_pop[0];
          all = {d.w[7], d.w[6], d.w[5], d.w[4], d.w[3], d.w[2], d.w[1], d.w[0]};
          for (int unsigned b = 0; b < Beats; b++) begin
            pf_mem[(d.qid<<(SlotWidth+BeatWidth))|(d.slot<<BeatWidth)|b] = all[b*DW+:DW];
          end
          pop_valid <= 1'b1;
          pop.qid <= QueueWidth'(d.qid);
          pop.idx <= IdxWidth'(d.idx);
          pop.slot <= SlotWidth'(d.slot);
          pop.err <= d.err;
          pop.cbase <= AddrWidth'(d.cbase);
          pop.cpl_offs <= CplOffsWidth'(d.cpl_offs);
        end
      end
      hold <= chance(hold_pct);
      if (walk_valid) begin
        if (exp_walk.size() == 0) fail("walk request without a gather job");
        else check_walk(exp_walk.pop_front(), walk);
      end
      if (dec_valid && dec_ready) begin
        tb_desc_t d;
        if (exp_dec.size() == 0) begin
          fail("decoded descriptor without a hand-over");
        end else begin
          d = exp_dec.pop_front();
          check_dec(d, dec);
        end
      end
      dec_ready <= chance(ready_pct);
    end
  end

  initial begin
    int unsigned seed;
    int unsigned n;
    longint unsigned t0;
    seed = 1;
    n = 6000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("descs=%d", n));
    process::self().srandom(seed);
    $display("jice_sched_decode test: %s, DataWidth %0d, %0d descriptors, seed %0d", ConfigName,
             DW, n, seed);
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    for (int unsigned i = 0; i < n; i++) to_pop.push_back(rand_desc(i));
    t0 = cycle;
    while (to_pop.size() != 0 || exp_dec.size() != 0 || pop_valid) begin
      @(posedge clk_i);
      if (cycle - t0 > 64'(n) * 64'(Beats) * 8 + 1000) begin
        fail($sformatf("watchdog: %0d descriptors left", to_pop.size() + exp_dec.size()));
        break;
      end
    end
    repeat (10) @(posedge clk_i);
    if (!empty) fail("empty_o low after the last descriptor");
    if (exp_walk.size() != 0) fail($sformatf("%0d walk requests missing", exp_walk.size()));
    // every detail code (MAL_CTX only where NumContexts < 256 leaves a context number out)
    for (int unsigned c = 1; c <= 11; c++) begin
      if (seen_detail[c] == 0 && !(c == 4 && SpecNumContexts == 256)) begin
        fail($sformatf("detail code %0d never seen", c));
      end
    end
    $display("jice_sched_decode: %0d descriptors (%0d CMAC), %0d ST_OK, %0d read errors, %0d walks",
             n, n_cmac, n_ok, n_rd_err, n_walk);
    for (int unsigned c = 1; c <= 11; c++) $display("  detail %0d: %0d", c, seen_detail[c]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule : tb_jice_sched_decode
