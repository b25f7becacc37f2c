// Scheduler descriptor read-out and checks.
//
// A descriptor handed over by fetch is read from the prefetch buffer one bus word per cycle
// (DescBeats cycles), assembled into a 64-byte register and checked in the cycle after its last
// word arrives; the result (jice_sched_desc_t, with status and detail) enters a FIFO of
// IssueWindow entries to issue. Latency from the hand-over to the FIFO input: DescBeats + 2
// cycles. Reads of consecutive descriptors run back to back: the next hand-over is taken in the
// cycle of the previous descriptor's last read, so one descriptor leaves every DescBeats cycles.
// Credit: a hand-over is taken only while fewer than IssueWindow descriptors are between the
// hand-over and the FIFO output, so the checked descriptor always finds room (the pipeline has
// no stall). hold_i (inline port request) stops hand-overs; empty_o says none is in the pipeline.
// A gather descriptor with ST_OK also starts its list walk (walk_valid_o, no ready) as it enters
// the FIFO, ahead of its issue; the walker has one job slot per descriptor of the window.
// Checks (programming model, "Descriptor" and "Status codes"): a descriptor read error gives
// ST_DESC_RD_ERR; otherwise the first failing check in detail-code order gives ST_MALFORMED.
// Pointers are checked where used: AAD if AAD_LEN > 0, text and output if TEXT_LEN > 0, tag
// always, IV if IV_LEN > 16. Gather form: a list pointer must be 16-byte aligned (MAL_LIST).
// An AES-CMAC job (CMAC bit) is checked for codes 1, 4, 6, 7 and 8 to 11: its message is the text
// (pointer or list checked if TEXT_LEN > 0), the MAC pointer is the tag pointer, AAD, output and
// IV words are ignored; AAD_LEN and IV_LEN must be 0, the MAC length 1..16, the GMAC bit clear.
`include "jice_assert.svh"
`include "jice_sched_types.svh"
module jice_sched_decode
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_sched_pop_t = `JICE_SCHED_POP_T(Cfg),
  localparam type jice_sched_desc_t = `JICE_SCHED_DESC_T(Cfg),
  localparam type jice_sched_walk_t = `JICE_SCHED_WALK_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned NumContexts = Cfg.NumContexts,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned SlotWidth = jice_sched_slot_width(Cfg.PrefetchDepth),
  localparam int unsigned DescBeats = jice_sched_desc_beats(Cfg.DataWidth),
  localparam int unsigned DescBeatWidth = $clog2(DescBeats),
  // Prefetch buffer address {queue, slot, beat}
  localparam int unsigned PfRamAddrWidth = QueueWidth + SlotWidth + DescBeatWidth
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      test_en_i,  // opens the clock gates for scan
  // hand-over from fetch
  input  logic                      pop_valid_i,
  output logic                      pop_ready_o,
  input  jice_sched_pop_t           pop_i,
  input  logic                      hold_i,
  // prefetch buffer read port
  output logic                      pf_rd_en_o,
  output logic [PfRamAddrWidth-1:0] pf_rd_addr_o,
  input  logic [DataWidth-1:0]      pf_rd_data_i,
  // checked descriptors to issue
  output logic                      dec_valid_o,
  input  logic                      dec_ready_i,
  output jice_sched_desc_t          dec_o,
  // list walk of a gather job with ST_OK, always accepted
  output logic                      walk_valid_o,
  output jice_sched_walk_t          walk_o,
  // no descriptor between hand-over and the FIFO output
  output logic                      empty_o
);

  localparam int unsigned DecDepth = IssueWindow;
  localparam int unsigned CreditWidth = $clog2(DecDepth + 1);
  localparam int unsigned DescBits = DescBytes * 8;

  `JICE_STATIC_ASSERT(DataWidthLegal_A, DataWidth inside {64, 128},
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(DescBeatsRange_A, DescBeats >= 2,
                      "a descriptor must span two bus words of Cfg.DataWidth")
  // The context check compares the 8-bit descriptor field with NumContexts in 9 bits
  `JICE_STATIC_ASSERT(NumContextsRange_A, NumContexts >= 1 && NumContexts <= 256,
                      "Cfg.NumContexts must be 1..256")

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer read-out
  // ---------------------------------------------------------------------------------------------
  logic rd_active_d;
  logic rd_active_q;
  logic [DescBeatWidth-1:0] rd_beat_d;
  logic [DescBeatWidth-1:0] rd_beat_q;
  logic                     rd_last;
  jice_sched_pop_t          meta_rd_q;      // descriptor being read
  logic [AddrWidth-1:0] cpl_addr_rd_d;  // its completion record address
  logic [AddrWidth-1:0] cpl_addr_rd_q;
  logic [QueueWidth-1:0]    qid_a_q;        // descriptor being assembled
  logic [IdxWidth-1:0]      idx_a_q;
  logic                     err_a_q;
  logic [AddrWidth-1:0]     cpl_addr_a_q;
  logic                     rdv_q;          // read data valid this cycle
  logic [DescBeatWidth-1:0] rdb_q;          // beat of the read data
  logic a_done_d;
  logic a_done_q;
  logic [DescBits-1:0] a_q;  // assembled descriptor, bus order (the word registers below)
  logic [CreditWidth-1:0] credit_d;
  logic [CreditWidth-1:0] credit_q;
  logic                     pop_fire;
  logic                     dec_fire;
  logic                     fifo_in_ready;

  assign rd_last     = rd_active_q && (rd_beat_q == DescBeatWidth'(DescBeats - 1));
  assign pop_ready_o = (!rd_active_q || rd_last) && (credit_q < CreditWidth'(DecDepth)) && !hold_i;
  assign pop_fire    = pop_valid_i && pop_ready_o;
  assign dec_fire    = dec_valid_o && dec_ready_i;

  assign pf_rd_en_o   = rd_active_q;
  assign pf_rd_addr_o = {meta_rd_q.qid, meta_rd_q.slot, rd_beat_q};

  always_comb begin
    rd_active_d = rd_active_q;
    rd_beat_d   = rd_beat_q;
    if (rd_active_q) begin
      rd_beat_d = rd_beat_q + 1'b1;
      if (rd_last) begin
        rd_active_d = 1'b0;
        rd_beat_d   = '0;
      end
    end
    if (pop_fire) begin
      rd_active_d = 1'b1;
      rd_beat_d   = '0;
    end
  end

  assign cpl_addr_rd_d = meta_rd_q.cbase + AddrWidth'(meta_rd_q.cpl_offs);
  assign a_done_d      = rdv_q && (rdb_q == DescBeatWidth'(DescBeats - 1));

  always_comb begin
    credit_d = credit_q;
    if (pop_fire && !dec_fire) begin
      credit_d = credit_q + 1'b1;
    end else if (!pop_fire && dec_fire) begin
      credit_d = credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_beat_q   <= '0;
      rdv_q       <= 1'b0;
      rdb_q       <= '0;
      a_done_q    <= 1'b0;
      credit_q    <= '0;
    end else begin
      rd_active_q <= rd_active_d;
      rd_beat_q   <= rd_beat_d;
      rdv_q       <= rd_active_q;
      rdb_q       <= rd_beat_q;
      a_done_q    <= a_done_d;
      credit_q    <= credit_d;
    end
  end

  // Datapath registers. The completion address add runs while the descriptor is read; the
  // assembly copy of the record is taken in the last read cycle, before the next hand-over
  // overwrites meta_rd_q.
  // The wide banks (the record being read, the assembly record, each bus word of the assembled
  // descriptor) have their own clock gates; the enables come from registers and the pop.
  logic meta_clk;
  logic asm_hdr_clk;

  jice_clk_gate u_meta_cg (
    .clk_i    (clk_i),
    .en_i     (pop_fire),
    .test_en_i(test_en_i),
    .clk_o    (meta_clk)
  );

  always_ff @(posedge meta_clk) begin
    meta_rd_q <= pop_i;
  end

  logic cpl_addr_clk;

  jice_clk_gate u_cpl_addr_cg (
    .clk_i    (clk_i),
    .en_i     (rd_active_q),
    .test_en_i(test_en_i),
    .clk_o    (cpl_addr_clk)
  );

  always_ff @(posedge cpl_addr_clk) begin
    cpl_addr_rd_q <= cpl_addr_rd_d;
  end

  jice_clk_gate u_asm_hdr_cg (
    .clk_i    (clk_i),
    .en_i     (rd_last),
    .test_en_i(test_en_i),
    .clk_o    (asm_hdr_clk)
  );

  always_ff @(posedge asm_hdr_clk) begin
    qid_a_q      <= meta_rd_q.qid;
    idx_a_q      <= meta_rd_q.idx;
    err_a_q      <= meta_rd_q.err;
    cpl_addr_a_q <= cpl_addr_rd_q;
  end

  for (genvar b = 0; b < DescBeats; b++) begin : g_asm
    logic                 word_en;
    logic                 word_clk;
    logic [DataWidth-1:0] word_q;

    assign word_en = rdv_q && (rdb_q == DescBeatWidth'(b));

    jice_clk_gate u_word_cg (
      .clk_i    (clk_i),
      .en_i     (word_en),
      .test_en_i(test_en_i),
      .clk_o    (word_clk)
    );

    always_ff @(posedge word_clk) begin
      word_q <= pf_rd_data_i;
    end

    assign a_q[b*DataWidth+:DataWidth] = word_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  logic [63:0] w0;
  logic [63:0] w1;
  logic [63:0] w2;
  logic [63:0] w3;
  logic [63:0] w4;
  logic [63:0] w5;
  logic [63:0] w6;
  logic [63:0] w7;
  logic [IvLenWidth-1:0]  iv_len;
  logic [TagLenWidth-1:0] tag_len;
  logic [LenWidth-1:0] aad_len;
  logic [LenWidth-1:0] text_len;
  logic             gather;
  logic             gmac;
  logic             cmac;
  logic             iv_ptr_form;
  logic rsv_bad;
  logic iv_bad;
  logic tag_bad;
  logic ctx_bad;
  logic gmac_bad;
  logic addr_bad;
  logic list_bad;
  logic cmac_aad_bad;
  logic cmac_iv_bad;
  logic mac_len_bad;
  logic cmac_gmac_bad;
  logic gcm_addr_bad;
  logic cmac_addr_bad;
  logic gcm_list_bad;
  logic cmac_list_bad;
  jice_sched_desc_t desc;

  assign w0 = a_q[0*64+:64];
  assign w1 = a_q[1*64+:64];
  assign w2 = a_q[2*64+:64];
  assign w3 = a_q[3*64+:64];
  assign w4 = a_q[4*64+:64];
  assign w5 = a_q[5*64+:64];
  assign w6 = a_q[6*64+:64];
  assign w7 = a_q[7*64+:64];

  assign iv_len      = w0[DescIvLenLsb+:IvLenWidth];
  assign tag_len     = w0[DescTagLenLsb+:TagLenWidth];
  assign aad_len     = w0[DescAadLenLsb+:LenWidth];
  assign text_len    = w0[DescTextLenLsb+:LenWidth];
  assign gather      = w0[DescGatherBit];
  assign gmac        = w0[DescGmacBit];
  assign cmac        = w0[DescCmacBit];
  assign iv_ptr_form = (iv_len > IvLenWidth'(IvInlineBytes));

  // GCM checks (codes 1 to 7); a CMAC job skips the IV, tag length and GMAC checks and uses the
  // text and tag pointers only
  assign rsv_bad  = (|(w0 & DescW0Reserved)) || (|w1[63:CookieWidth]) ||
                    (!cmac && iv_ptr_form && (|w7));
  assign iv_bad   = !cmac &&
                    ((iv_len < IvLenWidth'(IvMinBytes)) || (iv_len > IvLenWidth'(IvMaxBytes)));
  assign tag_bad  = !cmac && !jice_tag_len_ok(tag_len);
  assign ctx_bad  = ({1'b0, w0[DescCtxLsb+:CtxWidth]} >= (CtxWidth + 1)'(NumContexts));
  assign gmac_bad = !cmac && gmac && (text_len != '0);

  assign gcm_addr_bad  = ((aad_len != '0) && jice_ptr_high(w2)) ||
                         ((text_len != '0) && (jice_ptr_high(w3) || jice_ptr_high(w4))) ||
                         jice_ptr_high(w5) || (iv_ptr_form && jice_ptr_high(w6));
  assign cmac_addr_bad = ((text_len != '0) && jice_ptr_high(w3)) || jice_ptr_high(w5);
  assign addr_bad      = cmac ? cmac_addr_bad : gcm_addr_bad;
  assign gcm_list_bad  = ((aad_len != '0) && (w2[ListAlignBits-1:0] != '0)) ||
                         ((text_len != '0) && ((w3[ListAlignBits-1:0] != '0) ||
                                               (w4[ListAlignBits-1:0] != '0)));
  assign cmac_list_bad = (text_len != '0) && (w3[ListAlignBits-1:0] != '0);
  assign list_bad      = gather && (cmac ? cmac_list_bad : gcm_list_bad);

  // CMAC checks (codes 8 to 11)
  assign cmac_aad_bad  = cmac && (aad_len != '0);
  assign cmac_iv_bad   = cmac && (iv_len != '0);
  assign mac_len_bad   = cmac && !jice_mac_len_ok(tag_len);
  assign cmac_gmac_bad = cmac && gmac;

  always_comb begin
    desc          = '0;
    desc.qid      = qid_a_q;
    desc.idx      = idx_a_q;
    desc.ctx      = w0[DescCtxLsb+:CtxIdxWidth];
    desc.dir      = w0[DescDirBit];
    desc.gmac     = gmac;
    desc.cmac     = cmac;
    desc.gather   = gather;
    desc.irq      = w0[DescIrqBit];
    desc.iv_len   = iv_len;
    desc.tag_len  = tag_len;
    desc.aad_len  = aad_len;
    desc.text_len = text_len;
    desc.cookie   = w1[CookieWidth-1:0];
    desc.aad_ptr  = w2[AddrWidth-1:0];
    desc.text_ptr = w3[AddrWidth-1:0];
    desc.out_ptr  = w4[AddrWidth-1:0];
    desc.tag_ptr  = w5[AddrWidth-1:0];
    desc.iv       = {w7, w6};
    desc.cpl_addr = cpl_addr_a_q;
    desc.status   = ST_OK;
    desc.detail   = MAL_NONE;
    if (err_a_q) begin
      // Contents unknown: no cookie and no interrupt request are taken from them
      desc.status = ST_DESC_RD_ERR;
      desc.cookie = '0;
      desc.irq    = 1'b0;
    end else if (rsv_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_RESERVED;
    end else if (iv_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_IV_LEN;
    end else if (tag_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_TAG_LEN;
    end else if (ctx_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_CTX;
    end else if (gmac_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_GMAC_TEXT;
    end else if (addr_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_ADDR;
    end else if (list_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_LIST;
    end else if (cmac_aad_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_CMAC_AAD;
    end else if (cmac_iv_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_CMAC_IV;
    end else if (mac_len_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_MAC_LEN;
    end else if (cmac_gmac_bad) begin
      desc.status = ST_MALFORMED;
      desc.detail = MAL_CMAC_GMAC;
    end
  end

  jice_fifo #(
    .T    (jice_sched_desc_t),
    .Depth(DecDepth)
  ) u_dec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (a_done_q),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (desc),
    .out_valid_o(dec_valid_o),
    .out_ready_i(dec_ready_i),
    .out_data_o (dec_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign empty_o = (credit_q == '0);

  // ---------------------------------------------------------------------------------------------
  // List walk request, in FIFO order
  // ---------------------------------------------------------------------------------------------
  assign walk_valid_o    = a_done_q && desc.gather && (desc.status == ST_OK);
  assign walk_o.qid      = desc.qid;
  assign walk_o.aad_ptr  = desc.aad_ptr;
  assign walk_o.text_ptr = desc.text_ptr;
  assign walk_o.out_ptr  = desc.out_ptr;
  assign walk_o.aad_len  = desc.aad_len;
  assign walk_o.text_len = desc.text_len;
  assign walk_o.out_list = !desc.cmac;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(CreditRange_A, credit_q <= CreditWidth'(DecDepth))
  // The credit reserved a FIFO entry for every assembled descriptor
  `JICE_ASSERT(FifoRoom_A, !a_done_q || fifo_in_ready)
  `JICE_ASSERT(CreditCoversPipe_A, !(rd_active_q || rdv_q || a_done_q) || (credit_q != '0))
  `JICE_ASSERT(PopWhenFree_A, !pop_fire || !rd_active_q || rd_last)
  `JICE_ASSERT(DecHold_A, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(dec_o))
  `JICE_ASSERT(NoPopOnHold_A, !(hold_i && pop_fire))
  // A CMAC job leaves with ST_OK only with its fields in range: no AAD, no IV, no GMAC bit, a
  // MAC length of 1..16
  logic cmac_out_ok;
  logic cmac_fields_ok;

  assign cmac_out_ok    = a_done_q && desc.cmac && (desc.status == ST_OK);
  assign cmac_fields_ok = (desc.aad_len == '0) && (desc.iv_len == '0) && !desc.gmac &&
                          jice_mac_len_ok(desc.tag_len);

  `JICE_ASSERT(CmacFieldsOk_A, cmac_out_ok |-> cmac_fields_ok)

endmodule : jice_sched_decode
