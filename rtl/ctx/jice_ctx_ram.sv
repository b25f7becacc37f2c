// Key RAM of the context store (jice_ram_1p, one SECDED-coded key word per context) and its
// port: key-load writes, inline frame-start reads, formatter reads, purge reads and ECC
// write-backs, in that priority; the formatter's response register and its skid register.
//
// Writes get their check bits on the way in; the word at the RAM output is decoded in the cycle
// it is used (single-bit errors corrected, uncorrectable words flagged: the formatter's record
// then has ecc_error set and nothing else; the inline word goes out corrected but unmasked, with
// the flag of each code word, for the PN unit's start decision). A used read that corrected a
// code word loads the corrected word into the free write-back register; it is written back in a
// cycle the port has no other user, or dropped by a key-load write to its context, a sweep or a
// key purge. A read in cycle t has its word at the RAM output in t + 1, where it goes into the
// formatter's response register (while that one is held, the skid register) or to the PN unit.
// While force_zero_i is high (zeroize all, reset sweep) reads return the zero word without the
// RAM. A formatter read is taken when its word will find a free response or skid register: one
// read per cycle while the formatter takes one response per cycle. A purge read only replaces
// the RAM output. The response and skid registers are zeroed when their word leaves and, while
// free, on rsp_clear_i; the write-back register when written or dropped.
// Latency: read taken at t, formatter response valid at t + 2, inline word at t + 1.
// Handshakes: valid/ready on the formatter requests and responses; the response is stable.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_ram
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned CtxDataBits = jice_ctx_used_bits(Cfg.GhashLanes),
  localparam int unsigned CtxEccWords = jice_ctx_ecc_words(Cfg.GhashLanes)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    test_en_i,  // forces the clock gate open
  // writes of the key-load control (the port is theirs in that cycle): the data bits
  input  logic                    wr_valid_i,
  input  logic [CtxIdxWidth-1:0]  wr_ctx_i,
  input  logic [CtxDataBits-1:0]  wr_data_i,
  // reads return the zero word without the RAM (zeroize all, reset sweep); the free response
  // register is zeroed during the reset sweep and on a key purge
  input  logic                    force_zero_i,
  input  logic                    rsp_clear_i,
  // inline frame-start read (taken when high) and its word in the next cycle: corrected, not
  // masked (ecc_error clear), with the uncorrectable flag of each code word
  input  logic                    inl_rd_i,
  input  logic [CtxIdxWidth-1:0]  inl_rd_ctx_i,
  output logic                    inl_word_valid_o,
  output jice_ctx_t               inl_word_ctx_o,
  output logic [CtxIvBaseBits-1:0] inl_word_iv_base_o,
  output jice_policy_t            inl_word_policy_o,
  output logic [CtxEccWords-1:0]  inl_word_uncorr_o,
  // formatter context reads and responses
  input  logic                    fmt_req_valid_i,
  output logic                    fmt_req_ready_o,
  input  logic [CtxIdxWidth-1:0]  fmt_req_ctx_i,
  output logic                    fmt_rsp_valid_o,
  input  logic                    fmt_rsp_ready_i,
  output jice_ctx_t               fmt_rsp_o,
  output jice_policy_t            fmt_rsp_policy_o,
  // purge read of the RAM output, and a RAM read of this cycle (any requester)
  input  logic                    purge_req_i,
  input  logic [CtxIdxWidth-1:0]  purge_ctx_i,
  output logic                    ram_rd_o,
  // key RAM reads of this cycle whose word was used: corrected, uncorrectable (with the
  // context read and its first uncorrectable code word)
  output logic                    ecc_corr_o,
  output logic                    ecc_uncorr_o,
  output logic [CtxIdxWidth-1:0]  ecc_err_ctx_o,
  output logic [EccCodeWordBits-1:0] ecc_err_word_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  // The RAM wrapper needs two words at least: with one context, address 0 only is used
  localparam int unsigned RamDepth = (NumContexts > 1) ? NumContexts : 2;
  // Key word layout (jice_ctx_pkg)
  localparam int unsigned CtxCtrlLsb = jice_ctx_ctrl_lsb(Cfg.GhashLanes);
  localparam int unsigned CtxIvBaseLsb = CtxCtrlLsb + CtxIvBaseOfs;
  localparam int unsigned CtxPolicyLsb = CtxCtrlLsb + CtxPolicyOfs;
  localparam int unsigned CtxInstalledBit = CtxCtrlLsb + CtxInstalledOfs;
  localparam int unsigned CtxKeySizeLsb = CtxCtrlLsb + CtxKeySizeOfs;
  // SECDED code words of the data bits, check bits from CtxEccLsb
  localparam int unsigned CtxWordWidth = jice_ctx_word_width(Cfg.GhashLanes);
  localparam int unsigned CtxEccLsb = jice_ctx_ecc_lsb(Cfg.GhashLanes);
  localparam int unsigned EccPadBits = CtxEccWords * EccDataBits;

  typedef logic [CtxDataBits-1:0] ctx_data_t;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  localparam bit FoldOk = (EccHammingBits >= EccFoldCtxBits - 1) &&
                          (CtxIdxWidth <= EccFoldCtxBits) && (CtxEccWords <= EccPnWordBase);

  `JICE_STATIC_ASSERT(FoldCheck_A, FoldOk,
                      "the address fold needs 7 Hamming check bits and at most 8 context bits")
  `JICE_STATIC_ASSERT(CodeWordsCheck_A, CtxEccWords <= 2 ** EccCodeWordBits,
                      "too many code words for the ECC error capture")
  `JICE_STATIC_ASSERT(WordCheck_A, CtxWordWidth >= CtxEccLsb + EccCheckBits * CtxEccWords,
                      "key word too narrow for the check bits of Cfg.GhashLanes H powers")

  // The fields of a key word that the formatter and the inline port use
  function automatic jice_ctx_t ctx_unpack(ctx_data_t w);
    jice_ctx_t c;
    c.ecc_error = 1'b0;
    c.installed = w[CtxInstalledBit];
    c.key_size  = jice_key_size_e'(w[CtxKeySizeLsb+:2]);
    c.key       = w[CtxKeyLsb+:KeyBits];
    for (int unsigned i = 0; i < Cfg.GhashLanes; i++) begin
      c.hpow[i] = w[CtxHpowLsb+BlockBits*i+:BlockBits];
    end
    return c;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the word
  logic [CtxWordWidth-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtxWordWidth-1:0] ram_wdata;
  logic [EccPadBits-1:0] wr_data_pad;
  logic [EccCheckBits*CtxEccWords-1:0] wr_check;
  logic [EccPadBits-1:0] rd_data_pad;
  /* verilator lint_off UNUSEDSIGNAL */  // bits of the shortened last code word
  logic [EccPadBits-1:0] rd_fixed_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtxEccWords-1:0] cw_corr;
  logic [CtxEccWords-1:0] cw_uncorr;
  ctx_data_t word_data;  // the RAM output, corrected
  logic word_bad;  // the RAM output has an uncorrectable code word
  logic word_used;  // a formatter or inline read uses the RAM output
  logic ram_req;
  logic ram_we;
  logic [CtxIdxWidth-1:0] ram_addr;
  logic inl_ram;  // the inline read uses the RAM
  logic fmt_room;  // room for the word of a formatter read taken in this cycle
  logic fmt_take;
  logic fmt_ram;  // the formatter read uses the RAM
  logic purge_ram;

  // Read stage registers: whose read the RAM output holds, of which context, and reads
  // answered with zero
  logic fmt_c_q;
  logic fmt_c_zero_q;
  logic inl_c_q;
  logic inl_c_zero_q;
  logic [CtxIdxWidth-1:0] rd_ctx_q;
  logic [1:0] rd_par_q;  // parities of the read's context for its address fold

  jice_ctx_t word_fields;  // the corrected word unpacked, not masked
  jice_ctx_t word_ctx;
  jice_policy_t word_policy;
  jice_ctx_t c_rec;  // the formatter's record of the word at the RAM output
  jice_policy_t c_policy;

  // Formatter response register and skid register (the skid holds a word only while the
  // response register holds one)
  logic rsp_taken;
  logic rsp_valid_d;
  logic rsp_valid_q;
  logic rsp_load;
  logic rsp_clk;
  jice_ctx_t rsp_d;
  jice_ctx_t rsp_q;
  jice_policy_t rsp_policy_d;
  jice_policy_t rsp_policy_q;
  logic skid_valid_d;
  logic skid_valid_q;
  logic skid_load;
  logic skid_clk;
  jice_ctx_t skid_d;
  jice_ctx_t skid_q;
  jice_policy_t skid_policy_d;
  jice_policy_t skid_policy_q;

  // ECC write-back register
  logic scrub_valid_d;
  logic scrub_valid_q;
  logic scrub_load;
  logic scrub_clk;
  logic scrub_take;  // the corrected word at the RAM output is kept for the write-back
  logic scrub_drop;  // a key-load write to its context, a sweep or a key purge drops it
  logic scrub_wr;  // the write-back of this cycle
  logic [CtxIdxWidth-1:0] scrub_ctx_q;
  ctx_data_t scrub_data_d;
  ctx_data_t scrub_data_q;
  ctx_data_t ram_wr_data;
  logic [CtxIdxWidth-1:0] ram_wr_ctx;  // the context of the write: its address fold

  // Room for a formatter read taken now: its word reaches the RAM output in the next cycle and
  // needs a free response or skid register then. Both are free, or one is and no other word is
  // on its way, or the response leaves in this cycle (the skid register then takes the word at
  // the RAM output, and the response register the skid's).
  assign rsp_taken = rsp_valid_q && fmt_rsp_ready_i;
  assign fmt_room  = !rsp_valid_q || rsp_taken || (!skid_valid_q && !fmt_c_q);

  assign inl_ram         = inl_rd_i && !force_zero_i;
  assign fmt_req_ready_o = fmt_room && (force_zero_i || (!wr_valid_i && !inl_rd_i));
  assign fmt_take        = fmt_req_valid_i && fmt_req_ready_o;
  assign fmt_ram         = fmt_take && !force_zero_i;
  assign purge_ram       = purge_req_i && !wr_valid_i && !inl_ram && !fmt_ram;
  // The write-back takes a cycle that no requester, no key-load write and no purge read uses;
  // it never holds a read. A drop comes only with a key-load write or a sweep (the port is not
  // free then) or with the key purge.
  assign scrub_wr        = scrub_valid_q && !scrub_drop && !wr_valid_i && !inl_ram && !fmt_ram &&
                           !purge_req_i && !force_zero_i;

  assign ram_req  = wr_valid_i || inl_ram || fmt_ram || purge_ram || scrub_wr;
  assign ram_we   = wr_valid_i || scrub_wr;
  assign ram_rd_o = inl_ram || fmt_ram || purge_ram;

  always_comb begin
    ram_addr = purge_ctx_i;
    if (wr_valid_i) begin
      ram_addr = wr_ctx_i;
    end else if (inl_ram) begin
      ram_addr = inl_rd_ctx_i;
    end else if (fmt_ram) begin
      ram_addr = fmt_req_ctx_i;
    end else if (scrub_wr) begin
      ram_addr = scrub_ctx_q;
    end
  end

  // SECDED: check bits of every code word on the way in, decode of the RAM output. The write
  // data come from registers (the key-load word or the write-back register); the decode sits
  // between the RAM output and the response registers (an XOR tree of about 36 inputs, the
  // syndrome compare and one XOR per bit).
  assign ram_wr_data = wr_valid_i ? wr_data_i : scrub_data_q;
  assign ram_wr_ctx  = wr_valid_i ? wr_ctx_i : scrub_ctx_q;
  assign wr_data_pad = EccPadBits'(ram_wr_data);
  assign rd_data_pad = EccPadBits'(ram_rdata[CtxDataBits-1:0]);

  always_comb begin
    ram_wdata                  = '0;
    ram_wdata[CtxDataBits-1:0] = ram_wr_data;
    ram_wdata[CtxEccLsb+:EccCheckBits*CtxEccWords] = wr_check;
  end

  // The address of the write, and of the read (rd_ctx_q), is folded into the check bits of each
  // code word (jice_ctx_pkg): a word read from another row decodes as uncorrectable. Both folds
  // come from registers; the read's parities are registered with its context, so its fold adds
  // one XOR input to each check bit.
  for (genvar i = 0; i < CtxEccWords; i++) begin : g_ecc
    logic [EccCheckBits-1:0] enc_check;
    logic [EccCheckBits-1:0] rd_check;

    jice_secded_enc #(
      .DataWidth(EccDataBits)
    ) u_enc (
      .data_i (wr_data_pad[EccDataBits*i+:EccDataBits]),
      .check_o(enc_check)
    );

    assign wr_check[EccCheckBits*i+:EccCheckBits] =
        enc_check ^ jice_ctx_ecc_fold(i, EccFoldCtxBits'(ram_wr_ctx));
    assign rd_check = ram_rdata[CtxEccLsb+EccCheckBits*i+:EccCheckBits] ^
                      jice_ctx_ecc_fold_reg(i, EccFoldCtxBits'(rd_ctx_q), rd_par_q);

    jice_secded_dec #(
      .DataWidth(EccDataBits)
    ) u_dec (
      .data_i         (rd_data_pad[EccDataBits*i+:EccDataBits]),
      .check_i        (rd_check),
      .data_o         (rd_fixed_pad[EccDataBits*i+:EccDataBits]),
      .corrected_o    (cw_corr[i]),
      .uncorrectable_o(cw_uncorr[i])
    );
  end

  assign word_data = rd_fixed_pad[CtxDataBits-1:0];
  assign word_bad  = |cw_uncorr;

  // Every read refreshes the output of every macro of the grid: after the purge read no macro
  // output keeps a word read before a zeroize (one row in the shipped configurations)
  jice_ram_1p #(
    .Depth      (RamDepth),
    .Width      (CtxWordWidth),
    .ReadAllRows(1'b1)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .req_i    (ram_req),
    .we_i     (ram_we),
    .addr_i   (ram_addr),
    .wdata_i  (ram_wdata),
    .rdata_o  (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_c_q      <= 1'b0;
      fmt_c_zero_q <= 1'b0;
      inl_c_q      <= 1'b0;
      inl_c_zero_q <= 1'b0;
    end else begin
      fmt_c_q      <= fmt_take;
      fmt_c_zero_q <= fmt_take && force_zero_i;
      inl_c_q      <= inl_rd_i;
      inl_c_zero_q <= inl_rd_i && force_zero_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ctx_q <= '0;
      rd_par_q <= '0;
    end else if (ram_rd_o) begin
      rd_ctx_q <= ram_addr;
      rd_par_q <= jice_ctx_ecc_fold_par(EccFoldCtxBits'(ram_addr));
    end
  end

  // The word at the RAM output, corrected and unpacked. The formatter's record of an
  // uncorrectable word has ecc_error set and nothing else. The inline word is not masked here:
  // the OR over all code words and its fanout to every key bit would sit in series with the PN
  // unit's start decision, which masks the word anyway (no start decision lets a key through
  // with a flagged code word); the PN unit takes the flag of each code word into that decision.
  assign word_fields = ctx_unpack(word_data);

  always_comb begin
    word_ctx           = '0;
    word_ctx.ecc_error = 1'b1;
    if (!word_bad) begin
      word_ctx = word_fields;
    end
  end

  assign word_policy = word_bad ? '0 : jice_policy_t'(word_data[CtxPolicyLsb+:CtxPolicyBits]);

  // Reads counted: those whose word is used (not the purge read, not the zero answers)
  assign word_used    = (fmt_c_q && !fmt_c_zero_q) || (inl_c_q && !inl_c_zero_q);
  assign ecc_corr_o   = word_used && (|cw_corr) && !word_bad;
  assign ecc_uncorr_o = word_used && word_bad;
  assign ecc_err_ctx_o = rd_ctx_q;

  // The first code word with an uncorrectable syndrome (for the error capture register only)
  always_comb begin
    ecc_err_word_o = '0;
    for (int i = CtxEccWords - 1; i >= 0; i--) begin
      if (cw_uncorr[i]) begin
        ecc_err_word_o = EccCodeWordBits'(i);
      end
    end
  end

  assign inl_word_valid_o  = inl_c_q;
  assign inl_word_ctx_o    = inl_c_zero_q ? '0 : word_fields;
  assign inl_word_iv_base_o = inl_c_zero_q ? '0 : word_data[CtxIvBaseLsb+:CtxIvBaseBits];
  assign inl_word_policy_o = inl_c_zero_q ? '0 :
                             jice_policy_t'(word_data[CtxPolicyLsb+:CtxPolicyBits]);
  assign inl_word_uncorr_o = inl_c_zero_q ? '0 : cw_uncorr;

  // The formatter's record of the word at the RAM output (zero for a read answered zero)
  always_comb begin
    c_rec    = '0;
    c_policy = '0;
    if (!fmt_c_zero_q) begin
      c_rec    = word_ctx;
      c_policy = word_policy;
    end
  end

  // Response register: loaded from the skid register or the RAM output, zeroed when the
  // formatter takes it with no word behind it (no copy of a key stays behind its job), and while
  // free on rsp_clear_i
  always_comb begin
    rsp_valid_d  = rsp_valid_q;
    rsp_load     = 1'b0;
    rsp_d        = '0;
    rsp_policy_d = '0;
    if (!rsp_valid_q || rsp_taken) begin
      if (skid_valid_q) begin
        rsp_valid_d  = 1'b1;
        rsp_load     = 1'b1;
        rsp_d        = skid_q;
        rsp_policy_d = skid_policy_q;
      end else if (fmt_c_q) begin
        rsp_valid_d  = 1'b1;
        rsp_load     = 1'b1;
        rsp_d        = c_rec;
        rsp_policy_d = c_policy;
      end else if (rsp_valid_q || rsp_clear_i) begin
        rsp_valid_d = 1'b0;
        rsp_load    = 1'b1;
      end
    end
  end

  // Skid register: takes the word at the RAM output while the response register stays held or
  // passes its own word on; zeroed when its word moves on, and while free on rsp_clear_i
  always_comb begin
    skid_valid_d  = skid_valid_q;
    skid_load     = 1'b0;
    skid_d        = '0;
    skid_policy_d = '0;
    if (fmt_c_q && rsp_valid_q && (!rsp_taken || skid_valid_q)) begin
      skid_valid_d  = 1'b1;
      skid_load     = 1'b1;
      skid_d        = c_rec;
      skid_policy_d = c_policy;
    end else if (skid_valid_q && rsp_taken) begin
      skid_valid_d = 1'b0;
      skid_load    = 1'b1;
    end else if (rsp_clear_i && !skid_valid_q) begin
      skid_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      rsp_valid_q  <= rsp_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  jice_clk_gate u_rsp_cg (
    .clk_i    (clk_i),
    .en_i     (rsp_load),
    .test_en_i(test_en_i),
    .clk_o    (rsp_clk)
  );

  always_ff @(posedge rsp_clk) begin
    rsp_q        <= rsp_d;
    rsp_policy_q <= rsp_policy_d;
  end

  jice_clk_gate u_skid_cg (
    .clk_i    (clk_i),
    .en_i     (skid_load),
    .test_en_i(test_en_i),
    .clk_o    (skid_clk)
  );

  always_ff @(posedge skid_clk) begin
    skid_q        <= skid_d;
    skid_policy_q <= skid_policy_d;
  end

  assign fmt_rsp_valid_o  = rsp_valid_q;
  assign fmt_rsp_o        = rsp_q;
  assign fmt_rsp_policy_o = rsp_policy_q;

  // ECC write-back. The word at the RAM output was read in the cycle before; a key-load write
  // to its context in this cycle makes it stale, so it is not kept then. A kept word is dropped
  // by a later key-load write to its context (the new word must not be overwritten), by a
  // sweep and by the key purge (a dropped write-back is made again at the next read that
  // corrects the word). One word at a time: a correction found while the register is full is
  // written back after a later read of its word.
  assign scrub_take = word_used && (|cw_corr) && !word_bad && !scrub_valid_q && !force_zero_i &&
                      !(wr_valid_i && (wr_ctx_i == rd_ctx_q)) && !rsp_clear_i;
  assign scrub_drop = scrub_valid_q &&
                      ((wr_valid_i && (wr_ctx_i == scrub_ctx_q)) || force_zero_i || rsp_clear_i);

  always_comb begin
    scrub_valid_d = scrub_valid_q;
    scrub_load    = 1'b0;
    scrub_data_d  = '0;
    if (scrub_take) begin
      scrub_valid_d = 1'b1;
      scrub_load    = 1'b1;
      scrub_data_d  = word_data;
    end else if (scrub_wr || scrub_drop) begin
      scrub_valid_d = 1'b0;
      scrub_load    = 1'b1;
    end else if (rsp_clear_i && !scrub_valid_q) begin
      scrub_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_valid_q <= 1'b0;
    end else begin
      scrub_valid_q <= scrub_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_ctx_q <= '0;
    end else if (scrub_take) begin
      scrub_ctx_q <= rd_ctx_q;
    end
  end

  jice_clk_gate u_scrub_cg (
    .clk_i    (clk_i),
    .en_i     (scrub_load),
    .test_en_i(test_en_i),
    .clk_o    (scrub_clk)
  );

  always_ff @(posedge scrub_clk) begin
    scrub_data_q <= scrub_data_d;
  end

  `JICE_ASSERT(ReqStable_A, fmt_req_valid_i && !fmt_req_ready_o |=> fmt_req_valid_i && $stable
                            (fmt_req_ctx_i))
  `JICE_ASSERT(RspStable_A, fmt_rsp_valid_o && !fmt_rsp_ready_i |=> fmt_rsp_valid_o && $stable
                            (fmt_rsp_o) && $stable(fmt_rsp_policy_o))
  // A word at the RAM output always finds a free response or skid register: none is lost
  `JICE_ASSERT(RspRoom_A, fmt_c_q |-> !rsp_valid_q || rsp_taken || !skid_valid_q)
  `JICE_ASSERT(SkidBehindRsp_A, skid_valid_q |-> rsp_valid_q)
  // The inline read takes the port only when no write does
  `JICE_ASSERT(InlNoWrite_A, inl_ram |-> !wr_valid_i)
  `JICE_ASSERT(OnePortUser_A, $onehot0({wr_valid_i, inl_ram, fmt_ram, purge_ram, scrub_wr}))
  `JICE_ASSERT(ScrubRange_A, scrub_valid_q |-> 32'(scrub_ctx_q) < NumContexts)
  `JICE_ASSERT(ReadRange_A, fmt_take |-> 32'(fmt_req_ctx_i) < NumContexts)
  `JICE_ASSERT(InlReadRange_A, inl_rd_i |-> 32'(inl_rd_ctx_i) < NumContexts)
  `JICE_ASSERT(WriteRange_A, wr_valid_i |-> 32'(wr_ctx_i) < NumContexts)
  // A record with an uncorrectable error carries no key, no H and no policy
  logic rsp_empty;
  assign rsp_empty = (fmt_rsp_o.key == '0) && (fmt_rsp_o.hpow == '0) && (fmt_rsp_policy_o == '0);
  `JICE_ASSERT(BadRecordNoKey_A, fmt_rsp_valid_o && fmt_rsp_o.ecc_error |-> rsp_empty)

endmodule : jice_ctx_ram
