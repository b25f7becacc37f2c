// Ingress of the inline port: the intake (jice_inl_intake: credits, sideband checks, context
// requests, intake FIFO) and the head stage: start errors, PN insertion, ICV strip, frame byte
// count and end errors.
//
// The head stage takes one beat per cycle from the intake FIFO: on a first beat it decides the
// frame (MALFORMED from the sideband needs no context; otherwise it waits for the frame's
// response from the store, which it only reads: the assembler uses it with the J0 item, or this
// stage for a frame with a start error), then it writes the PN into bytes 16..19 (protect),
// zeroes a frame with a start error, and hands each data beat to the egress buffer and, for a
// frame with crypto work, to the assembler. End errors at the last beat: MALFORMED for a length
// outside the limits or a tkeep violation on any beat of the frame; RX_ERR, the upstream error
// flag of the last beat's tuser (bit InlRxErrBit), on every frame; MALFORMED also for a SecTAG
// SL octet that does not fit the frame (IEEE Std 802.1AE-2018, 9.7). A validated frame is delayed
// by IcvBeats beats so that its last data beat is known when the ICV arrives; the ICV goes to the
// assembler with it. With SL nonzero its ICV ends at SecTAG + SL + 16 and the padding after it
// is dropped (the beat that holds the ICV's end waits in a register for the last beat's flags).
// Latency: a first beat on the port is in the head stage 1 cycle later; its context request
// leaves 1 cycle after the port; a beat leaves the head stage in the cycle it is processed.
// Handshakes: valid/ready on s_axis, start_req and asm; the response is read while valid, used by
// this stage (start_rsp_pop_o) or the assembler (start_rsp_taken_i) and taken from the store one
// cycle later (start_rsp_done_i); pushes have room by credit.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_inl_types.svh"
module jice_inl_ingress
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned BufDepth = 128,  // egress buffer entries (beat credits)
  parameter int unsigned MaxFrames = 16,  // frames in the port (frame credits)
  // cycles from a J0 slot taken by the core to the frame's first egress beat (egress hold)
  parameter int unsigned ProtectDelay = 67,
  parameter int unsigned ValidateDelay = 73,
  localparam type jice_inl_beat_t = `JICE_INL_BEAT_T(Cfg),
  localparam type jice_inl_intake_t = `JICE_INL_INTAKE_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg),
  localparam int unsigned WinCntWidth = $clog2(BlockBytes + DataBytes + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     test_en_i,  // opens the clock gates for scan
  // AXI4-Stream ingress; tuser is the sideband word on the first beat of a frame
  input  logic                     s_axis_tvalid_i,
  output logic                     s_axis_tready_o,
  input  logic [DataWidth-1:0]     s_axis_tdata_i,
  input  logic [DataBytes-1:0]     s_axis_tkeep_i,
  input  logic                     s_axis_tlast_i,
  input  jice_sb_t                 s_axis_tuser_i,
  // frame start: requests to the context store and their responses (read here)
  output logic                     start_req_valid_o,
  input  logic                     start_req_ready_i,
  output jice_inl_start_req_t      start_req_o,
  input  logic                     start_rsp_valid_i,
  output logic                     start_rsp_pop_o,
  input  jice_inl_start_rsp_t      start_rsp_i,
  input  logic                     start_rsp_ecc_i,  // the record read had an ECC error
  input  logic                     start_rsp_taken_i,  // the assembler used it (J0 item)
  input  logic                     start_rsp_done_i,  // the response is taken from the store
  // data beats of frames with crypto work to the assembler
  input  logic [1:0]               asm_blocks_i,  // assembler: blocks its window still gives
  input  logic [WinCntWidth-1:0]   asm_avail_i,  // assembler: bytes of its open frame
  input  logic                     asm_open_i,  // assembler: frame open, no AAD cut ahead
  input  logic                     asm_stall_i,  // assembler: item register full
  input  logic                     start_hold_i,  // the store takes no frame start next cycle
  input  logic                     gap_req_i,  // the core asks for a free slot before a frame
  input  logic                     core_wait_i,  // the core leaves an item waiting this cycle
  output logic                     asm_valid_o,
  input  logic                     asm_ready_i,
  output jice_inl_beat_t           asm_beat_o,
  output logic                     asm_first_o,  // first data beat: asm_hdr_o is valid
  output jice_inl_hdr_t            asm_hdr_o,
  output logic [127:0]             asm_icv_o,  // validate, last data beat: received ICV
  // data beats of every frame to the egress buffer
  output logic                     ebuf_push_o,
  output jice_inl_beat_t           ebuf_beat_o,
  // frame records: info of every frame (first beat), tail of frames with crypto work (last)
  output logic                     efrm_push_o,
  output jice_inl_efrm_t           efrm_o,
  output logic                     tail_push_o,
  output jice_inl_tail_t           tail_o,
  // credit returns: a beat left the egress buffer, a frame left the egress
  input  logic                     beat_done_i,
  input  logic                     frame_done_i,
  output logic                     credits_empty_o,  // no egress buffer credit left
  // no frame inside, every credit home
  output logic                     idle_o
);

  localparam int unsigned IcvBeats = InlIcvBytes / DataBytes;
  localparam int unsigned PnBeat = InlPnOffset / DataBytes;
  localparam int unsigned HeldWidth = $clog2(IcvBeats + 1);
  localparam int unsigned StripBits = (IcvBeats + 1) * DataWidth;
  // The SecTAG's TCI/AN and SL octets share one beat: beat 0 at 128 bits, beat 1 at 64
  localparam int unsigned SlBeat = InlSlOffset / DataBytes;
  localparam int unsigned SlLane = InlSlOffset % DataBytes;
  localparam int unsigned TciLane = InlTciOffset % DataBytes;

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth == 64) || (DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(PnAlignCheck_A, (InlPnOffset % DataBytes) == 0,
                      "the PN field must start a beat (Cfg.DataWidth)")
  `JICE_STATIC_ASSERT(SlBeatCheck_A, (InlTciOffset / DataBytes) == SlBeat,
                      "the TCI/AN and SL octets must share a beat (Cfg.DataWidth)")

  // -----------------------------------------------------------------------------------------------
  // Intake: credits, sideband checks, context requests, intake FIFO
  // -----------------------------------------------------------------------------------------------
  logic             head_valid;
  logic             head_pop;  // the head stage takes the intake FIFO's head
  jice_inl_intake_t head;
  logic [1:0]       drops;  // beats of a validated frame that leave no egress entry
  logic             intake_idle;
  logic             head_rsp_wait;  // checks: a first beat waits at the head for its response

  jice_inl_intake #(
    .Cfg          (Cfg),
    .BufDepth     (BufDepth),
    .MaxFrames    (MaxFrames),
    .ProtectDelay (ProtectDelay),
    .ValidateDelay(ValidateDelay)
  ) u_intake (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .test_en_i        (test_en_i),
    .s_axis_tvalid_i  (s_axis_tvalid_i),
    .s_axis_tready_o  (s_axis_tready_o),
    .s_axis_tdata_i   (s_axis_tdata_i),
    .s_axis_tkeep_i   (s_axis_tkeep_i),
    .s_axis_tlast_i   (s_axis_tlast_i),
    .s_axis_tuser_i   (s_axis_tuser_i),
    .start_req_valid_o(start_req_valid_o),
    .start_req_ready_i(start_req_ready_i),
    .start_req_o      (start_req_o),
    .head_valid_o     (head_valid),
    .head_ready_i     (head_pop),
    .head_o           (head),
    .strip_drops_i    (drops),
    .asm_blocks_i     (asm_blocks_i),
    .asm_avail_i      (asm_avail_i),
    .asm_open_i       (asm_open_i),
    .asm_stall_i      (asm_stall_i),
    .start_hold_i     (start_hold_i),
    .gap_req_i        (gap_req_i),
    .core_wait_i      (core_wait_i),
    .head_rsp_wait_i  (head_rsp_wait),
    .beat_done_i      (beat_done_i),
    .frame_done_i     (frame_done_i),
    .credits_empty_o  (credits_empty_o),
    .idle_o           (intake_idle)
  );

  // -----------------------------------------------------------------------------------------------
  // Head stage: frame decision on the first beat
  // -----------------------------------------------------------------------------------------------
  logic     owed_q;  // the store's head response belongs to a frame already decided
  logic     owed_d;
  logic     need_rsp;
  logic     rsp_ok;
  logic     ctx_usable;
  logic     start_crypto;
  jice_es_flags_t start_err;
  logic     is_first;
  logic     go;  // the head stage takes its beat in this cycle

  logic     rsp_ctx_err;

  assign is_first    = head.first;
  assign need_rsp    = !head.sb_bad;
  assign rsp_ok      = start_rsp_valid_i && !owed_q;
  // The store decides the start errors; CTX_ERR and NO_KEY each come alone, POLICY_FAIL and
  // PN_EXHAUST (protect only) together when both apply. A record read with an uncorrectable ECC
  // error is a context error whatever the flags say: its key is never used.
  assign rsp_ctx_err = start_rsp_i.ctx_err || start_rsp_ecc_i;
  assign ctx_usable  = !rsp_ctx_err && !start_rsp_i.no_key;

  always_comb begin : p_start_err
    start_err             = '0;
    start_err.malformed   = head.sb_bad;
    start_err.ctx_err     = need_rsp && rsp_ctx_err;
    start_err.no_key      = need_rsp && !rsp_ctx_err && start_rsp_i.no_key;
    start_err.policy_fail = need_rsp && ctx_usable && start_rsp_i.policy_fail;
    start_err.pn_exhaust  = need_rsp && ctx_usable && (head.sb.dir == InlDirProtect) &&
                            start_rsp_i.pn_exhaust;
  end

  assign start_crypto = (start_err == '0);

  // Frame state, loaded on the first beat
  logic                         f_crypto_q;
  logic                         f_dir_q;
  logic [63:0]                  f_pn_q;
  logic [CtxWidth-1:0]          f_ctx_q;
  logic [7:0]                   f_aad_len_q;
  jice_inl_hdr_t                f_hdr_q;
  logic [1:0]                   f_beat_idx_q;  // beats of the frame so far, saturating at 3
  logic [1:0]                   f_beat_idx_d;
  logic [InlFrameCntWidth-1:0]  f_bytes_q;  // bytes of the frame so far, saturating
  logic                         f_keep_bad_q;  // a beat of the frame so far broke tkeep
  logic                         f_keep_bad_d;
  logic                         f_first_out_q;  // no data beat of the frame has left yet
  logic                         f_first_out_d;
  logic                         frame_load;

  // Values of the beat in the head stage: from the decision on a first beat, else the frame state
  logic                         cur_crypto;
  logic                         cur_dir;
  logic                         cur_strip;
  logic [63:0]                  cur_pn;
  logic [7:0]                   cur_aad_len;
  logic [1:0]                   cur_beat_idx;
  logic [InlFrameCntWidth-1:0]  cur_bytes;
  jice_inl_hdr_t                cur_hdr;
  jice_inl_hdr_t                first_hdr;
  logic [InlTextStartWidth-1:0] first_text_start;

  assign first_text_start = InlTextStartWidth'(head.sb.aad_len) +
                            ((head.sb.mode == INL_CONF_OFS) ?
                             InlTextStartWidth'(head.sb.conf_offset) : '0);

  always_comb begin : p_first_hdr
    first_hdr.dir        = head.sb.dir;
    first_hdr.has_text   = (head.sb.mode == INL_CONF) || (head.sb.mode == INL_CONF_OFS);
    first_hdr.text_start = first_text_start;
  end

  assign cur_crypto   = is_first ? start_crypto : f_crypto_q;
  assign cur_dir      = is_first ? head.sb.dir : f_dir_q;
  assign cur_strip    = cur_crypto && (cur_dir == InlDirValidate);
  assign cur_pn       = is_first ? start_rsp_i.pn : f_pn_q;
  assign cur_aad_len  = is_first ? head.sb.aad_len : f_aad_len_q;
  assign cur_beat_idx = is_first ? 2'd0 : f_beat_idx_q;
  assign cur_hdr      = is_first ? first_hdr : f_hdr_q;

  // -----------------------------------------------------------------------------------------------
  // Head stage: data of the beat (PN insertion, zeroing), byte count, end errors
  // -----------------------------------------------------------------------------------------------
  logic [DataWidth-1:0]        data_x;
  logic [InlFrameCntWidth-1:0] bytes_sum;
  logic [InlFrameCntWidth-1:0] bytes_after;
  logic                        len_over;
  logic                        len_short;
  logic                        keep_bad;
  logic                        rx_err;
  logic                        mal_end;
  logic                        end_err;
  logic                        sl_len_bad;  // the SL octet does not fit the frame (below)

  always_comb begin : p_data_x
    data_x = head.data;
    if (!cur_crypto) begin
      // no plaintext and no unprotected data of a frame with a start error leave
      data_x = '0;
    end else if ((cur_dir == InlDirProtect) && (cur_beat_idx == 2'(PnBeat))) begin
      for (int unsigned i = 0; i < InlPnBytes; i++) begin
        if (BeatCntWidth'(i) < head.cnt) begin
          data_x[8*i+:8] = cur_pn[8*(InlPnBytes-1-i)+:8];
        end
      end
    end
  end

  assign cur_bytes   = is_first ? '0 : f_bytes_q;
  assign bytes_sum   = cur_bytes + InlFrameCntWidth'(head.cnt);
  // saturate above the limit: the count only needs to tell "longer than InlFrameMaxBytes"
  assign bytes_after = (bytes_sum > InlFrameCntWidth'(InlFrameMaxBytes)) ?
                       InlFrameCntWidth'(InlFrameMaxBytes + 1) : bytes_sum;
  assign len_over    = (bytes_after > InlFrameCntWidth'(InlFrameMaxBytes));
  assign len_short   = (cur_dir == InlDirProtect) ?
                       (bytes_after < InlFrameCntWidth'(cur_aad_len)) :
                       (bytes_after < (InlFrameCntWidth'(cur_aad_len) +
                                       InlFrameCntWidth'(InlIcvBytes)));
  assign keep_bad    = head.keep_bad || (!is_first && f_keep_bad_q);
  // Start-error frames have no end checks; RX_ERR is reported on every frame
  assign mal_end     = cur_crypto && (len_over || len_short || keep_bad || sl_len_bad);
  assign rx_err      = head.last && head.sb.reserved[InlRxErrBit];
  // An end error: no ICV (protect), no ICV or replay check and no replay update (validate)
  assign end_err     = mal_end || rx_err;

  // -----------------------------------------------------------------------------------------------
  // Head stage: SecTAG short length (SL)
  // -----------------------------------------------------------------------------------------------
  // The SL octet is read from the beat that holds bytes 14 and 15 (with the SC bit of the TCI,
  // which gives the SecTAG's end). sl_lim is the frame length it sets: protect, SecTAG + SL
  // (exactly) or SecTAG + 48 at least (SL 0); validate, the same plus the ICV, where with SL
  // nonzero the octets past it are padding. An SL octet of 48 or more (reserved bits included),
  // or an SL whose end lies inside the AAD_LEN header, is MALFORMED.
  logic                        sl_load;
  logic [7:0]                  sl_oct;
  logic                        sl_sc;
  logic [7:0]                  sl_tag_end;
  logic                        sl_ok;
  logic                        sl_nz;
  logic [7:0]                  sl_lim;
  logic [7:0]                  sl_len_min;
  logic                        sl_bad;
  logic                        f_sl_seen_q;  // the frame's SL octet was read
  logic                        f_sl_seen_d;
  logic                        f_sl_nz_q;  // SL 1..47: the frame's length is set by it
  logic                        f_sl_nz_d;
  logic                        f_sl_bad_q;  // the SL octet is MALFORMED
  logic                        f_sl_bad_d;
  logic [7:0]                  f_sl_lim_q;
  logic [7:0]                  f_sl_lim_d;
  logic [7:0]                  f_sl_rem_q;  // validate, SL nonzero: bytes to the ICV's end
  logic [7:0]                  f_sl_rem_d;

  assign sl_load    = go && (cur_beat_idx == 2'(SlBeat)) && (head.cnt > BeatCntWidth'(SlLane));
  assign sl_oct     = head.data[8*SlLane+:8];
  assign sl_sc      = head.data[8*TciLane+InlTciScBit];
  assign sl_tag_end = 8'(InlSecTagEnd) + (sl_sc ? 8'(InlSciBytes) : 8'd0);
  assign sl_ok      = (sl_oct < 8'(InlSlLimit));
  assign sl_nz      = sl_ok && (sl_oct != 8'd0);
  assign sl_lim     = sl_tag_end + (sl_nz ? sl_oct : 8'(InlSlLimit)) +
                      ((cur_dir == InlDirValidate) ? 8'(InlIcvBytes) : 8'd0);
  assign sl_len_min = cur_aad_len + ((cur_dir == InlDirValidate) ? 8'(InlIcvBytes) : 8'd0);
  assign sl_bad     = !sl_ok || (sl_nz && (sl_lim < sl_len_min));

  always_comb begin : p_sl_state
    f_sl_seen_d = f_sl_seen_q;
    f_sl_nz_d   = f_sl_nz_q;
    f_sl_bad_d  = f_sl_bad_q;
    f_sl_lim_d  = f_sl_lim_q;
    f_sl_rem_d  = f_sl_rem_q;
    if (go && is_first) begin
      f_sl_seen_d = 1'b0;
      f_sl_nz_d   = 1'b0;
    end
    if (go && (f_sl_rem_q > 8'(head.cnt))) begin
      f_sl_rem_d = f_sl_rem_q - 8'(head.cnt);
    end else if (go) begin
      f_sl_rem_d = '0;
    end
    if (sl_load) begin
      f_sl_seen_d = 1'b1;
      f_sl_nz_d   = sl_nz;
      f_sl_bad_d  = sl_bad;
      f_sl_lim_d  = sl_lim;
      // bytes after this beat up to the length SL sets (this beat ends at byte 15 or before)
      f_sl_rem_d  = sl_lim - 8'(bytes_after);
    end
  end

  // End check at the last beat (the SL octet is read before the last beat of every frame long
  // enough to pass the AAD_LEN checks): shorter than the SL's length, a protected frame longer
  // than a nonzero SL gives, or a MALFORMED octet
  assign sl_len_bad = !is_first && f_sl_seen_q && (f_sl_bad_q ||
                                      (bytes_after < InlFrameCntWidth'(f_sl_lim_q)) ||
                                      ((cur_dir == InlDirProtect) && f_sl_nz_q &&
                                       (bytes_after != InlFrameCntWidth'(f_sl_lim_q))));

  // -----------------------------------------------------------------------------------------------
  // Head stage: ICV strip of a validated frame
  // -----------------------------------------------------------------------------------------------
  logic [IcvBeats-1:0][DataWidth-1:0] st_data_q;  // held beats, 0 oldest
  logic [IcvBeats-1:0][DataWidth-1:0] st_data_d;
  logic [HeldWidth-1:0]               st_num_q;
  logic [HeldWidth-1:0]               st_num_d;
  logic [HeldWidth-1:0]               held;
  logic                               drain_q;  // a short frame's last beat waits to leave
  logic                               drain_d;
  jice_inl_beat_t                     drain_beat_q;
  jice_inl_beat_t                     drain_beat_d;
  logic [StripBits-1:0]               strip_win;
  logic [127:0]                       strip_icv;
  // Padding after the ICV of a validated frame with SL nonzero: the beat that holds the ICV's
  // last byte waits in pad_data_q (its bytes up to that one: pad_cnt_q) for the frame's last beat
  logic                               f_pad_q;  // the frame's padding is being dropped
  logic                               f_pad_d;
  logic [DataWidth-1:0]               pad_data_q;
  logic [BeatCntWidth-1:0]            pad_cnt_q;
  logic                               sl_end;  // this beat holds the ICV's last byte
  logic [BeatCntWidth-1:0]            end_cnt;  // bytes of the last beat that count
  logic                               pad_load;

  assign held    = is_first ? '0 : st_num_q;
  assign sl_end  = cur_strip && !is_first && f_sl_nz_q && !f_pad_q && (f_sl_rem_q != '0) &&
                   (f_sl_rem_q <= 8'(head.cnt));
  assign end_cnt = f_pad_q ? pad_cnt_q : (sl_end ? BeatCntWidth'(f_sl_rem_q) : head.cnt);

  // The received ICV: the 16 bytes before the frame's end (the last beat, or the beat that holds
  // the ICV's last byte when padding follows) in the held beats and that beat
  always_comb begin : p_strip_win
    strip_win = {(f_pad_q ? pad_data_q : head.data), st_data_q};
    strip_icv = 128'(strip_win >> (8 * end_cnt));
  end

  // One data beat out (or none) per processed beat
  logic           out_valid;
  logic           short_two;
  jice_inl_beat_t out_beat;
  logic [127:0]   out_icv;

  always_comb begin : p_out
    out_valid        = 1'b1;
    out_beat.data    = data_x;
    out_beat.cnt     = head.cnt;
    out_beat.last    = head.last;
    out_beat.malformed = head.last && mal_end;
    out_beat.rx_err  = rx_err;
    out_icv          = '0;
    st_data_d        = st_data_q;
    st_num_d         = is_first ? '0 : st_num_q;
    short_two        = 1'b0;
    drops            = '0;
    pad_load         = 1'b0;
    if (drain_q) begin
      // no intake beat is processed in a drain cycle
      out_beat = drain_beat_q;
    end else if (cur_strip && f_pad_q) begin
      out_valid = 1'b0;
      drops     = 2'd1;
      if (head.last) begin
        // the frame's end: the oldest held beat is the last data beat, as below, with the
        // count of the beat that holds the ICV's end
        out_valid     = 1'b1;
        out_beat.data = st_data_q[0];
        out_beat.cnt  = pad_cnt_q;
        out_icv       = strip_icv;
        st_num_d      = '0;
        drops         = 2'(IcvBeats + 1);
      end
    end else if (cur_strip && sl_end && !head.last) begin
      // the ICV ends in this beat and padding follows: the beat waits for the last one
      out_valid = 1'b0;
      pad_load  = 1'b1;
    end else if (cur_strip) begin
      if (!head.last) begin
        if (held == HeldWidth'(IcvBeats)) begin
          out_beat.data = st_data_q[0];
          out_beat.cnt  = BeatCntWidth'(DataBytes);
          for (int unsigned i = 0; i + 1 < IcvBeats; i++) begin
            st_data_d[i] = st_data_q[i+1];
          end
          st_data_d[IcvBeats-1] = data_x;
        end else begin
          out_valid       = 1'b0;
          st_data_d[held] = data_x;
          st_num_d        = held + 1'b1;
        end
      end else if (held == HeldWidth'(IcvBeats)) begin
        // the oldest held beat is the last data beat, with the count of the last beat (up to
        // the ICV's end where SL sets it)
        out_beat.data = st_data_q[0];
        out_beat.cnt  = end_cnt;
        out_icv       = strip_icv;
        st_num_d      = '0;
        drops         = 2'(IcvBeats);
      end else if ((held == HeldWidth'(IcvBeats - 1)) &&
                   (head.cnt == BeatCntWidth'(DataBytes))) begin
        // exactly 16 bytes: everything is ICV, one null beat carries the flags
        out_beat.data = '0;
        out_beat.cnt  = '0;
        st_num_d      = '0;
        drops         = 2'(IcvBeats - 1);
      end else if (held != '0) begin
        // shorter than 16 bytes (two beats at 64 bits): unstripped, the last beat next cycle
        out_beat.data = st_data_q[0];
        out_beat.cnt  = BeatCntWidth'(DataBytes);
        out_beat.last = 1'b0;
        out_beat.malformed = 1'b0;
        out_beat.rx_err = 1'b0;
        st_num_d      = '0;
        short_two     = 1'b1;
      end
      // a single beat shorter than 16 bytes leaves unstripped as it is
    end
  end

  // The last beat of a validated frame of two beats and fewer than 16 bytes leaves in a drain
  // cycle after the first one
  always_comb begin : p_drain
    drain_d           = drain_q;
    drain_beat_d.data = data_x;
    drain_beat_d.cnt  = head.cnt;
    drain_beat_d.last = 1'b1;
    drain_beat_d.malformed = 1'b1;
    drain_beat_d.rx_err = rx_err;
    if (drain_q && asm_ready_i) begin
      drain_d = 1'b0;
    end else if (go && short_two) begin
      drain_d = 1'b1;
    end
  end

  // The beat goes when its frame is decided and the assembler can take it (frames with crypto)
  logic head_go_ok;

  assign head_go_ok = head_valid && (!is_first || !need_rsp || rsp_ok);
  assign head_rsp_wait = head_valid && is_first && need_rsp && !rsp_ok;
  assign go         = !drain_q && head_go_ok && (!out_valid || !cur_crypto || asm_ready_i);
  assign head_pop   = go;

  // A drain beat is the last data beat of a short validated frame (crypto work, unstripped)
  logic drain_go;
  assign drain_go = drain_q && asm_ready_i;

  assign asm_valid_o = drain_q || (!drain_q && head_go_ok && out_valid && cur_crypto);
  assign asm_beat_o  = out_beat;
  assign asm_first_o = drain_q ? 1'b0 : (is_first || f_first_out_q);
  assign asm_hdr_o   = cur_hdr;
  assign asm_icv_o   = out_icv;

  assign ebuf_push_o = drain_go || (go && out_valid);
  assign ebuf_beat_o = out_beat;

  // The frame's context response: this stage uses it for a start error; the assembler with the
  // J0 item of a frame with crypto work. It is owed from the frame's first beat until the store
  // has given it up, so the next frame waits for its own.
  assign start_rsp_pop_o = go && is_first && need_rsp && !start_crypto;

  always_comb begin : p_owed
    owed_d = owed_q;
    if (go && is_first && need_rsp) begin
      owed_d = 1'b1;
    end
    if (start_rsp_done_i) begin
      owed_d = 1'b0;
    end
  end

  // Frame records
  always_comb begin : p_efrm
    efrm_o.crypto     = start_crypto;
    efrm_o.ctx        = head.sb.ctx;
    efrm_o.dir        = head.sb.dir;
    efrm_o.has_text   = first_hdr.has_text;
    efrm_o.text_start = first_text_start;
    efrm_o.start_err  = start_err;
  end

  assign efrm_push_o = go && is_first;

  always_comb begin : p_tail
    tail_o.dir       = cur_dir;
    tail_o.ctx       = is_first ? head.sb.ctx : f_ctx_q;
    tail_o.pn        = cur_pn;
    tail_o.end_err   = end_err;
  end

  assign tail_push_o = go && head.last && cur_crypto;

  // Frame state
  assign frame_load = go && is_first;

  // Frame decision on the first beat; byte count and held beats with every processed beat
  logic                        f_crypto_d;
  logic                        f_dir_d;
  logic [InlFrameCntWidth-1:0] f_bytes_d;
  logic [HeldWidth-1:0]        st_num_next;

  always_comb begin : p_frame_load
    f_crypto_d  = frame_load ? start_crypto : f_crypto_q;
    f_dir_d     = frame_load ? head.sb.dir : f_dir_q;
    f_bytes_d   = go ? bytes_after : f_bytes_q;
    st_num_next = go ? st_num_d : st_num_q;
  end

  always_comb begin : p_frame_state
    f_beat_idx_d  = f_beat_idx_q;
    f_first_out_d = f_first_out_q;
    f_keep_bad_d  = f_keep_bad_q;
    if (go) begin
      f_keep_bad_d = keep_bad;
      if (is_first) begin
        f_beat_idx_d  = 2'd1;
        f_first_out_d = !out_valid;
      end else begin
        if (f_beat_idx_q != 2'd3) begin
          f_beat_idx_d = f_beat_idx_q + 1'b1;
        end
        if (out_valid) begin
          f_first_out_d = 1'b0;
        end
      end
    end
  end

  always_comb begin : p_pad
    f_pad_d = f_pad_q;
    if (go && (is_first || head.last)) begin
      f_pad_d = 1'b0;
    end else if (go && pad_load) begin
      f_pad_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_sl_seen_q <= 1'b0;
      f_sl_nz_q   <= 1'b0;
      f_sl_bad_q  <= 1'b0;
      f_sl_lim_q  <= '0;
      f_sl_rem_q  <= '0;
      f_pad_q     <= 1'b0;
    end else begin
      f_sl_seen_q <= f_sl_seen_d;
      f_sl_nz_q   <= f_sl_nz_d;
      f_sl_bad_q  <= f_sl_bad_d;
      f_sl_lim_q  <= f_sl_lim_d;
      f_sl_rem_q  <= f_sl_rem_d;
      f_pad_q     <= f_pad_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= 1'b0;
      f_crypto_q    <= 1'b0;
      f_dir_q       <= 1'b0;
      f_beat_idx_q  <= '0;
      f_bytes_q     <= '0;
      f_first_out_q <= 1'b0;
      f_keep_bad_q  <= 1'b0;
      st_num_q      <= '0;
      drain_q       <= 1'b0;
    end else begin
      owed_q        <= owed_d;
      f_beat_idx_q  <= f_beat_idx_d;
      f_first_out_q <= f_first_out_d;
      f_keep_bad_q  <= f_keep_bad_d;
      drain_q       <= drain_d;
      f_crypto_q    <= f_crypto_d;
      f_dir_q       <= f_dir_d;
      f_bytes_q     <= f_bytes_d;
      st_num_q      <= st_num_next;
    end
  end

  // Datapath registers, each bank clocked only when it loads: the frame header (90 bits) on a
  // frame's first beat, the held beats of the ICV strip, the drain beat (64 bits only)
  logic hdr_clk;
  logic strip_en;
  logic strip_clk;

  jice_clk_gate u_hdr_cg (
    .clk_i    (clk_i),
    .en_i     (frame_load),
    .test_en_i(test_en_i),
    .clk_o    (hdr_clk)
  );

  always_ff @(posedge hdr_clk) begin
    f_pn_q      <= start_rsp_i.pn;
    f_ctx_q     <= head.sb.ctx;
    f_aad_len_q <= head.sb.aad_len;
    f_hdr_q     <= first_hdr;
  end

  assign strip_en = go && cur_strip;

  jice_clk_gate u_strip_cg (
    .clk_i    (clk_i),
    .en_i     (strip_en),
    .test_en_i(test_en_i),
    .clk_o    (strip_clk)
  );

  always_ff @(posedge strip_clk) begin
    st_data_q <= st_data_d;
  end

  // The beat that holds the ICV's end of a padded frame, clocked only when it loads
  logic pad_en;
  logic pad_clk;

  assign pad_en = go && pad_load;

  jice_clk_gate u_pad_cg (
    .clk_i    (clk_i),
    .en_i     (pad_en),
    .test_en_i(test_en_i),
    .clk_o    (pad_clk)
  );

  always_ff @(posedge pad_clk) begin
    pad_data_q <= data_x;
    pad_cnt_q  <= BeatCntWidth'(f_sl_rem_q);
  end

  if (IcvBeats > 1) begin : g_drain_beat
    logic drain_en;
    logic drain_clk;

    assign drain_en = go && short_two;

    jice_clk_gate u_drain_cg (
      .clk_i    (clk_i),
      .en_i     (drain_en),
      .test_en_i(test_en_i),
      .clk_o    (drain_clk)
    );

    always_ff @(posedge drain_clk) begin
      drain_beat_q <= drain_beat_d;
    end
  end else begin : g_no_drain_beat
    // One held beat (128 bits): a validated frame shorter than 16 bytes is a single beat and
    // never needs a drain cycle
    logic unused_drain_beat;

    assign unused_drain_beat = ^drain_beat_d;
    assign drain_beat_q      = '0;
  end

  assign idle_o = intake_idle && !owed_q && !drain_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  // Responses of the context store
  `JICE_ASSERT(RspStable_A, start_rsp_valid_i && !start_rsp_done_i |=> start_rsp_valid_i && $stable
                            (start_rsp_i))
  `JICE_ASSERT(RspPopValid_A, start_rsp_pop_o |-> start_rsp_valid_i && !owed_q)
  `JICE_ASSERT(RspTakenOwed_A, start_rsp_taken_i |-> owed_q || (go && is_first && start_crypto))
  `JICE_ASSERT(RspOnePop_A, !(start_rsp_pop_o && start_rsp_taken_i))
  `JICE_ASSERT(RspDoneOwed_A, start_rsp_done_i |-> owed_q && start_rsp_valid_i)
  // Assembler handshake
  `JICE_ASSERT(AsmStable_A, asm_valid_o && !asm_ready_i |=> asm_valid_o && $stable(asm_beat_o)
                            && $stable(asm_first_o) && $stable(asm_hdr_o) && $stable(asm_icv_o))
  // A drain cycle belongs to a validated frame with crypto work
  `JICE_ASSERT(DrainOnlyValidate_A, drain_q |-> f_crypto_q && (f_dir_q == InlDirValidate))
  // Padding: only in a validated frame with SL nonzero, whose ICV's end follows IcvBeats held
  // beats (SL frames are at least SecTAG + 1 + 16 = 37 bytes long)
  `JICE_ASSERT(PadOnlySl_A, f_pad_q |-> f_crypto_q && (f_dir_q == InlDirValidate) && f_sl_nz_q)
  `JICE_ASSERT(PadHeld_A, go && (pad_load || sl_end) |-> (held == HeldWidth'(IcvBeats)))

endmodule : jice_inl_ingress
