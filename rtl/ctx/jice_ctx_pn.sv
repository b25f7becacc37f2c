// PN unit of the context store: the inline port's frame start and frame end on the PN RAM
// (jice_ram_1p, one SECDED-coded jice_ctx_pn_t per context) through a three-stage
// read-modify-write pipeline, with the key-load PN operations in the same pipeline.
//
// R (request taken): the PN word is read (frame start, frame end, key-load operation); a frame
// start also reads its key word in the key RAM. C: the words are decoded; start errors, the
// frame's 64-bit PN (transmit PN, or the XPN recovery from the lowest acceptable PN), its IV,
// the replay check and the new word are decided and registered into the responses and W. W: the
// new (or corrected) word is written with its check bits and forwarded to the operation in C.
// A validated frame's replay candidate max(0, PN + 1 - window) is formed the cycle after C and
// queued beside its frame-FIFO entry, so the frame end makes compares only. A key-load write
// (install, zeroize one) keeps the replaced lowest PN for the validated frames that started
// before it (marked in the frame FIFO); zeroize all marks every open frame and keeps no state.
// W also carries the PN-operation result and the PN of the threshold compare (jice_ctx_pn_event).
// Latency: frame start taken at t, response at t + 2; frame end taken at t, response at t + 2;
// a key-load operation in R at t is in W (result) at t + 2.
// Handshakes: valid/ready; one start and one end per 3 cycles at most (response register free,
// none of the kind in C); a frame end taken at most InlEndWaitMax (4) cycles after it is offered.
// c_busy_o (C holds an operation: a W write may follow) lets the sequencer issue a key-load
// operation only into an R slot without a W write, and forms the start hold of the inline port.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_pn
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // validated frames with crypto work between frame start and frame end
  parameter int unsigned InlFrames = 32,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned CtxEccWords = jice_ctx_ecc_words(Cfg.GhashLanes)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,  // forces the clock gates open
  // inline frame start
  input  logic                   start_req_valid_i,
  output logic                   start_req_ready_o,
  input  jice_inl_start_req_t    start_req_i,
  output logic                   start_rsp_valid_o,
  input  logic                   start_rsp_ready_i,
  output jice_inl_start_rsp_t    start_rsp_o,
  output jice_ctx_t              start_rsp_ctx_o,
  // inline frame end (replay read-modify-write)
  input  logic                   end_req_valid_i,
  output logic                   end_req_ready_o,
  input  jice_inl_end_req_t      end_req_i,
  output logic                   end_rsp_valid_o,
  input  logic                   end_rsp_ready_i,
  output jice_inl_end_rsp_t      end_rsp_o,
  // key RAM: port taken by a write, zero words, the start read and its word a cycle later
  // (corrected, not masked; the uncorrectable flag of each of its code words)
  input  logic                   key_busy_i,
  input  logic                   force_zero_i,
  output logic                   key_rd_o,
  output logic [CtxIdxWidth-1:0] key_rd_ctx_o,
  input  logic                   key_word_valid_i,
  input  jice_ctx_t              key_word_ctx_i,
  input  logic [CtxIvBaseBits-1:0] key_word_iv_base_i,
  input  jice_policy_t           key_word_policy_i,
  input  logic [CtxEccWords-1:0] key_word_uncorr_i,
  // key-load operations: install or zeroize one (PN_OP_SET with the whole word), the PN sets
  // (value already at least 1) and the read, offered only in a cycle after c_busy_o was low, so
  // that their cycle has no W write; zeroize all (every open validated frame marked); sweep writes
  input  logic                   set_valid_i,
  input  jice_ctx_pn_op_e        set_op_i,
  input  logic [CtxIdxWidth-1:0] set_ctx_i,
  input  jice_ctx_pn_t           set_word_i,
  input  logic [KlPnBits-1:0]    set_pn_i,
  // result of a key-load operation in W: status (KLR_OK, KLR_BAD_PN, KLR_ECC_ERR) and the word
  output logic                   op_rsp_valid_o,
  output jice_kl_status_e        op_rsp_status_o,
  output jice_ctx_pn_t           op_rsp_word_o,
  // threshold compare of the word in W: clear the context's flag (install, zeroize one), then
  // compare its transmit PN (the PN a protect took, an install's or a set's new value)
  output logic                   thr_clear_o,
  output logic                   thr_check_o,
  output logic [CtxIdxWidth-1:0] thr_ctx_o,
  output logic                   thr_xpn_o,
  output logic [PnStateBits-1:0] thr_pn_o,
  input  logic                   mark_all_i,
  input  logic                   rsp_clear_i,  // reset sweep, key purge: zero the free responses
  input  logic                   sweep_wr_i,
  input  logic [CtxIdxWidth-1:0] sweep_ctx_i,
  // frames with crypto work: a start was answered (key and H left for the inline port), and
  // room for one more in the store's open-frame FIFO
  output logic                   crypto_start_o,
  output logic [CtxIdxWidth-1:0] crypto_start_ctx_o,
  input  logic                   open_room_i,
  // an operation is in C: its W write, if any, comes in the next cycle (register); the
  // sequencer waits to issue a key-load operation (the R slot follows an empty C); no frame
  // start is taken in the next cycle (for the inline port's admission)
  output logic                   c_busy_o,
  input  logic                   kl_prep_i,
  output logic                   start_hold_o,
  // validated frames that started before the last key-load write still wait for their end
  output logic                   stale_pending_o,
  // PN RAM reads of this cycle (C) whose word was used: corrected, uncorrectable (with the
  // context read and its first uncorrectable code word)
  output logic                   ecc_corr_o,
  output logic                   ecc_uncorr_o,
  output logic [CtxIdxWidth-1:0] ecc_err_ctx_o,
  output logic [EccCodeWordBits-1:0] ecc_err_word_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  localparam int unsigned RamDepth = (NumContexts > 1) ? NumContexts : 2;
  localparam int unsigned EccPadBits = PnEccWords * EccDataBits;
  // PN + 1 - window, from -2^32 to 2^64: the replay candidate before it is clamped at zero
  localparam int unsigned CandSumBits = PnStateBits + 1;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(FoldCheck_A,
                      (EccHammingBits >= EccFoldCtxBits - 1) && (CtxIdxWidth <= EccFoldCtxBits),
                      "the address fold needs 7 Hamming check bits and at most 8 context bits")
  `JICE_STATIC_ASSERT(FramesCheck_A, (InlFrames >= 4) && (InlFrames <= 256),
                      "InlFrames must be 4..256")

  // ---------------------------------------------------------------------------------------------
  // R: requests
  // ---------------------------------------------------------------------------------------------
  logic [CtxIdxWidth-1:0] start_ctx;
  logic [CtxIdxWidth-1:0] end_ctx;
  logic start_pn_rd;  // the start needs the PN word
  logic start_take;
  logic end_take;
  logic end_stale;  // the frame started before the last key-load write of its context
  logic frame_room;
  logic r_slot_taken;  // a key-load operation or the mark of zeroize all takes the R slot
  logic end_slot_free;  // nothing but a frame start keeps a frame end from the R slot
  logic end_first;  // a frame end refused in the previous cycle goes before a frame start
  logic end_wait_q;
  logic frames_head_valid;
  logic [CtxIdxWidth-1:0] frames_head_ctx;
  logic frames_push;
  logic frames_mark;
  logic cand_out_valid;
  logic [PnStateBits-1:0] cand_head;

  // C stage register
  logic c_valid_q;
  logic c_load;
  jice_ctx_pn_op_e c_op_d;
  jice_ctx_pn_op_e c_op_q;
  logic [CtxIdxWidth-1:0] c_ctx_d;
  logic c_dir_q;
  logic c_forced_q;
  logic [KlPnBits-1:0] c_pn_q;  // start: the SecTAG's 32 bits; end: the frame's PN; set: value
  logic c_ok_q;
  logic c_stale_q;
  logic [PnStateBits-1:0] c_cand_q;  // frame end: its queued replay candidate
  jice_ctx_pn_t c_set_q;
  logic c_start;
  logic c_end;
  logic c_set;  // install or zeroize one
  logic c_kl;  // any key-load operation
  logic c_clk;

  // W stage register
  logic w_write_d;
  logic w_write_q;
  logic [CtxIdxWidth-1:0] w_ctx_q;
  jice_ctx_pn_t w_word_d;
  jice_ctx_pn_t w_word_q;
  logic w_tx_inc_d;
  logic w_tx_inc_q;
  logic [PnStateBits-1:0] w_tx_next_inc_d;
  logic [PnStateBits-1:0] w_tx_next_inc_q;
  jice_ctx_pn_t w_word;  // the word W writes: w_word_q, its transmit next PN incremented or not
  logic w_clk;
  logic w_kl_d;  // W holds the result of a key-load operation
  logic w_kl_q;
  jice_kl_status_e w_status_d;
  jice_kl_status_e w_status_q;
  logic w_thr_clear_d;
  logic w_thr_clear_q;
  logic w_thr_check_d;
  logic w_thr_check_q;

  // Response registers
  logic start_rsp_valid_q;
  logic end_rsp_valid_q;

  assign start_ctx     = start_req_i.ctx[CtxIdxWidth-1:0];
  assign end_ctx       = end_req_i.ctx[CtxIdxWidth-1:0];
  assign start_pn_rd   = !force_zero_i;
  assign c_start       = c_valid_q && (c_op_q == PN_OP_START);
  assign c_end         = c_valid_q && (c_op_q == PN_OP_END);
  assign c_set         = c_valid_q && (c_op_q == PN_OP_SET);
  assign c_kl          = c_valid_q && (c_op_q != PN_OP_START) && (c_op_q != PN_OP_END);

  // A key-load operation takes the R slot; the first cycle of zeroize all takes it from frame
  // ends (their mark would miss the frame being popped; a start in that cycle is answered from
  // zero words and reads nothing). A read needs the PN port free of W writes and of the sweep
  // (a frame end of a frame marked stale reads nothing). A key-load operation is issued only in
  // a cycle whose previous cycle had an empty C (c_busy_o low), so it finds the PN port free of
  // W writes for its read.
  // Frame starts go first in the first cycle of a frame end; a frame end refused once goes
  // before a start (end_first). Otherwise a start, a key-load operation's R slot, the W writes
  // of both and the next start would hold a frame end for five cycles in a row, past the
  // inline port's validate hold. With it the worst is a start taken as the end is offered, the
  // key-load operation's R slot, the start's W write and the operation's: taken after 4 cycles
  // (InlEndWaitMax, asserted below). Each kind takes at most one request per 3 cycles.
  // Every start refused is foreseen a cycle ahead from registers (the store's start hold): a
  // key-load operation's R slot (kl_prep_i), a W write (an operation in C) and end_first (a
  // frame end offered in the previous cycle: the port's request register).
  assign r_slot_taken      = set_valid_i || mark_all_i;
  assign end_slot_free     = !r_slot_taken && !end_rsp_valid_q && !c_end &&
                             (end_stale || (!w_write_q && !sweep_wr_i));
  assign end_first         = end_wait_q && end_slot_free;
  assign start_req_ready_o = !set_valid_i && !start_rsp_valid_q && !c_start && frame_room &&
                             open_room_i && (force_zero_i || !key_busy_i) && !end_first &&
                             (!start_pn_rd || (!w_write_q && !sweep_wr_i));
  assign start_take        = start_req_valid_i && start_req_ready_o;
  assign end_req_ready_o   = end_slot_free && !start_take;
  assign end_take          = end_req_valid_i && end_req_ready_o;

  // The request stays offered until taken (EndReqStable_A)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_wait_q <= 1'b0;
    end else begin
      end_wait_q <= end_req_valid_i && !end_req_ready_o;
    end
  end

  assign key_rd_o     = start_take;
  assign key_rd_ctx_o = start_ctx;

  // ---------------------------------------------------------------------------------------------
  // PN RAM port: sweep writes, W writes, then the read of the request taken; SECDED code words
  // ---------------------------------------------------------------------------------------------
  logic pn_rd;
  logic pn_req;
  logic pn_we;
  logic [CtxIdxWidth-1:0] pn_addr;
  jice_ctx_pn_t pn_wdata;
  logic [PnRamWidth-1:0] pn_ram_wdata;
  logic [PnRamWidth-1:0] pn_ram_rdata;
  logic [EccPadBits-1:0] pn_wdata_pad;
  logic [EccPadBits-1:0] pn_rdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */  // bits of the shortened last code word
  logic [EccPadBits-1:0] pn_fixed_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PnEccWords-1:0] pn_cw_corr;
  logic [PnEccWords-1:0] pn_cw_uncorr;
  jice_ctx_pn_t pn_rdata;  // the RAM output, corrected
  logic c_rd_q;  // the operation in C read the PN RAM
  logic [CtxIdxWidth-1:0] pn_wr_ctx;  // the context of the write: its address fold
  logic [CtxIdxWidth-1:0] c_ctx_q;  // the context of the operation in C (its read's address)
  logic [1:0] c_par_q;  // parities of that context for the read's address fold

  // The transmit PN increment of a protect start is chosen here, in W, from registers: the
  // start decision in C (key word decode, flags of all its code words, policy) then ends at one
  // flop instead of running into the increment's carry chain
  always_comb begin
    w_word         = w_word_q;
    w_word.tx_next = w_tx_inc_q ? w_tx_next_inc_q : w_word_q.tx_next;
  end

  assign pn_we  = sweep_wr_i || w_write_q;
  assign pn_rd  = (end_take && !end_stale) || (start_take && start_pn_rd) || set_valid_i;
  assign pn_req = pn_we || pn_rd;

  always_comb begin
    pn_addr  = end_ctx;
    pn_wdata = w_word;
    if (sweep_wr_i) begin
      pn_addr  = sweep_ctx_i;
      pn_wdata = '0;
    end else if (w_write_q) begin
      pn_addr = w_ctx_q;
    end else if (set_valid_i) begin
      pn_addr = set_ctx_i;
    end else if (start_take) begin
      pn_addr = start_ctx;
    end
  end

  assign pn_wr_ctx    = sweep_wr_i ? sweep_ctx_i : w_ctx_q;
  assign pn_wdata_pad = EccPadBits'(pn_wdata);
  assign pn_rdata_pad = EccPadBits'(pn_ram_rdata[PnWordWidth-1:0]);

  // The address of the write, and of the read (the context in C, with its parities registered
  // beside it), is folded into the check bits of each code word, word index EccPnWordBase + i
  // (jice_ctx_pkg): a word read from another row decodes as uncorrectable
  for (genvar i = 0; i < PnEccWords; i++) begin : g_ecc
    logic [EccCheckBits-1:0] enc_check;
    logic [EccCheckBits-1:0] rd_check;

    jice_secded_enc #(
      .DataWidth(EccDataBits)
    ) u_enc (
      .data_i (pn_wdata_pad[EccDataBits*i+:EccDataBits]),
      .check_o(enc_check)
    );

    assign pn_ram_wdata[PnWordWidth+EccCheckBits*i+:EccCheckBits] =
        enc_check ^ jice_ctx_ecc_fold(EccPnWordBase + i, EccFoldCtxBits'(pn_wr_ctx));
    assign rd_check = pn_ram_rdata[PnWordWidth+EccCheckBits*i+:EccCheckBits] ^
                      jice_ctx_ecc_fold_reg(EccPnWordBase + i, EccFoldCtxBits'(c_ctx_q), c_par_q);

    jice_secded_dec #(
      .DataWidth(EccDataBits)
    ) u_dec (
      .data_i         (pn_rdata_pad[EccDataBits*i+:EccDataBits]),
      .check_i        (rd_check),
      .data_o         (pn_fixed_pad[EccDataBits*i+:EccDataBits]),
      .corrected_o    (pn_cw_corr[i]),
      .uncorrectable_o(pn_cw_uncorr[i])
    );
  end

  assign pn_ram_wdata[PnWordWidth-1:0] = pn_wdata;
  assign pn_rdata                      = jice_ctx_pn_t'(pn_fixed_pad[PnWordWidth-1:0]);

  jice_ram_1p #(
    .Depth(RamDepth),
    .Width(PnRamWidth)
  ) u_pn_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .req_i    (pn_req),
    .we_i     (pn_we),
    .addr_i   (pn_addr),
    .wdata_i  (pn_ram_wdata),
    .rdata_o  (pn_ram_rdata)
  );

  assign c_load = set_valid_i || end_take || start_take;

  always_comb begin
    c_op_d  = PN_OP_END;
    c_ctx_d = end_ctx;
    if (set_valid_i) begin
      c_op_d  = set_op_i;
      c_ctx_d = set_ctx_i;
    end else if (start_take) begin
      c_op_d  = PN_OP_START;
      c_ctx_d = start_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_rd_q    <= 1'b0;
    end else begin
      c_valid_q <= c_load;
      c_rd_q    <= pn_rd;
    end
  end

  jice_clk_gate u_c_cg (
    .clk_i    (clk_i),
    .en_i     (c_load),
    .test_en_i(test_en_i),
    .clk_o    (c_clk)
  );

  always_ff @(posedge c_clk) begin
    c_op_q     <= c_op_d;
    c_ctx_q    <= c_ctx_d;
    c_par_q    <= jice_ctx_ecc_fold_par(EccFoldCtxBits'(c_ctx_d));
    c_dir_q    <= start_req_i.dir;
    c_forced_q <= force_zero_i;
    c_pn_q     <= set_valid_i ? set_pn_i : start_take ? KlPnBits'(start_req_i.pn) : end_req_i.pn;
    c_ok_q     <= end_req_i.ok;
    c_stale_q  <= end_stale;
    c_cand_q   <= cand_head;
    c_set_q    <= set_word_i;
  end

  // ---------------------------------------------------------------------------------------------
  // C: decisions
  // ---------------------------------------------------------------------------------------------
  jice_ctx_pn_t pn_cur;
  logic pn_forward;
  logic pn_used;  // the RAM output is the word of the operation in C
  logic pn_corr;
  logic pn_bad;  // uncorrectable PN word
  logic key_bad;  // uncorrectable key word
  logic key_policy_fail;  // the key word's policy forbids the frame
  logic ctx_err;
  logic installed;
  logic protect;
  logic policy_fail;
  logic tx_exhausted;  // the transmit next PN is past the suite's last PN
  logic exhausted;
  logic crypto;
  logic [63:0] rx_pn;  // validated frame: the SecTAG's PN, recovered to 64 bits for XPN
  logic [63:0] frame_pn;
  logic [PnStateBits-1:0] chk_lowest;
  logic replay_pass;
  logic replay_ok;
  logic replay_update;
  logic set_pn_bad;  // a PN set of 2^32 or more on a context of 32-bit PNs
  logic [PnStateBits-1:0] set_pn;
  jice_inl_start_rsp_t start_rsp_d;
  jice_inl_start_rsp_t start_rsp_q;
  jice_ctx_t start_ctx_d;
  jice_ctx_t start_ctx_q;
  jice_inl_start_rsp_t start_rsp_in;
  jice_ctx_t start_ctx_in;
  logic start_rsp_load;
  logic start_rsp_valid_d;
  logic start_rsp_clk;
  jice_inl_end_rsp_t end_rsp_q;
  logic end_rsp_valid_d;

  // Lowest acceptable PN of the context before its last key-load write (install, zeroize one),
  // for the frames that started before that write
  logic old_valid_d;
  logic old_valid_q;
  logic old_load;
  logic [CtxIdxWidth-1:0] old_ctx_d;
  logic [CtxIdxWidth-1:0] old_ctx_q;
  logic [PnStateBits-1:0] old_lowest_d;
  logic [PnStateBits-1:0] old_lowest_q;
  logic old_clk;

  // The word W writes in this cycle is newer than the RAM output of the read one cycle before
  assign pn_forward = w_write_q && (w_ctx_q == c_ctx_q);
  assign pn_cur     = pn_forward ? w_word : pn_rdata;
  assign pn_used    = c_rd_q && !pn_forward;
  assign pn_corr    = pn_used && (|pn_cw_corr) && !(|pn_cw_uncorr);
  assign pn_bad     = pn_used && (|pn_cw_uncorr);

  // Frame start: CTX_ERR alone; else NO_KEY alone; else POLICY_FAIL and, when protecting,
  // PN_EXHAUST as they apply. The key word arrives unmasked with the flag of each code word:
  // crypto, which lets the key through, is one AND of the flags and the fields (no OR over the
  // code words in series with it); the word's ecc_error from the key RAM is clear. Both
  // directions need the PN word (the suite, the transmit PN, the lowest PN of the recovery).
  assign protect         = (c_dir_q == CtxInlProtect);
  assign key_bad         = |key_word_uncorr_i;
  assign key_policy_fail = jice_ctx_inl_policy_fail(key_word_policy_i, c_dir_q);
  assign tx_exhausted    = jice_ctx_pn_exhausted(pn_cur.xpn, pn_cur.tx_next);
  assign ctx_err         = key_bad || pn_bad;
  assign installed       = key_word_ctx_i.installed && !ctx_err;
  assign policy_fail     = installed && key_policy_fail;
  assign exhausted       = installed && protect && tx_exhausted;
  assign crypto          = key_word_ctx_i.installed && !key_bad && !pn_bad && !key_policy_fail &&
                           !(protect && tx_exhausted);

  // The frame's PN: the transmit next PN, or the SecTAG's 32 bits with the upper half of the
  // lowest acceptable PN's epoch (or the next one) for XPN; IV = base XOR (0^32 || PN)
  assign rx_pn    = pn_cur.xpn ? jice_ctx_pn_recover(c_pn_q[31:0], pn_cur.rx_lowest) :
                                 64'(c_pn_q[31:0]);
  assign frame_pn = protect ? pn_cur.tx_next[63:0] : rx_pn;

  // Frame end: PN >= the lowest acceptable PN (PN 0 never passes); with ok, the lowest PN
  // becomes the queued candidate max(0, PN + 1 - window) when that is higher. A frame that
  // started before the last key-load write of its context is checked against the replaced
  // state; without one (zeroize all, a corrupt replaced word) it fails. A corrupt word fails.
  assign chk_lowest    = c_stale_q ? old_lowest_q : pn_cur.rx_lowest;
  assign replay_pass   = (c_pn_q != '0) && (PnStateBits'(c_pn_q) >= chk_lowest);
  assign replay_ok     = replay_pass && (c_stale_q ? old_valid_q : !pn_bad);
  assign replay_update = c_ok_q && replay_ok && (c_cand_q > chk_lowest);

  // PN sets: the value is at least 1 (jice_ctx); 32-bit PNs take values below 2^32 only
  assign set_pn     = PnStateBits'(c_pn_q);
  assign set_pn_bad = !pn_cur.xpn && (c_pn_q[63:32] != '0);

  always_comb begin
    start_rsp_d             = '0;
    start_rsp_d.pn          = crypto ? frame_pn : '0;
    start_rsp_d.iv          = crypto ? (key_word_iv_base_i ^ CtxIvBaseBits'(frame_pn)) : '0;
    start_rsp_d.ctx_err     = ctx_err;
    start_rsp_d.no_key      = !ctx_err && !key_word_ctx_i.installed;
    start_rsp_d.policy_fail = policy_fail;
    start_rsp_d.pn_exhaust  = exhausted;
    // A frame without crypto work gets no key and no H
    start_ctx_d             = '0;
    start_ctx_d.ecc_error   = ctx_err;
    start_ctx_d.installed   = installed;
    if (crypto) begin
      start_ctx_d = key_word_ctx_i;
    end
  end

  // W: the operation's new word, or the corrected word it read; never a corrupt word, and
  // never for a frame end of a frame that started before the last write of its context. The
  // incremented transmit next PN is registered beside the word and chosen in W (w_word).
  assign w_tx_next_inc_d = pn_cur.tx_next + PnOne;

  always_comb begin
    w_write_d     = 1'b0;
    w_word_d      = pn_cur;
    w_tx_inc_d    = 1'b0;
    w_status_d    = KLR_OK;
    w_thr_clear_d = 1'b0;
    w_thr_check_d = 1'b0;
    if (c_valid_q) begin
      unique case (c_op_q)
        PN_OP_START: begin
          w_write_d     = (crypto && protect) || pn_corr;
          w_tx_inc_d    = crypto && protect;
          w_thr_check_d = crypto && protect;
        end
        PN_OP_END: begin
          w_write_d = !c_stale_q && (replay_update || pn_corr);
          if (replay_update) begin
            w_word_d.rx_lowest = c_cand_q;
          end
        end
        PN_OP_SET: begin
          w_write_d     = 1'b1;
          w_word_d      = c_set_q;
          w_thr_clear_d = 1'b1;
          w_thr_check_d = |c_set_q.tx_next;  // an install (a zeroize writes zero)
        end
        default: begin
          // KL_SET_TX_PN, KL_SET_RX_PN, KL_READ_PN
          if (pn_bad) begin
            w_status_d = KLR_ECC_ERR;
          end else if ((c_op_q != PN_OP_READ) && set_pn_bad) begin
            w_status_d = KLR_BAD_PN;
            w_write_d  = pn_corr;
          end else begin
            w_write_d = pn_corr || (c_op_q != PN_OP_READ);
            if ((c_op_q == PN_OP_SET_TX) && (set_pn > pn_cur.tx_next)) begin
              w_word_d.tx_next = set_pn;
            end
            if ((c_op_q == PN_OP_SET_RX) && (set_pn > pn_cur.rx_lowest)) begin
              w_word_d.rx_lowest = set_pn;
            end
            w_thr_check_d = (c_op_q == PN_OP_SET_TX);
          end
        end
      endcase
    end
  end

  assign w_kl_d = c_kl && !c_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_write_q     <= 1'b0;
      w_kl_q        <= 1'b0;
      w_thr_clear_q <= 1'b0;
      w_thr_check_q <= 1'b0;
    end else begin
      w_write_q     <= w_write_d;
      w_kl_q        <= w_kl_d;
      w_thr_clear_q <= w_thr_clear_d;
      w_thr_check_q <= w_thr_check_d;
    end
  end

  jice_clk_gate u_w_cg (
    .clk_i    (clk_i),
    .en_i     (c_valid_q),
    .test_en_i(test_en_i),
    .clk_o    (w_clk)
  );

  // w_tx_inc_q and w_status_q are used only with w_write_q or w_kl_q, like the rest of the bank
  always_ff @(posedge w_clk) begin
    w_ctx_q         <= c_ctx_q;
    w_word_q        <= w_word_d;
    w_tx_inc_q      <= w_tx_inc_d;
    w_tx_next_inc_q <= w_tx_next_inc_d;
    w_status_q      <= w_status_d;
  end

  // Result of a key-load PN operation; the threshold compare of the word in W (a protect's PN
  // is the transmit next PN before the increment)
  assign op_rsp_valid_o  = w_kl_q;
  assign op_rsp_status_o = w_status_q;
  assign op_rsp_word_o   = w_word;
  assign thr_clear_o     = w_thr_clear_q;
  assign thr_check_o     = w_thr_check_q;
  assign thr_ctx_o       = w_ctx_q;
  assign thr_xpn_o       = w_word_q.xpn;
  assign thr_pn_o        = w_word_q.tx_next;

  // Replaced state: taken from the word a key-load write replaces (forwarding included), moved
  // by the frame ends of the frames that started before it, cleared by zeroize all
  always_comb begin
    old_valid_d  = old_valid_q;
    old_load     = 1'b0;
    old_ctx_d    = c_ctx_q;
    old_lowest_d = pn_cur.rx_lowest;
    if (mark_all_i) begin
      old_valid_d = 1'b0;
    end else if (c_set) begin
      old_valid_d = !pn_bad;
      old_load    = 1'b1;
    end else if (c_end && c_stale_q && replay_update) begin
      old_load     = 1'b1;
      old_ctx_d    = old_ctx_q;
      old_lowest_d = c_cand_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_valid_q <= 1'b0;
    end else begin
      old_valid_q <= old_valid_d;
    end
  end

  jice_clk_gate u_old_cg (
    .clk_i    (clk_i),
    .en_i     (old_load),
    .test_en_i(test_en_i),
    .clk_o    (old_clk)
  );

  always_ff @(posedge old_clk) begin
    old_ctx_q    <= old_ctx_d;
    old_lowest_q <= old_lowest_d;
  end

  // Validated frames with crypto work queue their context for their frame end; a key-load
  // write marks those of its context (zeroize all: all), which are then stale
  assign frames_push = c_start && crypto && !protect;
  assign frames_mark = (set_valid_i && (set_op_i == PN_OP_SET)) || mark_all_i;

  jice_ctx_frames #(
    .Depth   (InlFrames),
    .CtxWidth(CtxIdxWidth)
  ) u_frames (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (frames_push),
    .push_ctx_i   (c_ctx_q),
    .pop_i        (end_take),
    .mark_i       (frames_mark),
    .mark_all_i   (mark_all_i),
    .mark_ctx_i   (set_ctx_i),
    .head_valid_o (frames_head_valid),
    .head_ctx_o   (frames_head_ctx),
    .head_marked_o(end_stale),
    .any_marked_o (stale_pending_o),
    .room_o       (frame_room)
  );

  // Replay candidate of each queued frame, one cycle behind its frame-FIFO entry: the frame's
  // PN and window are registered at C, and max(0, PN + 1 - window) is formed from registers in
  // the next cycle (no adder after the RAM). A frame end comes many cycles after its start.
  logic cand_push_q;
  logic [63:0] cand_pn_q;
  logic [31:0] cand_window_q;
  logic [CandSumBits-1:0] cand_sum;
  logic [PnStateBits-1:0] cand_in;
  logic cand_in_ready;
  logic cand_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_push_q <= 1'b0;
    end else begin
      cand_push_q <= frames_push;
    end
  end

  jice_clk_gate u_cand_cg (
    .clk_i    (clk_i),
    .en_i     (frames_push),
    .test_en_i(test_en_i),
    .clk_o    (cand_clk)
  );

  always_ff @(posedge cand_clk) begin
    cand_pn_q     <= rx_pn;
    cand_window_q <= pn_cur.window;
  end

  assign cand_sum = CandSumBits'(cand_pn_q) + CandSumBits'(1) - CandSumBits'(cand_window_q);
  assign cand_in  = cand_sum[CandSumBits-1] ? '0 : cand_sum[PnStateBits-1:0];

  jice_fifo #(
    .T    (logic [PnStateBits-1:0]),
    .Depth(InlFrames)
  ) u_cand (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (cand_push_q),
    .in_ready_o (cand_in_ready),
    .in_data_i  (cand_in),
    .out_valid_o(cand_out_valid),
    .out_ready_i(end_take),
    .out_data_o (cand_head),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign c_busy_o           = c_valid_q;
  // Frame starts are refused in the R slot of a key-load operation (it follows kl_prep_i with
  // an empty C, with the key RAM write of an install or zeroize one), in a W write (an
  // operation in C: a protect start, a frame end, an ECC write-back, a key-load operation) and
  // behind a frame end refused in the cycle before (offered now). kl_prep_i announces the slot
  // also while the sequencer waits, so the hold is a decode of registers (the frame end request
  // is the inline port's register). The inline port takes no protected first beat while it is
  // high, and the start request of a first beat taken finds the store ready in the next cycle.
  assign start_hold_o       = kl_prep_i || c_valid_q || end_req_valid_i;
  assign crypto_start_o     = c_start && crypto;
  assign crypto_start_ctx_o = c_ctx_q;
  assign ecc_corr_o         = pn_corr;
  assign ecc_uncorr_o       = pn_bad;
  assign ecc_err_ctx_o      = c_ctx_q;

  // The first code word with an uncorrectable syndrome (for the error capture register only)
  always_comb begin
    ecc_err_word_o = '0;
    for (int i = PnEccWords - 1; i >= 0; i--) begin
      if (pn_cw_uncorr[i]) begin
        ecc_err_word_o = EccCodeWordBits'(i);
      end
    end
  end

  // Start response register: zeroed when the inline port takes it, and while free on a clear
  always_comb begin
    start_rsp_valid_d = start_rsp_valid_q;
    start_rsp_load    = 1'b0;
    if (c_start) begin
      start_rsp_valid_d = 1'b1;
      start_rsp_load    = 1'b1;
    end else if (start_rsp_valid_q && start_rsp_ready_i) begin
      start_rsp_valid_d = 1'b0;
      start_rsp_load    = 1'b1;
    end else if (rsp_clear_i && !start_rsp_valid_q) begin
      start_rsp_load = 1'b1;
    end
  end

  always_comb begin
    end_rsp_valid_d = end_rsp_valid_q;
    if (c_end) begin
      end_rsp_valid_d = 1'b1;
    end else if (end_rsp_ready_i) begin
      end_rsp_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_rsp_valid_q <= 1'b0;
      end_rsp_valid_q   <= 1'b0;
    end else begin
      start_rsp_valid_q <= start_rsp_valid_d;
      end_rsp_valid_q   <= end_rsp_valid_d;
    end
  end

  jice_clk_gate u_start_rsp_cg (
    .clk_i    (clk_i),
    .en_i     (start_rsp_load),
    .test_en_i(test_en_i),
    .clk_o    (start_rsp_clk)
  );

  // Loaded with the start's answer, else zero (taken by the inline port, or a clear)
  assign start_rsp_in = c_start ? start_rsp_d : '0;
  assign start_ctx_in = c_start ? start_ctx_d : '0;

  always_ff @(posedge start_rsp_clk) begin
    start_rsp_q <= start_rsp_in;
    start_ctx_q <= start_ctx_in;
  end

  always_ff @(posedge clk_i) begin
    if (c_end) begin
      end_rsp_q.replay_ok <= replay_ok;
    end
  end

  assign start_rsp_valid_o = start_rsp_valid_q;
  assign start_rsp_o       = start_rsp_q;
  assign start_rsp_ctx_o   = start_ctx_q;
  assign end_rsp_valid_o   = end_rsp_valid_q;
  assign end_rsp_o         = end_rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  logic start_req_wait;
  logic end_req_wait;
  logic start_rsp_wait;
  logic end_rsp_wait;

  assign start_req_wait = start_req_valid_i && !start_req_ready_o;
  assign end_req_wait   = end_req_valid_i && !end_req_ready_o;
  assign start_rsp_wait = start_rsp_valid_o && !start_rsp_ready_i;
  assign end_rsp_wait   = end_rsp_valid_o && !end_rsp_ready_i;

  `JICE_ASSERT(StartReqStable_A, start_req_wait |=> start_req_valid_i && $stable(start_req_i))
  `JICE_ASSERT(EndReqStable_A, end_req_wait |=> end_req_valid_i && $stable(end_req_i))
  // The frame end bound of the inline port's validate hold: a frame end is taken at most
  // InlEndWaitMax cycles after it is offered, and answered 2 cycles after it is taken. A cycle
  // in which the requester leaves the previous answer waiting is its own (the inline port takes
  // every answer at once) and is not counted.
`ifndef JICE_NO_ASSERT
  logic [3:0] end_wait_cnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_wait_cnt_q <= '0;
    end else if (!end_req_wait) begin
      end_wait_cnt_q <= '0;
    end else if (!end_rsp_wait) begin
      end_wait_cnt_q <= end_wait_cnt_q + 1'b1;
    end
  end
  `JICE_ASSERT(EndWaitBound_A, end_req_wait |-> 32'(end_wait_cnt_q) < InlEndWaitMax)
`endif
  `JICE_ASSERT(EndRspAfterTake_A, end_take |=> ##1 end_rsp_valid_o)
  // The bound assumes the inline port's request register: no frame end offered in the cycle
  // after one was taken
  `JICE_ASSERT(EndOfferSpacing_A, end_take |=> !end_req_valid_i)
  `JICE_ASSERT(EndFirstStartRefused_A, end_first |-> !start_take && !end_req_wait)
  `JICE_ASSERT(StartRspStable_A, start_rsp_wait |=> start_rsp_valid_o && $stable(start_rsp_o)
                                 && $stable(start_rsp_ctx_o))
  `JICE_ASSERT(EndRspStable_A, end_rsp_wait |=> end_rsp_valid_o && $stable(end_rsp_o))
  `JICE_ASSERT(StartRange_A, start_req_valid_i |-> 32'(start_req_i.ctx) < NumContexts)
  `JICE_ASSERT(EndRange_A, end_req_valid_i |-> 32'(end_req_i.ctx) < NumContexts)
  // Every frame end belongs to the oldest validated frame with crypto work answered before
  `JICE_ASSERT(EndHasStart_A, end_req_valid_i |-> frames_head_valid)
  `JICE_ASSERT(EndInOrder_A, end_req_valid_i |-> frames_head_ctx == end_ctx)
  // The key word of a start arrives with it in C
  `JICE_ASSERT(KeyWordAligned_A, key_word_valid_i == c_start)
  // Every request taken reaches the pipeline slot C in the next cycle as itself: two requests
  // taken in one cycle would lose one of them
  `JICE_ASSERT(SetInSlot_A, set_valid_i |=> c_kl && (c_ctx_q == $past(set_ctx_i)
                            ) && (c_op_q == $past(set_op_i)))
  `JICE_ASSERT(StartInSlot_A, start_take |=> c_start && (c_ctx_q == $past(start_ctx)))
  `JICE_ASSERT(EndInSlot_A, end_take |=> c_end && (c_ctx_q == $past(end_ctx)))
  // One user of the PN port per cycle; no W write during the sweep; a key-load write reads
  `JICE_ASSERT(PnPortOneUser_A, !(pn_we && pn_rd))
  `JICE_ASSERT(SetPortFree_A, set_valid_i |-> !w_write_q && !sweep_wr_i)
  `JICE_ASSERT(SetAfterEmptyC_A, set_valid_i |-> $past(kl_prep_i && !c_valid_q))
  // Every frame start refused was announced the cycle before, or is refused by the start
  // pipeline itself (a start in C, the response register not yet free) or a full frame FIFO
  `JICE_ASSERT(StartHoldAnnounced_A, start_req_wait |-> $past(start_hold_o)
                                     || c_start || start_rsp_valid_q || !frame_room || !open_room_i)
  // A start taken in the first cycle of zeroize all reads nothing and gets no key
  `JICE_ASSERT(MarkAllStartForced_A, start_take && mark_all_i |-> force_zero_i)
  `JICE_ASSERT(SweepAfterWrites_A, sweep_wr_i |-> !w_write_q && !set_valid_i)
  `JICE_ASSERT(SetNotForced_A, set_valid_i |-> !force_zero_i && !sweep_wr_i)
  // An operation in C that uses the PN word has read it; responses wait for free registers
  `JICE_ASSERT(ReadBeforeUse_A,
               (c_start && !c_forced_q) || (c_end && !c_stale_q) || c_kl |-> c_rd_q)
  `JICE_ASSERT(StartRspFree_A, c_start |-> !start_rsp_valid_q)
  `JICE_ASSERT(EndRspFree_A, c_end |-> !end_rsp_valid_q)
  `JICE_ASSERT(ForcedNoKey_A, c_start && c_forced_q |-> !crypto)
  // A stale frame end is checked against the replaced state of its own context
  `JICE_ASSERT(StaleOwnContext_A, c_end && c_stale_q && old_valid_q |-> old_ctx_q == c_ctx_q)
  // A frame with a start error or a corrupt word writes nothing but a correction
  `JICE_ASSERT(NoWriteFromCorrupt_A, pn_bad && !c_set |-> !w_write_d)
  // Every queued frame has its replay candidate one cycle later; the candidate FIFO never fills
  `JICE_ASSERT(CandPushRoom_A, cand_push_q |-> cand_in_ready)
  `JICE_ASSERT(CandAtEnd_A, end_take |-> cand_out_valid)
  // A frame end's PN is its start response's PN (the inline port's contract): the candidate
  // queued at the start, max(0, PN + 1 - window), is formed again from the end's PN and the
  // window of the word read (a frame not marked stale ends on the key it started with, and no
  // PN operation changes the window). Exact while PN + 1 > window; below that both clamp to 0.
  logic [CandSumBits-1:0] end_cand_sum;
  logic [PnStateBits-1:0] end_cand;
  assign end_cand_sum = CandSumBits'(c_pn_q) + CandSumBits'(1) - CandSumBits'(pn_cur.window);
  assign end_cand     = end_cand_sum[CandSumBits-1] ? '0 : end_cand_sum[PnStateBits-1:0];
  `JICE_ASSERT(EndPnOfStart_A, c_end && !c_stale_q && !pn_bad |-> c_cand_q == end_cand)
  // A key-load operation other than install and zeroize one leaves its result in W
  `JICE_ASSERT(OpResultInW_A, set_valid_i && (set_op_i != PN_OP_SET) |=> ##1 op_rsp_valid_o)
  `JICE_ASSERT(SetOpLegal_A, set_valid_i |-> (set_op_i != PN_OP_START) && (set_op_i != PN_OP_END))
  // A CTX_ERR start response carries no other flag and no key or H
  logic start_rsp_err_only;
  assign start_rsp_err_only = !start_rsp_o.no_key && !start_rsp_o.policy_fail &&
                              !start_rsp_o.pn_exhaust && (start_rsp_ctx_o.key == '0) &&
                              (start_rsp_ctx_o.hpow == '0);
  `JICE_ASSERT(CtxErrAlone_A, start_rsp_valid_o && start_rsp_o.ctx_err |-> start_rsp_err_only)
  `JICE_ASSERT(SetRange_A, set_valid_i |-> 32'(set_ctx_i) < NumContexts)
  `JICE_ASSERT(SweepRange_A, sweep_wr_i |-> 32'(sweep_ctx_i) < NumContexts)

endmodule : jice_ctx_pn
