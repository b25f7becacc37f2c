// Context store: key-load port (install, zeroize one, zeroize all, PN set and read), the
// formatter's context reads, the inline port's frame start and frame end, on two single-port
// SECDED-coded RAMs: key words (jice_ctx_ram) and PN words (jice_ctx_pn), with the H-power unit
// (jice_ctx_hpow), the PN threshold events (jice_ctx_pn_event) and the sweep and drain control
// (jice_ctx_drain). This module sequences the key-load operations, one at a time, responses in
// request order; no read is ever held.
// Install: H and its powers are computed while the context serves its old key; one write, in a
// cycle whose PN port has no W write (the PN pipeline's C stage empty the cycle before; a wait of
// at most 2 cycles), stores key word and PN word; then the store waits for the jobs and
// frames that read the context before the write (a snapshot of the formatter's job tags; the
// marked entries of the open-frame FIFO; the marked validated frames until their frame end), a
// RAM read after the write replaces the RAM output, key_purge_o pulses, KLR_OK follows. Zeroize
// one and zeroize all end the same way. PN operations only pass through the PN pipeline.
// Latency (idle engine, request to response): install LA + ceil(log2 q) LM + q + 7 cycles (LA,
// LM: lent AES and multiply latency); zeroize one 7; zeroize all NumContexts + 6; PN operations
// 6 (the writes and PN operations up to 2 later behind frame starts and ends); under traffic until
// the jobs and frames that read before the write are done (document "Context store", "Cycles
// from request to response"). Reset sweep: NumContexts + 4 cycles, a zeroize with no response.
// Reads, frame starts and ends: response 2 cycles after the request; inl_start_hold_o (registers)
// announces every cycle in which no frame start is taken. Handshakes: valid/ready everywhere.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // validated inline frames with crypto work between their frame start and frame end
  parameter int unsigned InlFrames = 32,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned MaxJobs = Cfg.MaxJobs
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,  // forces the clock gates open
  // key-load port
  input  logic                   kl_req_valid_i,
  output logic                   kl_req_ready_o,
  input  jice_kl_req_t           kl_req_i,
  output logic                   kl_rsp_valid_o,
  input  logic                   kl_rsp_ready_i,
  output jice_kl_rsp_t           kl_rsp_o,
  // context reads of the formatter
  input  logic                   ctx_req_valid_i,
  output logic                   ctx_req_ready_o,
  input  logic [CtxIdxWidth-1:0] ctx_req_i,
  output logic                   ctx_rsp_valid_o,
  input  logic                   ctx_rsp_ready_i,
  output jice_ctx_t              ctx_rsp_o,
  output jice_policy_t           ctx_rsp_policy_o,
  // job tags of the formatter that read the queried context (all contexts: ctx_busy_all_o)
  output logic [CtxIdxWidth-1:0] ctx_busy_query_o,
  output logic                   ctx_busy_all_o,
  input  logic [MaxJobs-1:0]     ctx_busy_tags_i,
  // inline port: frame start, frame end, and frame results that left the crypto core
  input  logic                   inl_start_req_valid_i,
  output logic                   inl_start_req_ready_o,
  input  jice_inl_start_req_t    inl_start_req_i,
  output logic                   inl_start_rsp_valid_o,
  input  logic                   inl_start_rsp_ready_i,
  output jice_inl_start_rsp_t    inl_start_rsp_o,
  output jice_ctx_t              inl_start_rsp_ctx_o,
  // no frame start is taken in the next cycle for a key-load operation or a W write of the PN
  // pipeline (from registers); the other refusals are the start pipeline's own (one start per
  // 3 cycles, the response register) and full frame FIFOs
  output logic                   inl_start_hold_o,
  input  logic                   inl_end_req_valid_i,
  output logic                   inl_end_req_ready_o,
  input  jice_inl_end_req_t      inl_end_req_i,
  output logic                   inl_end_rsp_valid_o,
  input  logic                   inl_end_rsp_ready_i,
  output jice_inl_end_rsp_t      inl_end_rsp_o,
  input  logic                   inl_res_done_i,
  // lent AES slot
  output logic                   hkey_aes_valid_o,
  input  logic                   hkey_aes_ready_i,
  output jice_aeslend_t          hkey_aes_o,
  input  logic                   hkey_aes_res_valid_i,
  input  logic [127:0]           hkey_aes_res_i,
  // an install was taken: its lent AES request follows in the next cycle (wakes the core)
  output logic                   hkey_aes_soon_o,
  // lent GHASH raw multiply
  output logic                   hkey_mul_valid_o,
  input  logic                   hkey_mul_ready_i,
  output jice_ghlend_t           hkey_mul_o,
  input  logic                   hkey_mul_res_valid_i,
  input  logic [127:0]           hkey_mul_res_i,
  // a key-load operation or the reset sweep is running
  output logic                   kl_busy_o,
  // PN thresholds (32-bit PNs, XPN) and the threshold events, one context at a time
  input  logic [31:0]            pn_thresh_i,
  input  logic [63:0]            xpn_thresh_i,
  output logic                   pn_event_valid_o,
  input  logic                   pn_event_ready_i,
  output logic [CtxIdxWidth-1:0] pn_event_ctx_o,
  // one-cycle pulse at the end of every install and zeroize, before its response, and at the
  // end of the reset sweep: every unit clears its idle key and H holding registers
  output logic                   key_purge_o,
  // ECC events of the cycle: reads that corrected a code word (bit 0 key RAM, bit 1 PN RAM) and
  // reads that found an uncorrectable word
  output logic [1:0]             ecc_corr_o,
  output logic                   ecc_uncorr_o,
  // with ecc_uncorr_o: the word, code word and context found uncorrectable (the key word when
  // both RAMs report one in the same cycle)
  output jice_ctx_ecc_err_t      ecc_err_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  localparam bit [2:0] KeySizes = Cfg.AesKeySizes;
  // Key word layout (jice_ctx_pkg): the data bits, check bits are added by jice_ctx_ram
  localparam int unsigned CtxDataBits = jice_ctx_used_bits(Cfg.GhashLanes);
  localparam int unsigned CtxEccWords = jice_ctx_ecc_words(Cfg.GhashLanes);
  localparam int unsigned CtxCtrlLsb = jice_ctx_ctrl_lsb(Cfg.GhashLanes);
  localparam int unsigned CtxIvBaseLsb = CtxCtrlLsb + CtxIvBaseOfs;
  localparam int unsigned CtxPolicyLsb = CtxCtrlLsb + CtxPolicyOfs;
  localparam int unsigned CtxInstalledBit = CtxCtrlLsb + CtxInstalledOfs;
  localparam int unsigned CtxKeySizeLsb = CtxCtrlLsb + CtxKeySizeOfs;
  // Inline frames with crypto work between frame start and frame result: the inline port
  // holds at most inl_max_frames (16 at 128 bits), so the open-frame FIFO never stops a start
  localparam int unsigned OpenFrames = InlFrames;

  typedef logic [CtxDataBits-1:0] ctx_data_t;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(KeySizesCheck_A, KeySizes != 3'b000, "Cfg.AesKeySizes must not be empty")
  `JICE_STATIC_ASSERT(MaxJobsCheck_A, (MaxJobs >= 1) && (MaxJobs <= 32),
                      "Cfg.MaxJobs must be 1..32")
  `JICE_STATIC_ASSERT(FramesCheck_A, (InlFrames >= 4) && (InlFrames <= 256),
                      "InlFrames must be 4..256")

  typedef enum logic [3:0] {
    CS_PN_TAKEN,     // PN operation: the cycle after the request
    CS_PN_ISSUE,     // PN operation in the PN pipeline's R slot
    CS_PN_WAIT,      // PN operation decided (C)
    CS_PN_RESULT,    // PN operation's word in W: the response is loaded
    CS_INIT,        // zero sweep after reset
    CS_INIT_READ,   // after the reset sweep: a read replaces the RAM output (as CS_SNAP does)
    CS_INIT_PURGE,  // key purge pulse of the reset sweep; no response
    CS_IDLE,
    CS_HPOW,      // install: H powers computed, the context still serves its old key
    CS_ZERO_ONE,  // zeroize one: the cycle after the request
    CS_PREP,      // waits for an empty C stage: the next cycle's PN port has no W write
    CS_WRITE,     // key word and PN word written (install: new words, zeroize one: zero)
    CS_SWEEP,     // zeroize all: zero words written, reads answered with zero
    CS_SNAP,      // snapshot of the jobs and frames that read before the write
    CS_DRAIN,     // waiting for them and for the purge read
    CS_PURGE      // key purge pulse; the response follows
  } cs_state_e;

  // Key word of an installed context; reserved bits zero
  function automatic ctx_data_t ctx_pack(jice_key_size_e key_size, logic [KeyBits-1:0] key,
                                         jice_hpow_t hpow, logic [CtxIvBaseBits-1:0] iv_base,
                                         jice_policy_t policy);
    ctx_data_t w;
    w = '0;
    w[CtxKeyLsb+:KeyBits] = key;
    for (int unsigned i = 0; i < Cfg.GhashLanes; i++) begin
      w[CtxHpowLsb+BlockBits*i+:BlockBits] = hpow[i];
    end
    w[CtxIvBaseLsb+:CtxIvBaseBits] = iv_base;
    w[CtxPolicyLsb+:CtxPolicyBits] = policy;
    w[CtxInstalledBit]             = 1'b1;
    w[CtxKeySizeLsb+:2]            = key_size;
    return w;
  endfunction

  cs_state_e state_d;
  cs_state_e state_q;

  // Request being served; working registers of an install
  logic [CtxIdxWidth-1:0] ctx_q;
  logic all_q;  // zeroize all
  logic install_q;  // install (else zeroize)
  jice_key_size_e key_size_q;
  logic pn_op_q;  // a PN operation (set or read)
  jice_ctx_pn_op_e pn_op_kind_q;
  logic xpn_q;
  logic [CtxIvBaseBits-1:0] iv_base_d;
  logic [CtxIvBaseBits-1:0] iv_base_q;
  logic [31:0] window_q;
  logic [KlPnBits-1:0] next_pn_q;
  jice_policy_t policy_q;
  logic [KeyBits-1:0] key_d;
  logic [KeyBits-1:0] key_q;
  logic key_load;
  logic key_clk;
  logic req_clk;

  // Sweep, drain and purge
  logic sweeping;
  logic sweep_last;
  logic zero_all_first;  // the first cycle of zeroize all: every open validated frame marked
  logic sweep_key_wr;
  logic [CtxIdxWidth-1:0] sweep_key_ctx;
  logic open_room;  // room in the open-frame FIFO
  logic stale_pending;  // validated frames that started before the write wait for their end
  logic drained;
  logic write_now;  // the install or zeroize-one write of this cycle
  logic pn_c_busy;  // the PN pipeline's C stage holds an operation
  logic key_purge;
  logic init_phase;  // the reset sweep and its purge

  // Response register
  jice_kl_rsp_t rsp_d;
  jice_kl_rsp_t rsp_q;
  logic rsp_valid_d;
  logic rsp_valid_q;

  // Request checks
  logic req_take;
  logic ctx_ok;
  logic size_ok;
  logic install_ok;
  logic install_pn_ok;  // 32-bit PNs: the initial PN below 2^32
  logic install_window_ok;  // XPN: the window at most 2^30
  logic pn_op_req;  // the request is a PN operation
  jice_ctx_pn_op_e pn_op_kind;
  logic [KeyBits-1:0] key_masked;

  // RAM writes and reads
  logic wr_valid;
  logic [CtxIdxWidth-1:0] wr_ctx;
  ctx_data_t wr_data;
  logic force_zero;
  logic set_valid;
  jice_ctx_pn_t set_word;
  jice_ctx_pn_op_e set_op;
  logic [KlPnBits-1:0] set_pn;  // max(1, NEXT_PN)
  logic [PnStateBits-1:0] first_pn;
  logic [PnStateBits:0] first_lowest;  // P - window, one bit wider for its sign
  logic op_rsp_valid;
  jice_kl_status_e op_rsp_status;
  /* verilator lint_off UNUSEDSIGNAL */  // the window is not returned
  jice_ctx_pn_t op_rsp_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pn_result;  // the PN operation's result is loaded into the response
  logic thr_clear;
  logic thr_check;
  logic [CtxIdxWidth-1:0] thr_ctx;
  logic thr_xpn;
  logic [PnStateBits-1:0] thr_pn;
  logic pn_sweep_wr;
  logic [CtxIdxWidth-1:0] pn_sweep_ctx;
  logic ram_rd;
  logic purge_req;
  logic [CtxIdxWidth-1:0] purge_ctx;
  logic inl_rd;
  logic [CtxIdxWidth-1:0] inl_rd_ctx;
  logic inl_word_valid;
  jice_ctx_t inl_word_ctx;
  logic [CtxIvBaseBits-1:0] inl_word_iv_base;
  jice_policy_t inl_word_policy;
  logic [CtxEccWords-1:0] inl_word_uncorr;  // uncorrectable flag of each code word
  logic crypto_start;
  logic [CtxIdxWidth-1:0] crypto_start_ctx;
  logic key_ecc_corr;
  logic key_ecc_uncorr;
  logic pn_ecc_corr;
  logic pn_ecc_uncorr;
  logic [1:0] ecc_corr_q;
  logic ecc_uncorr_q;
  logic [CtxIdxWidth-1:0] key_ecc_err_ctx;
  logic [EccCodeWordBits-1:0] key_ecc_err_word;
  logic [CtxIdxWidth-1:0] pn_ecc_err_ctx;
  logic [EccCodeWordBits-1:0] pn_ecc_err_word;
  jice_ctx_ecc_err_t ecc_err_d;
  jice_ctx_ecc_err_t ecc_err_q;

  // H-power unit
  logic hp_start;
  logic hp_clear;
  logic hp_done;
  jice_hpow_t hp_pow;

  assign kl_req_ready_o = (state_q == CS_IDLE) && !rsp_valid_q;
  assign req_take       = kl_req_valid_i && kl_req_ready_o;

  assign ctx_ok     = ({1'b0, kl_req_i.ctx} < (CtxWidth + 1)'(NumContexts));
  assign size_ok    = (kl_req_i.key_size != CtxKeySizeReserved) && KeySizes[kl_req_i.key_size];
  assign install_pn_ok     = kl_req_i.xpn || (kl_req_i.next_pn[63:32] == '0);
  assign install_window_ok = !kl_req_i.xpn || (kl_req_i.replay_window <= KlXpnMaxWindow);
  assign install_ok        = (kl_req_i.op == KL_INSTALL) && ctx_ok && size_ok && install_pn_ok &&
                             install_window_ok;
  assign pn_op_req         = (kl_req_i.op == KL_SET_TX_PN) || (kl_req_i.op == KL_SET_RX_PN) ||
                             (kl_req_i.op == KL_READ_PN);

  always_comb begin
    unique case (kl_req_i.op)
      KL_SET_TX_PN: pn_op_kind = PN_OP_SET_TX;
      KL_SET_RX_PN: pn_op_kind = PN_OP_SET_RX;
      default:      pn_op_kind = PN_OP_READ;
    endcase
  end

  // IV base of the inline port: IV = base XOR (0^32 || PN), for both suites
  assign iv_base_d = kl_req_i.xpn ? ({kl_req_i.ssci, 64'd0} ^ kl_req_i.salt) :
                                    {kl_req_i.sci, 32'd0};

  // Key bits that the key size does not use are stored as zero
  always_comb begin
    key_masked = kl_req_i.key;
    unique case (kl_req_i.key_size)
      KEY_128: key_masked[127:0] = '0;
      KEY_192: key_masked[63:0] = '0;
      default: key_masked = kl_req_i.key;
    endcase
  end

  assign sweeping   = (state_q == CS_INIT) || (state_q == CS_SWEEP);
  // The key-load write of an install or zeroize one reads the PN word it replaces, and a PN
  // operation reads its word, so their cycle (R slot) has no PN RAM write: CS_PREP issues them
  // only after a cycle with an empty C stage, whose operation would write W in the next cycle.
  // Requests keep being taken meanwhile; C holds at most a start and an end in any 3 cycles, so
  // CS_PREP lasts at most 3 cycles (asserted).
  assign write_now  = (state_q == CS_WRITE);
  assign pn_result  = (state_q == CS_PN_RESULT);
  assign key_purge  = (state_q == CS_PURGE) || (state_q == CS_INIT_PURGE);
  assign init_phase = (state_q == CS_INIT) || (state_q == CS_INIT_READ) ||
                      (state_q == CS_INIT_PURGE);

  // ---------------------------------------------------------------------------------------------
  // Operation sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d     = state_q;
    rsp_d       = rsp_q;  // loaded only with req_take and with a PN operation's result
    rsp_valid_d = rsp_valid_q && !kl_rsp_ready_i;
    hp_start    = 1'b0;
    unique case (state_q)
      // The sweep writes leave the RAM output and the idle holding registers of every unit with
      // what they held before the reset: the sweep ends through a purge read and a key purge
      CS_INIT: begin
        if (sweep_last) begin
          state_d = CS_INIT_READ;
        end
      end
      CS_INIT_READ: begin
        state_d = CS_INIT_PURGE;
      end
      CS_INIT_PURGE: begin
        state_d = CS_IDLE;
      end
      CS_IDLE: begin
        if (req_take) begin
          rsp_d        = '0;
          rsp_d.op     = kl_req_i.op;
          rsp_d.ctx    = kl_req_i.ctx;
          rsp_d.status = KLR_OK;
          unique case (kl_req_i.op)
            KL_INSTALL: begin
              if (!ctx_ok) begin
                rsp_d.status = KLR_BAD_CTX;
                rsp_valid_d  = 1'b1;
              end else if (!size_ok) begin
                rsp_d.status = KLR_BAD_SIZE;
                rsp_valid_d  = 1'b1;
              end else if (!install_pn_ok) begin
                rsp_d.status = KLR_BAD_PN;
                rsp_valid_d  = 1'b1;
              end else if (!install_window_ok) begin
                rsp_d.status = KLR_BAD_WINDOW;
                rsp_valid_d  = 1'b1;
              end else begin
                state_d  = CS_HPOW;
                hp_start = 1'b1;
              end
            end
            KL_ZERO_ONE: begin
              if (!ctx_ok) begin
                rsp_d.status = KLR_BAD_CTX;
                rsp_valid_d  = 1'b1;
              end else begin
                state_d = CS_ZERO_ONE;
              end
            end
            KL_ZERO_ALL: begin
              state_d = CS_SWEEP;
            end
            KL_SET_TX_PN, KL_SET_RX_PN, KL_READ_PN: begin
              if (!ctx_ok) begin
                rsp_d.status = KLR_BAD_CTX;
                rsp_valid_d  = 1'b1;
              end else begin
                state_d = CS_PN_TAKEN;
              end
            end
            default: begin
              rsp_d.status = KLR_BAD_OP;
              rsp_valid_d  = 1'b1;
            end
          endcase
        end
      end
      CS_HPOW: begin
        if (hp_done) begin
          state_d = CS_PREP;
        end
      end
      CS_ZERO_ONE: begin
        state_d = CS_PREP;
      end
      CS_PN_TAKEN: begin
        state_d = CS_PREP;
      end
      CS_PREP: begin
        if (!pn_c_busy) begin
          state_d = pn_op_q ? CS_PN_ISSUE : CS_WRITE;
        end
      end
      CS_PN_ISSUE: begin
        state_d = CS_PN_WAIT;
      end
      CS_PN_WAIT: begin
        state_d = CS_PN_RESULT;
      end
      // The word after the operation is in W: status and PN state into the response
      CS_PN_RESULT: begin
        rsp_d.status = op_rsp_status;
        if (op_rsp_status == KLR_OK) begin
          rsp_d.xpn          = op_rsp_word.xpn;
          rsp_d.tx_next_pn   = op_rsp_word.tx_next;
          rsp_d.rx_lowest_pn = op_rsp_word.rx_lowest;
        end
        rsp_valid_d = 1'b1;
        state_d     = CS_IDLE;
      end
      CS_WRITE: begin
        state_d = CS_SNAP;
      end
      CS_SWEEP: begin
        if (sweep_last) begin
          state_d = CS_SNAP;
        end
      end
      CS_SNAP: begin
        state_d = CS_DRAIN;
      end
      CS_DRAIN: begin
        if (drained) begin
          state_d = CS_PURGE;
        end
      end
      CS_PURGE: begin
        rsp_valid_d = 1'b1;
        state_d     = CS_IDLE;
      end
      default: state_d = CS_IDLE;
    endcase
  end

  // Key working register: loaded for an install, zeroed with the install write, after reset
  // and on the key purge
  always_comb begin
    key_load = 1'b0;
    key_d    = '0;
    if (req_take && install_ok) begin
      key_load = 1'b1;
      key_d    = key_masked;
    end else if (write_now || (state_q == CS_INIT) || key_purge) begin
      key_load = 1'b1;
    end
  end

  // The powers are zeroed with the install write, after reset and on the key purge
  assign hp_clear = (write_now && install_q) || (state_q == CS_INIT) || key_purge;

  // ---------------------------------------------------------------------------------------------
  // Drain: the jobs and frames that read before the write, and the purge of the RAM output
  // ---------------------------------------------------------------------------------------------
  jice_ctx_drain #(
    .Cfg      (Cfg),
    .InlFrames(OpenFrames)
  ) u_drain (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sweep_run_i       (sweeping),
    .sweep_all_i       (state_q == CS_SWEEP),
    .zero_all_first_o  (zero_all_first),
    .sweep_last_o      (sweep_last),
    .sweep_key_wr_o    (sweep_key_wr),
    .sweep_key_ctx_o   (sweep_key_ctx),
    .sweep_pn_wr_o     (pn_sweep_wr),
    .sweep_pn_ctx_o    (pn_sweep_ctx),
    .snap_one_i        ((state_q == CS_SNAP) && !all_q),
    .all_i             (all_q),
    .ctx_i             (ctx_q),
    .draining_i        (state_q == CS_DRAIN),
    .busy_tags_i       (ctx_busy_tags_i),
    .crypto_start_i    (crypto_start),
    .crypto_start_ctx_i(crypto_start_ctx),
    .res_done_i        (inl_res_done_i),
    .open_room_o       (open_room),
    .stale_pending_i   (stale_pending),
    .drained_o         (drained),
    .key_wr_i          (wr_valid),
    .key_rd_i          (ram_rd),
    .idle_i            (state_q == CS_IDLE),
    .key_purge_i       (key_purge)
  );

  // The RAM output holds the last word read: the snapshot cycle writes nothing, so in it a read
  // takes the port (of a requester, or the purge read, which has the lowest priority) and
  // replaces the word at the RAM output with one written after the operation's writes; the
  // cycle after the reset sweep does the same
  assign purge_req = (state_q == CS_SNAP) || (state_q == CS_INIT_READ);
  // Zeroize all and the reset sweep carry no context number: their purge reads context 0 (zero
  // after the sweep)
  assign purge_ctx = (all_q || (state_q == CS_INIT_READ)) ? '0 : ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CS_INIT;
      rsp_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q        <= '0;
      all_q        <= 1'b0;
      install_q    <= 1'b0;
      pn_op_q      <= 1'b0;
      pn_op_kind_q <= PN_OP_READ;
    end else if (req_take) begin
      ctx_q        <= kl_req_i.ctx[CtxIdxWidth-1:0];
      all_q        <= (kl_req_i.op == KL_ZERO_ALL);
      install_q    <= (kl_req_i.op == KL_INSTALL);
      pn_op_q      <= pn_op_req;
      pn_op_kind_q <= pn_op_kind;
    end
  end

  // Request bank and key working register: clock-gated, loaded with their conditions only
  jice_clk_gate u_req_cg (
    .clk_i    (clk_i),
    .en_i     (req_take),
    .test_en_i(test_en_i),
    .clk_o    (req_clk)
  );

  always_ff @(posedge req_clk) begin
    key_size_q <= kl_req_i.key_size;
    xpn_q      <= kl_req_i.xpn;
    iv_base_q  <= iv_base_d;
    window_q   <= kl_req_i.replay_window;
    next_pn_q  <= kl_req_i.next_pn;
    policy_q   <= kl_req_i.policy;
  end

  jice_clk_gate u_key_cg (
    .clk_i    (clk_i),
    .en_i     (key_load),
    .test_en_i(test_en_i),
    .clk_o    (key_clk)
  );

  always_ff @(posedge key_clk) begin
    key_q <= key_d;
  end

  // The response is prepared when the request is taken (status KLR_OK unless a check failed)
  // and completed with a PN operation's result
  always_ff @(posedge clk_i) begin
    if (req_take || pn_result) begin
      rsp_q <= rsp_d;
    end
  end

  assign kl_rsp_valid_o   = rsp_valid_q;
  assign kl_rsp_o         = rsp_q;
  assign kl_busy_o        = (state_q != CS_IDLE);
  assign hkey_aes_soon_o  = hp_start;
  assign ctx_busy_query_o = ctx_q;
  assign ctx_busy_all_o   = all_q;
  assign key_purge_o      = key_purge;

  // ECC events, registered for the register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q   <= '0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      ecc_corr_q   <= {pn_ecc_corr, key_ecc_corr};
      ecc_uncorr_q <= key_ecc_uncorr || pn_ecc_uncorr;
    end
  end

  // Where the uncorrectable word was found, registered with its event (key RAM first)
  always_comb begin
    ecc_err_d           = '0;
    ecc_err_d.pn_word   = !key_ecc_uncorr;
    ecc_err_d.code_word = key_ecc_uncorr ? key_ecc_err_word : pn_ecc_err_word;
    ecc_err_d.ctx       = CtxWidth'(key_ecc_uncorr ? key_ecc_err_ctx : pn_ecc_err_ctx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_err_q <= '0;
    end else if (key_ecc_uncorr || pn_ecc_uncorr) begin
      ecc_err_q <= ecc_err_d;
    end
  end

  assign ecc_corr_o   = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;
  assign ecc_err_o    = ecc_err_q;

  // ---------------------------------------------------------------------------------------------
  // Key RAM and PN RAM writes
  // ---------------------------------------------------------------------------------------------
  assign force_zero   = sweeping;
  assign wr_valid     = write_now || sweep_key_wr;
  assign wr_ctx       = sweeping ? sweep_key_ctx : ctx_q;
  assign wr_data      = install_q ?
                        ctx_pack(key_size_q, key_q, hp_pow, iv_base_q, policy_q) : '0;

  // Install: transmit next PN P (the initial PN, 0 counting as 1), lowest acceptable PN
  // max(1, P - window); formed from the request bank while the powers are computed
  assign first_pn     = (next_pn_q == '0) ? PnOne : PnStateBits'(next_pn_q);
  assign first_lowest = {1'b0, first_pn} - (PnStateBits + 1)'(window_q);
  assign set_pn       = (next_pn_q == '0) ? KlPnBits'(1) : next_pn_q;
  assign set_valid    = write_now || (state_q == CS_PN_ISSUE);
  assign set_op       = write_now ? PN_OP_SET : pn_op_kind_q;

  always_comb begin
    set_word = '0;
    if (install_q) begin
      set_word.xpn       = xpn_q;
      set_word.window    = window_q;
      set_word.tx_next   = first_pn;
      set_word.rx_lowest = (first_lowest[PnStateBits] || (first_lowest == '0)) ? PnOne :
                           first_lowest[PnStateBits-1:0];
    end
  end

  jice_ctx_ram #(
    .Cfg(Cfg)
  ) u_ram (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .test_en_i        (test_en_i),
    .wr_valid_i       (wr_valid),
    .wr_ctx_i         (wr_ctx),
    .wr_data_i        (wr_data),
    .force_zero_i     (force_zero),
    .rsp_clear_i      ((state_q == CS_INIT) || key_purge),
    .inl_rd_i         (inl_rd),
    .inl_rd_ctx_i     (inl_rd_ctx),
    .inl_word_valid_o (inl_word_valid),
    .inl_word_ctx_o   (inl_word_ctx),
    .inl_word_iv_base_o(inl_word_iv_base),
    .inl_word_policy_o(inl_word_policy),
    .inl_word_uncorr_o(inl_word_uncorr),
    .fmt_req_valid_i  (ctx_req_valid_i),
    .fmt_req_ready_o  (ctx_req_ready_o),
    .fmt_req_ctx_i    (ctx_req_i),
    .fmt_rsp_valid_o  (ctx_rsp_valid_o),
    .fmt_rsp_ready_i  (ctx_rsp_ready_i),
    .fmt_rsp_o        (ctx_rsp_o),
    .fmt_rsp_policy_o (ctx_rsp_policy_o),
    .purge_req_i      (purge_req),
    .purge_ctx_i      (purge_ctx),
    .ram_rd_o         (ram_rd),
    .ecc_corr_o       (key_ecc_corr),
    .ecc_uncorr_o     (key_ecc_uncorr),
    .ecc_err_ctx_o    (key_ecc_err_ctx),
    .ecc_err_word_o   (key_ecc_err_word)
  );

  jice_ctx_pn #(
    .Cfg      (Cfg),
    .InlFrames(InlFrames)
  ) u_pn (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .test_en_i         (test_en_i),
    .start_req_valid_i(inl_start_req_valid_i),
    .start_req_ready_o(inl_start_req_ready_o),
    .start_req_i      (inl_start_req_i),
    .start_rsp_valid_o(inl_start_rsp_valid_o),
    .start_rsp_ready_i(inl_start_rsp_ready_i),
    .start_rsp_o      (inl_start_rsp_o),
    .start_rsp_ctx_o  (inl_start_rsp_ctx_o),
    .end_req_valid_i  (inl_end_req_valid_i),
    .end_req_ready_o  (inl_end_req_ready_o),
    .end_req_i        (inl_end_req_i),
    .end_rsp_valid_o  (inl_end_rsp_valid_o),
    .end_rsp_ready_i  (inl_end_rsp_ready_i),
    .end_rsp_o        (inl_end_rsp_o),
    .key_busy_i       (wr_valid),
    .force_zero_i     (force_zero),
    .key_rd_o         (inl_rd),
    .key_rd_ctx_o     (inl_rd_ctx),
    .key_word_valid_i (inl_word_valid),
    .key_word_ctx_i   (inl_word_ctx),
    .key_word_iv_base_i(inl_word_iv_base),
    .key_word_policy_i(inl_word_policy),
    .key_word_uncorr_i(inl_word_uncorr),
    .set_valid_i      (set_valid),
    .set_op_i         (set_op),
    .set_ctx_i        (ctx_q),
    .set_word_i       (set_word),
    .set_pn_i         (set_pn),
    .op_rsp_valid_o   (op_rsp_valid),
    .op_rsp_status_o  (op_rsp_status),
    .op_rsp_word_o    (op_rsp_word),
    .thr_clear_o      (thr_clear),
    .thr_check_o      (thr_check),
    .thr_ctx_o        (thr_ctx),
    .thr_xpn_o        (thr_xpn),
    .thr_pn_o         (thr_pn),
    .mark_all_i        (zero_all_first),
    .rsp_clear_i      ((state_q == CS_INIT) || key_purge),
    .sweep_wr_i       (pn_sweep_wr),
    .sweep_ctx_i      (pn_sweep_ctx),
    .crypto_start_o   (crypto_start),
    .crypto_start_ctx_o(crypto_start_ctx),
    .open_room_i       (open_room),
    .c_busy_o          (pn_c_busy),
    .kl_prep_i         (state_q == CS_PREP),
    .start_hold_o      (inl_start_hold_o),
    .stale_pending_o   (stale_pending),
    .ecc_corr_o        (pn_ecc_corr),
    .ecc_uncorr_o      (pn_ecc_uncorr),
    .ecc_err_ctx_o     (pn_ecc_err_ctx),
    .ecc_err_word_o    (pn_ecc_err_word)
  );

  // PN threshold events: flags cleared by every sweep (zeroize all, reset)
  jice_ctx_pn_event #(
    .Cfg(Cfg)
  ) u_pn_event (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pn_thresh_i  (pn_thresh_i),
    .xpn_thresh_i (xpn_thresh_i),
    .clear_i      (thr_clear),
    .check_i      (thr_check),
    .ctx_i        (thr_ctx),
    .xpn_i        (thr_xpn),
    .pn_i         (thr_pn),
    .clear_all_i  (sweeping),
    .event_valid_o(pn_event_valid_o),
    .event_ready_i(pn_event_ready_i),
    .event_ctx_o  (pn_event_ctx_o)
  );

  // ---------------------------------------------------------------------------------------------
  // H powers
  // ---------------------------------------------------------------------------------------------
  jice_ctx_hpow #(
    .Cfg(Cfg)
  ) u_hpow (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .test_en_i         (test_en_i),
    .start_i           (hp_start),
    .key_i             (key_q),
    .key_size_i        (key_size_q),
    .clear_i           (hp_clear),
    .done_o            (hp_done),
    .hpow_o            (hp_pow),
    .hkey_aes_valid_o    (hkey_aes_valid_o),
    .hkey_aes_ready_i    (hkey_aes_ready_i),
    .hkey_aes_o          (hkey_aes_o),
    .hkey_aes_res_valid_i(hkey_aes_res_valid_i),
    .hkey_aes_res_i      (hkey_aes_res_i),
    .hkey_mul_valid_o    (hkey_mul_valid_o),
    .hkey_mul_ready_i    (hkey_mul_ready_i),
    .hkey_mul_o          (hkey_mul_o),
    .hkey_mul_res_valid_i(hkey_mul_res_valid_i),
    .hkey_mul_res_i      (hkey_mul_res_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  logic kl_req_wait;
  logic kl_rsp_wait;
  logic op_running;
  logic rsp_rise;
  logic purge_seen_d;
  logic purge_seen_q;  // a key purge since reset

  assign purge_seen_d = purge_seen_q || key_purge_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_seen_q <= 1'b0;
    end else begin
      purge_seen_q <= purge_seen_d;
    end
  end

  assign kl_req_wait = kl_req_valid_i && !kl_req_ready_o;
  assign kl_rsp_wait = kl_rsp_valid_o && !kl_rsp_ready_i;
  assign op_running  = (state_q != CS_IDLE) && !init_phase;
  assign rsp_rise    = rsp_valid_d && !rsp_valid_q;

  `JICE_ASSERT(KlReqStable_A, kl_req_wait |=> kl_req_valid_i && $stable(kl_req_i))
  `JICE_ASSERT(KlRspStable_A, kl_rsp_wait |=> kl_rsp_valid_o && $stable(kl_rsp_o))
  `JICE_ASSERT(OneRequestAtATime_A, kl_busy_o || kl_rsp_valid_o |-> !kl_req_ready_o)
  // KLR_OK of an operation only once everything that read the old word is done
  `JICE_ASSERT(ResponseAfterDrain_A, rsp_rise && op_running && !pn_op_q |-> drained)
  `JICE_ASSERT(InstallWriteAfterPowers_A, write_now && install_q |-> hp_done)
  // After reset no key-load request is taken and no response given before the first key purge
  `JICE_ASSERT(ResetPurgeFirst_A, kl_req_ready_o || kl_rsp_valid_o |-> purge_seen_q)
  `JICE_ASSERT(PurgeBeforeResponse_A, rsp_rise && op_running && !pn_op_q |-> key_purge_o)
  `JICE_ASSERT(QueryStable_A, op_running && $past(op_running) |-> $stable(ctx_busy_query_o)
                              && $stable(ctx_busy_all_o))
  // No key or H bits stay in the working registers between operations
  `JICE_ASSERT(KeyZeroIdle_A, (state_q == CS_IDLE) |-> (key_q == '0) && (hp_pow == '0))
  `JICE_ASSERT(WriteRange_A, wr_valid |-> 32'(wr_ctx) < NumContexts)
  // The PN operation's result is in W in the cycle the response takes it
  `JICE_ASSERT(PnResultInW_A, pn_result |-> op_rsp_valid)
  `JICE_ASSERT(PnOpNoKeyWrite_A, pn_op_q && (state_q != CS_IDLE) && !init_phase |-> !wr_valid)
  // CS_PREP waits at most 2 cycles for an empty C stage (a start and an end in C)
  logic [1:0] prep_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_cycles_q <= '0;
    end else begin
      prep_cycles_q <= (state_q != CS_PREP) ? 2'd0 :
                       (prep_cycles_q == 2'd3) ? 2'd3 : prep_cycles_q + 2'd1;
    end
  end
  `JICE_ASSERT(PrepWaitBound_A, (state_q == CS_PREP) |-> (prep_cycles_q < 2'd3))

endmodule : jice_ctx
