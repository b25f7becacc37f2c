// Inline stream port definitions that do not depend on the configuration: frame-format limits,
// the records exchanged with the context store, the frame records between the port's modules,
// and the latency and buffer functions of a configuration.
//
// Interfaces of "Inline stream port", section "Interfaces": a frame start request {ctx, dir} is
// answered with jice_inl_start_rsp_t beside the context record (jice_ctx_t); a frame end request
// {ctx, pn, ok} of a validated frame is answered with {replay_ok}. Byte order as jice_pkg: bus
// order on the stream, block order on crypto blocks.
package jice_inl_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Frame format ("Inline stream port", section "Frame format")
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned InlPnOffset = 16;  // PN field: bytes 16 to 19, big-endian
  // SecTAG (IEEE Std 802.1AE-2018, clause 9): TCI/AN in byte 14 with the SC bit (an SCI follows
  // the PN), the SL octet in byte 15 (short length: the secure data's octets when fewer than
  // 48, else 0; its two top bits are reserved and zero). The SecTAG ends at byte 20, or 28 with
  // the SCI; the secure data (user data, then the ICV) follows it.
  localparam int unsigned InlTciOffset = 14;
  localparam int unsigned InlTciScBit = 5;
  localparam int unsigned InlSlOffset = 15;
  localparam int unsigned InlSecTagEnd = 20;  // without the SCI
  localparam int unsigned InlSciBytes = 8;
  localparam int unsigned InlSlLimit = 48;  // SL values 1..47 give the length; 0 means 48 or more
  localparam int unsigned InlPnBytes = 4;
  localparam int unsigned InlAadLenMin = 20;  // DA, SA and SecTAG without the SCI
  localparam int unsigned InlAadLenMax = 64;
  localparam int unsigned InlFrameMaxBytes = 16383;  // ingress frame length
  localparam int unsigned InlIcvBytes = 16;
  // Frame byte count, saturating above InlFrameMaxBytes: 0..16384
  localparam int unsigned InlFrameCntWidth = 15;
  // Text start AAD_LEN + CONF_OFFSET: at most 64 + 127 = 191
  localparam int unsigned InlTextStartWidth = 8;
  // Length of the AAD or the text of a frame in bytes (below 2^14)
  localparam int unsigned InlLenWidth = 14;

  // tuser bit of a frame's last ingress beat: the MAC's upstream receive error (RX_ERR). On a
  // frame of one beat it is bit 0 of the sideband's reserved field, which is not checked.
  localparam int unsigned InlRxErrBit = 0;

  // Direction bit of the sideband word
  localparam logic InlDirProtect = 1'b0;
  localparam logic InlDirValidate = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Context store interface
  // ---------------------------------------------------------------------------------------------
  // Frame start: the context of the frame, its direction and, to validate, the PN of its SecTAG
  // (the store writes PN + 1 back only for a protected frame that can use its PN: see "Inline
  // stream port", section "Interfaces")
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic                dir;
    logic [31:0]         pn;   // validate: the SecTAG's PN field; protect: zero
  } jice_inl_start_req_t;

  // Frame start response, beside the context record (key, key size, H powers). The store decides
  // the start errors (it holds the policy) and writes PN + 1 back only for a frame without one.
  // iv is the 96-bit IV of the frame, J0 = iv || 0^31 || 1: SCI || PN[31:0] for a context of
  // 32-bit PNs. pn is the frame's full packet number: protect, the PN to use (its low 32 bits go
  // into the SecTAG); validate, the SecTAG's PN (extended to 64 bits where the context's cipher
  // suite recovers the upper half).
  typedef struct packed {
    logic [95:0] iv;           // IV of the frame, block order from bit 95
    logic [63:0] pn;           // the frame's packet number
    logic        ctx_err;      // uncorrectable context-word error
    logic        no_key;       // the context holds no key
    logic        policy_fail;  // the usage policy forbids inline frames or this direction
    logic        pn_exhaust;   // protect: the transmit PN is used up
  } jice_inl_start_rsp_t;

  // Frame end of a validated frame: the replay read-modify-write
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [63:0]         pn;  // the frame's packet number, as the start response gave it
    logic                ok;  // ICV matched and no other error: the only case that updates
  } jice_inl_end_req_t;

  typedef struct packed {
    logic replay_ok;  // PN at or above the lowest acceptable PN
  } jice_inl_end_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Frame records between the port's modules
  // ---------------------------------------------------------------------------------------------
  // Header of a frame with crypto work, ingress to assembler with its first data beat
  typedef struct packed {
    logic                         dir;
    logic                         has_text;  // MODE is INL_CONF or INL_CONF_OFS
    logic [InlTextStartWidth-1:0] text_start;  // AAD_LEN + CONF_OFFSET
  } jice_inl_hdr_t;

  // Frame info, ingress to egress, one per frame at its first beat
  typedef struct packed {
    logic                         crypto;  // no start error: the frame has items and a result
    logic [CtxWidth-1:0]          ctx;  // the sideband's context (egress status)
    logic                         dir;
    logic                         has_text;
    logic [InlTextStartWidth-1:0] text_start;
    jice_es_flags_t               start_err;  // start-error flags
  } jice_inl_efrm_t;

  // Tail record of a frame with crypto work, ingress to result stage at its last beat
  typedef struct packed {
    logic                dir;
    logic [CtxWidth-1:0] ctx;
    logic [63:0]         pn;
    logic                end_err;  // end error (MALFORMED, RX_ERR): no ICV, no checks
  } jice_inl_tail_t;

  // Result of a frame with crypto work, result stage to egress
  typedef struct packed {
    logic [127:0] icv;          // protect: the ICV, bus order
    logic         icv_fail;     // validate: ICV mismatch (not reported with MALFORMED)
    logic         replay_fail;  // validate: replay check failed
  } jice_inl_res_t;

  // ---------------------------------------------------------------------------------------------
  // Latencies and buffer sizes of a configuration ("Inline stream port", "Microarchitecture")
  // ---------------------------------------------------------------------------------------------
  // Each function reads the configuration fields it needs and not the others
  /* verilator lint_off UNUSEDSIGNAL */
  // Crypto core: an inline output block leaves LA + 1 cycles after its TEXT item was taken; the
  // frame result LA + q + L cycles after the LEN item was taken (AES, GHASH look-ahead over
  // the last q blocks, multiplier, tag combine). LA is the AES latency bound of jice_aes_pkg.
  function automatic int unsigned inl_oblk_latency(jice_cfg_t cfg);
    return jice_aes_latency(cfg.AesUnrolled, cfg.AesKeySizes) + 1;
  endfunction

  function automatic int unsigned inl_res_latency(jice_cfg_t cfg);
    return jice_aes_latency(cfg.AesUnrolled, cfg.AesKeySizes) + cfg.GhashLanes + cfg.GhashMulStages;
  endfunction

  // Frame end of a validated frame in the context store (jice_ctx_pn): taken at most
  // InlEndWaitMax cycles after the port offers it (a frame start taken in that cycle, a
  // key-load operation's R slot, the W writes of both), answered 2 cycles after it is taken
  localparam int unsigned InlEndWaitMax = 4;
  localparam int unsigned InlEndRspLatency = InlEndWaitMax + 2;

  // Egress delay: cycles from the J0 slot taken by the core (J0 rides the frame's first hash
  // slot) to the frame's first egress beat, so that every later beat is ready when its turn
  // comes (fixed-latency AES only). Protect: the ICV is needed in the egress beat that holds the
  // frame's byte N, whose index trails the slots from J0 to LEN by at most 2 cycles, and it
  // reaches the port one cycle after the result. Validate: the status waits for the replay
  // read-modify-write (one request register and at most end_rsp_latency cycles in the store)
  // and trails by at most 3 cycles, then one cycle to the port.
  function automatic int unsigned inl_hold_protect(jice_cfg_t cfg);
    return inl_res_latency(cfg) + 3;
  endfunction

  function automatic int unsigned inl_hold_validate(jice_cfg_t cfg, int unsigned end_rsp_latency);
    return inl_res_latency(cfg) + end_rsp_latency + 4;
  endfunction

  // Egress buffer and text buffer entries (beats), a power of two: the whole frame of
  // InlFrameBytes and one beat more, so that a frame of that length never meets an empty credit
  // count (store-and-forward where the AES is iterative); with the fixed-latency AES also the
  // beats that wait while a frame's first beat is held: the hold, the cycles from the port to
  // the J0 item (4) and the ingress FIFO and egress pipeline (8), twice the hold at 64 bits
  // (two beats per block, so the hold counts one progress cycle per two beats)
  function automatic int unsigned inl_egress_depth(jice_cfg_t cfg, int unsigned end_rsp_latency);
    int unsigned data_bytes;
    int unsigned need;
    int unsigned hold;
    int unsigned depth;
    data_bytes = cfg.DataWidth / 8;
    need = (cfg.InlFrameBytes + data_bytes - 1) / data_bytes + 1;
    if (cfg.AesUnrolled) begin
      hold = inl_hold_validate(cfg, end_rsp_latency);
      if (inl_hold_protect(cfg) > hold) begin
        hold = inl_hold_protect(cfg);
      end
      hold = ((cfg.DataWidth == 64) ? 2 * hold : hold) + 12;
      if (hold > need) begin
        need = hold;
      end
    end
    depth = 16;
    while (depth < need) begin
      depth = depth * 2;
    end
    return depth;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : jice_inl_pkg
