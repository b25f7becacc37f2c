// Egress of the inline port: frame beats wait in the egress buffer (jice_ram_2p behind
// jice_ram_fifo), the core's text blocks in the text buffer; the merge writes the text into
// the frame bytes, appends the ICV (protect), puts the status on the last beat and holds each
// frame's first beat until every later beat of the frame is sure to be ready in its cycle.
// Text block k covers frame bytes [T + 16k, T + 16k + 16), T the text start. A beat takes a new
// block when its bytes reach past the last one taken; its text bytes are bytes text_ofs_q.. of
// {new block, last block}, text_ofs_q moving by DataBytes per beat and back by 16 per block. The
// ICV goes into the free bytes of the last beat (a shift by the last beat's count) and
// IcvBeats more beats, the last one with the count of the frame's last beat.
// Release of a frame with crypto work: fixed-latency AES, the hold (jice_inl_hold: Delay cycles
// of progress after its J0) or its result; iterative AES, its result (the whole frame is in the
// buffer), or, for a frame longer than the buffer (InlFrameBytes), its beats filling the buffer.
// Frames with a start error leave as they arrive. Every text block in the text buffer belongs
// to a beat still in the egress buffer, so the text buffer always takes the core's next block.
// Latency: a beat on the port one cycle after the merge; the core's result is used in the cycle
// it arrives. Frame counters (INL_*): one cycle after a frame has left.
// Handshakes: valid/ready on oblk and m_axis; pushes have room by credit; res_pop_o only with
// res_valid_i.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_inl_types.svh"
module jice_inl_egress
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned BufDepth = 128,  // egress buffer and text buffer entries
  parameter int unsigned MaxFrames = 16,  // frames in the port
  parameter int unsigned ProtectDelay = 68,  // J0 taken -> first egress beat, protect
  parameter int unsigned ValidateDelay = 73,  // J0 taken -> first egress beat, validate
  localparam type jice_inl_beat_t = `JICE_INL_BEAT_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // opens the clock gates for scan
  // data beats and frame info from the ingress
  input  logic                 ebuf_push_i,
  input  jice_inl_beat_t       ebuf_beat_i,
  input  logic                 efrm_push_i,
  input  jice_inl_efrm_t       efrm_i,
  // text blocks of the crypto core
  input  logic                 oblk_valid_i,
  output logic                 oblk_ready_o,
  input  jice_oblk_t           oblk_i,
  // complete result of the oldest frame with crypto work
  input  logic                 res_valid_i,
  input  jice_inl_res_t        res_i,
  output logic                 res_pop_o,
  // inline items taken by the core (hold): J0, the frame's last item, the frame's direction
  input  logic                 item_taken_i,
  input  logic                 item_j0_i,
  input  logic                 item_last_i,
  input  logic                 item_dir_i,
  // the ingress has no egress buffer credit left
  input  logic                 credits_empty_i,
  // credit returns: a beat left the buffer, a frame left the port
  output logic                 beat_done_o,
  output logic                 frame_done_o,
  // AXI4-Stream egress; tuser is the status on the last beat of a frame
  output logic                 m_axis_tvalid_o,
  input  logic                 m_axis_tready_i,
  output logic [DataWidth-1:0] m_axis_tdata_o,
  output logic [DataBytes-1:0] m_axis_tkeep_o,
  output logic                 m_axis_tlast_o,
  output jice_es_t             m_axis_tuser_o,
  // frame counters (wrapping)
  output logic [31:0]          cnt_protected_o,
  output logic [31:0]          cnt_validated_o,
  output logic [31:0]          cnt_icv_fail_o,
  output logic [31:0]          cnt_replay_fail_o,
  output logic [31:0]          cnt_err_o,
  // the frame in its item phase has started in the egress: its items must not stall (checks)
  output logic                 phase_started_o,
  // no frame inside
  output logic                 idle_o
);

  localparam int unsigned IcvBeats = InlIcvBytes / DataBytes;
  localparam int unsigned BeatShift = $clog2(DataBytes);
  localparam int unsigned PreWidth = InlTextStartWidth - BeatShift;
  localparam int unsigned EndsWidth = $clog2(BufDepth + 4);
  localparam int unsigned IcvCntWidth = $clog2(IcvBeats + 1);
  localparam bit TimedHold = Cfg.AesUnrolled;
  // ICV bytes still to send move down by one beat per extra beat (one extra beat at 128 bits)
  localparam int unsigned RemShift = (IcvBeats > 1) ? DataWidth : 0;

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth == 64) || (DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  typedef struct packed {
    logic [127:0] data;  // bus order, zero past the block's bytes
    logic         last;  // last text block of the frame
  } text_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DataBytes-1:0] keep;
    logic                 last;
    jice_es_t             user;
  } axis_beat_t;

  function automatic logic [DataBytes-1:0] keep_of(logic [BeatCntWidth-1:0] cnt);
    logic [DataBytes-1:0] k;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      k[i] = (BeatCntWidth'(i) < cnt);
    end
    return k;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Buffers
  // -----------------------------------------------------------------------------------------------
  logic           beat_buf_in_ready;
  logic           head_beat_valid;
  logic           head_beat_pop;
  jice_inl_beat_t head_beat;
  logic           head_text_valid;
  logic           head_text_pop;
  text_t          text_in;
  text_t          head_text;
  logic           frm_buf_in_ready;
  logic           head_frm_valid;
  logic           head_frm_pop;
  jice_inl_efrm_t head_frm;
  logic [$clog2(BufDepth+4)-1:0]  beat_count;
  logic [$clog2(BufDepth+4)-1:0]  text_count;
  logic [$clog2(MaxFrames+1)-1:0] frm_count;

  jice_ram_fifo #(
    .T    (jice_inl_beat_t),
    .Depth(BufDepth)
  ) u_beat_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (ebuf_push_i),
    .in_ready_o (beat_buf_in_ready),
    .in_data_i  (ebuf_beat_i),
    .out_valid_o(head_beat_valid),
    .out_ready_i(head_beat_pop),
    .out_data_o (head_beat),
    .count_o    (beat_count)
  );

  assign text_in.data = oblk_i.data;
  assign text_in.last = oblk_i.last;

  jice_ram_fifo #(
    .T    (text_t),
    .Depth(BufDepth)
  ) u_text_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (oblk_valid_i),
    .in_ready_o (oblk_ready_o),
    .in_data_i  (text_in),
    .out_valid_o(head_text_valid),
    .out_ready_i(head_text_pop),
    .out_data_o (head_text),
    .count_o    (text_count)
  );

  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (jice_inl_efrm_t),
    .Depth    (MaxFrames),
    .ClockGate(1'b0)
  ) u_frame_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (efrm_push_i),
    .in_ready_o (frm_buf_in_ready),
    .in_data_i  (efrm_i),
    .out_valid_o(head_frm_valid),
    .out_ready_i(head_frm_pop),
    .out_data_o (head_frm),
    .count_o    (frm_count)
  );

  // Last beats in the egress buffer: the oldest frame is complete when one is
  logic [EndsWidth-1:0] ends_q;
  logic [EndsWidth-1:0] ends_d;

  always_comb begin : p_ends
    ends_d = ends_q + EndsWidth'(ebuf_push_i && ebuf_beat_i.last) -
             EndsWidth'(head_beat_pop && head_beat.last);
  end

  // -----------------------------------------------------------------------------------------------
  // Hold
  // -----------------------------------------------------------------------------------------------
  logic [1:0] hold_released;
  logic       hold_start;
  logic       started_in_phase;

  if (TimedHold) begin : g_hold
    jice_inl_hold #(
      .ProtectDelay (ProtectDelay),
      .ValidateDelay(ValidateDelay),
      .MaxFrames    (MaxFrames)
    ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .item_taken_i    (item_taken_i),
      .item_j0_i       (item_j0_i),
      .item_last_i     (item_last_i),
      .item_dir_i      (item_dir_i),
      .start_i         (hold_start),
      .start_dir_i     (head_frm.dir),
      .released_o      (hold_released),
      .phase_started_o (started_in_phase)
    );
  end else begin : g_no_hold
    // Iterative AES: the latency and the rate depend on the traffic; the whole frame waits
    logic unused_hold;
    assign unused_hold      = item_taken_i ^ item_j0_i ^ item_last_i ^ item_dir_i ^ hold_start;
    assign hold_released    = 2'b00;
    assign started_in_phase = 1'b0;
  end

  assign phase_started_o = started_in_phase;

  // -----------------------------------------------------------------------------------------------
  // Merge state
  // -----------------------------------------------------------------------------------------------
  logic                    in_frame_q;  // data beats of the current frame remain
  logic                    in_frame_d;
  logic                    cur_crypto_q;
  logic                    cur_dir_q;
  logic                    cur_has_text_q;
  jice_es_flags_t          cur_start_err_q;
  logic [CtxWidth-1:0]     cur_ctx_q;  // context of the frame, for the status
  logic [PreWidth-1:0]     pre_cnt_q;  // beats before the first text beat
  logic [PreWidth-1:0]     pre_cnt_d;
  logic                    text_on_q;  // the first text beat has left
  logic                    text_on_d;
  logic [BeatShift-1:0]    text_lane_q;  // position of the text start in the first text beat
  logic [4:0]              text_ofs_q;  // window byte of the beat's byte 0: 1..16
  logic [4:0]              text_ofs_d;
  logic [127:0]            last_blk_q;  // last text block taken
  logic                    text_taken_q;  // a text block of the frame was taken
  logic                    text_taken_d;
  logic                    text_last_q;  // the frame's last text block was taken
  logic                    text_last_d;
  logic [IcvCntWidth-1:0]    icv_beats_q;  // ICV beats still to send
  logic [IcvCntWidth-1:0]    icv_beats_d;
  logic [127:0]            icv_rem_q;
  logic [127:0]            icv_rem_d;
  logic [BeatCntWidth-1:0] last_cnt_q;

  // -----------------------------------------------------------------------------------------------
  // Merge: one output beat per cycle
  // -----------------------------------------------------------------------------------------------
  logic       out_room;
  logic       icv_go;
  logic       at_start;
  logic       cur_crypto;
  logic       cur_dir;
  logic       cur_has_text;
  jice_es_flags_t cur_start_err;
  logic [CtxWidth-1:0] cur_ctx;
  logic       complete;
  logic       released;
  logic       frame_ok;
  logic       text_beat;
  logic       first_text;
  logic [4:0] blk_pos;  // position of the next block's first byte in this beat
  logic       take_blk;
  logic       need_res;
  logic       go;
  logic       append;
  axis_beat_t out_beat;
  jice_es_flags_t flags;
  jice_es_t   status;  // the frame's status word, on its last data beat
  jice_es_t   icv_status;  // the status on the last ICV beat of a protected frame

  assign at_start       = !in_frame_q;
  assign cur_crypto    = at_start ? head_frm.crypto : cur_crypto_q;
  assign cur_dir       = at_start ? head_frm.dir : cur_dir_q;
  assign cur_has_text  = at_start ? head_frm.has_text : cur_has_text_q;
  assign cur_start_err = at_start ? head_frm.start_err : cur_start_err_q;
  assign cur_ctx       = at_start ? head_frm.ctx : cur_ctx_q;
  assign complete    = (ends_q != '0);
  // The head frame's result exists only once its last beat is in the buffer (the LEN item
  // follows the last beat), so a result means the whole frame is ready
  // Iterative AES only: a frame longer than the buffer can never be whole in it. While the head
  // frame is not complete every beat behind it is its own, so no credit left means exactly that
  // (the buffer holds InlFrameBytes and one beat more). The hold never needs it: a held frame
  // has fewer beats than the buffer (HeldFits_A).
  assign released    = !head_frm.crypto || hold_released[head_frm.dir] || res_valid_i ||
                       (!TimedHold && !complete && credits_empty_i);
  assign frame_ok    = !at_start || (head_frm_valid && released);

  // The text at_start is never in beat 0 (AAD_LEN >= 20 > DataBytes)
  assign text_beat  = !at_start && cur_crypto && cur_has_text && (pre_cnt_q == '0);
  assign first_text = text_beat && !text_on_q;
  assign blk_pos    = 5'(BlockBytes) - text_ofs_q;
  assign take_blk       = text_beat && ((6'(text_ofs_q) + 6'(DataBytes)) > 6'(BlockBytes)) &&
                      (!head_beat.last || (5'(head_beat.cnt) > blk_pos));
  assign need_res   = head_beat.last && cur_crypto;
  assign icv_go       = (icv_beats_q != '0) && out_room;
  assign go         = (icv_beats_q == '0) && head_beat_valid && frame_ok &&
                      (!take_blk || head_text_valid) && (!need_res || res_valid_i) && out_room;
  // A frame with an end error (MALFORMED, RX_ERR) gets no ICV
  assign append     = head_beat.last && cur_crypto && (cur_dir == InlDirProtect) &&
                      !head_beat.malformed && !head_beat.rx_err;

  assign head_beat_pop      = go;
  assign head_frm_pop      = go && at_start;
  assign head_text_pop      = go && take_blk;
  assign res_pop_o   = go && need_res;
  assign hold_start  = go && at_start && head_frm.crypto;
  assign beat_done_o = go;

  // Status of the frame on its last beat
  always_comb begin : p_flags
    flags           = cur_start_err;
    flags.malformed = cur_start_err.malformed || head_beat.malformed;
    flags.rx_err    = head_beat.rx_err;
    if (cur_crypto && (cur_dir == InlDirValidate)) begin
      flags.icv_fail    = res_i.icv_fail;
      flags.replay_fail = res_i.replay_fail;
    end
  end

  // Status word: the context and direction of the frame beside its flags. A protected frame
  // that gets its ICV has no flag; its ICV beats follow its last data beat while cur_ctx_q and
  // cur_dir_q still hold it (no frame starts before its last ICV beat)
  always_comb begin : p_status
    status.ctx       = cur_ctx;
    status.dir       = cur_dir;
    status.flags     = flags;
    icv_status.ctx   = cur_ctx_q;
    icv_status.dir   = InlDirProtect;
    icv_status.flags = '0;
  end

  // Output beat: frame bytes, text bytes from the window, ICV bytes past the last byte
  logic [255:0]         text_win;
  logic [255:0]         text_shift;
  logic [255:0]         icv_shift;
  logic [DataWidth-1:0] beat_data;

  always_comb begin : p_merge
    text_win   = {(take_blk ? head_text.data : 128'h0), last_blk_q};
    text_shift = text_win >> (8 * text_ofs_q);
    icv_shift  = {128'h0, res_i.icv} << (8 * head_beat.cnt);
    for (int unsigned p = 0; p < DataBytes; p++) begin
      if (BeatCntWidth'(p) >= head_beat.cnt) begin
        beat_data[8*p+:8] = append ? icv_shift[8*p+:8] : 8'h00;
      end else if (text_beat && (!first_text || (BeatShift'(p) >= text_lane_q))) begin
        beat_data[8*p+:8] = text_shift[8*p+:8];
      end else begin
        beat_data[8*p+:8] = head_beat.data[8*p+:8];
      end
    end
  end

  always_comb begin : p_out_beat
    out_beat = '0;
    if (icv_beats_q != '0) begin
      out_beat.data = icv_rem_q[DataWidth-1:0];
      out_beat.keep = (icv_beats_q == IcvCntWidth'(1)) ? keep_of(last_cnt_q) : '1;
      out_beat.last = (icv_beats_q == IcvCntWidth'(1));
      out_beat.user = (icv_beats_q == IcvCntWidth'(1)) ? icv_status : '0;
    end else begin
      out_beat.data = beat_data;
      out_beat.keep = (head_beat.last && !append) ? keep_of(head_beat.cnt) : '1;
      out_beat.last = head_beat.last && !append;
      out_beat.user = (head_beat.last && !append) ? status : '0;
    end
  end

  // Next-state of the merge
  always_comb begin : p_state
    in_frame_d = in_frame_q;
    pre_cnt_d  = pre_cnt_q;
    text_on_d  = text_on_q;
    text_ofs_d      = text_ofs_q;
    text_taken_d  = text_taken_q;
    text_last_d    = text_last_q;
    icv_beats_d     = icv_beats_q;
    icv_rem_d  = icv_rem_q;
    if (icv_go) begin
      icv_beats_d    = icv_beats_q - 1'b1;
      icv_rem_d = icv_rem_q >> RemShift;
    end else if (go) begin
      if (at_start) begin
        // beat 0 is never a text beat: the first text beat is beat T / DataBytes
        pre_cnt_d = PreWidth'(head_frm.text_start >> BeatShift) - 1'b1;
        text_on_d = 1'b0;
        text_ofs_d     = 5'(BlockBytes) - 5'(head_frm.text_start[BeatShift-1:0]);
        text_taken_d = 1'b0;
        text_last_d   = 1'b0;
      end else if (pre_cnt_q != '0) begin
        pre_cnt_d = pre_cnt_q - 1'b1;
      end
      if (text_beat) begin
        text_on_d = 1'b1;
      end
      // the offset moves for the next beat of the frame (its value after the last is unused)
      if (text_beat && !head_beat.last) begin
        text_ofs_d = text_ofs_q + 5'(DataBytes) - (take_blk ? 5'(BlockBytes) : 5'd0);
      end
      if (take_blk) begin
        text_taken_d = 1'b1;
        text_last_d   = head_text.last;
      end
      in_frame_d = !head_beat.last;
      if (append) begin
        icv_beats_d = IcvCntWidth'(IcvBeats);
        // the bytes of the ICV that did not fit into the last beat
        icv_rem_d = res_i.icv >> (8 * (DataBytes - 32'(head_beat.cnt)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      pre_cnt_q  <= '0;
      text_on_q  <= 1'b0;
      text_ofs_q      <= 5'(BlockBytes);
      text_taken_q  <= 1'b0;
      text_last_q    <= 1'b0;
      icv_beats_q     <= '0;
      ends_q     <= '0;
    end else begin
      in_frame_q <= in_frame_d;
      pre_cnt_q  <= pre_cnt_d;
      text_on_q  <= text_on_d;
      text_ofs_q      <= text_ofs_d;
      text_taken_q  <= text_taken_d;
      text_last_q    <= text_last_d;
      icv_beats_q     <= icv_beats_d;
      ends_q     <= ends_d;
    end
  end

  // Frame control, loaded when a frame starts
  logic                 cur_load;
  logic                 cur_crypto_d;
  logic                 cur_dir_d;
  logic                 cur_has_text_d;
  jice_es_flags_t       cur_start_err_d;
  logic [CtxWidth-1:0]  cur_ctx_d;
  logic [BeatShift-1:0] text_lane_d;

  assign cur_load = go && at_start;

  always_comb begin : p_cur
    cur_crypto_d    = cur_crypto_q;
    cur_dir_d       = cur_dir_q;
    cur_has_text_d  = cur_has_text_q;
    cur_start_err_d = cur_start_err_q;
    cur_ctx_d       = cur_ctx_q;
    text_lane_d     = text_lane_q;
    if (cur_load) begin
      cur_crypto_d    = head_frm.crypto;
      cur_dir_d       = head_frm.dir;
      cur_has_text_d  = head_frm.has_text;
      cur_start_err_d = head_frm.start_err;
      cur_ctx_d       = head_frm.ctx;
      text_lane_d     = head_frm.text_start[BeatShift-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_crypto_q    <= 1'b0;
      cur_dir_q       <= 1'b0;
      cur_has_text_q  <= 1'b0;
      cur_start_err_q <= '0;
      cur_ctx_q       <= '0;
      text_lane_q     <= '0;
    end else begin
      cur_crypto_q    <= cur_crypto_d;
      cur_dir_q       <= cur_dir_d;
      cur_has_text_q  <= cur_has_text_d;
      cur_start_err_q <= cur_start_err_d;
      cur_ctx_q       <= cur_ctx_d;
      text_lane_q     <= text_lane_d;
    end
  end

  // The last text block and the ICV bytes still to send, each clocked only when it loads
  logic last_blk_en;
  logic last_blk_clk;
  logic icv_rem_en;
  logic icv_rem_clk;

  assign last_blk_en    = go && take_blk;
  assign icv_rem_en = icv_go || (go && append);

  jice_clk_gate u_last_blk_cg (
    .clk_i    (clk_i),
    .en_i     (last_blk_en),
    .test_en_i(test_en_i),
    .clk_o    (last_blk_clk)
  );

  always_ff @(posedge last_blk_clk) begin
    last_blk_q <= head_text.data;
  end

  jice_clk_gate u_icv_rem_cg (
    .clk_i    (clk_i),
    .en_i     (icv_rem_en),
    .test_en_i(test_en_i),
    .clk_o    (icv_rem_clk)
  );

  always_ff @(posedge icv_rem_clk) begin
    icv_rem_q <= icv_rem_d;
  end

  // Byte count of the last ICV beat, loaded with the ICV
  logic [BeatCntWidth-1:0] last_cnt_d;

  always_comb begin : p_last_cnt
    last_cnt_d = last_cnt_q;
    if (go && append) begin
      last_cnt_d = head_beat.cnt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_cnt_q <= '0;
    end else begin
      last_cnt_q <= last_cnt_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Output FIFO (the stream comes from its registers) and frame completion
  // -----------------------------------------------------------------------------------------------
  logic       out_push;
  axis_beat_t out_head;

  assign out_push = go || icv_go;

  jice_fifo #(
    .T    (axis_beat_t),
    .Depth(2)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (out_push),
    .in_ready_o (out_room),
    .in_data_i  (out_beat),
    .out_valid_o(m_axis_tvalid_o),
    .out_ready_i(m_axis_tready_i),
    .out_data_o (out_head),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign m_axis_tdata_o = out_head.data;
  assign m_axis_tkeep_o = out_head.keep;
  assign m_axis_tlast_o = out_head.last;
  assign m_axis_tuser_o = out_head.user;

  // A frame leaves with its last data beat, or with its last ICV beat
  logic     done_d;
  logic     done_q;
  logic     done_dir_d;
  logic     done_dir_q;
  jice_es_flags_t done_flags_d;
  jice_es_flags_t done_flags_q;

  assign frame_done_o = (go && head_beat.last && !append) ||
                        (icv_go && (icv_beats_q == IcvCntWidth'(1)));

  always_comb begin : p_done
    done_d       = frame_done_o;
    done_dir_d   = icv_go ? InlDirProtect : cur_dir;
    done_flags_d = icv_go ? '0 : flags;
  end

  // Counters, one cycle after the frame left (off the merge path)
  logic [31:0] cnt_protected_q;
  logic [31:0] cnt_validated_q;
  logic [31:0] cnt_icv_fail_q;
  logic [31:0] cnt_replay_fail_q;
  logic [31:0] cnt_err_q;
  logic [31:0] cnt_protected_d;
  logic [31:0] cnt_validated_d;
  logic [31:0] cnt_icv_fail_d;
  logic [31:0] cnt_replay_fail_d;
  logic [31:0] cnt_err_d;
  logic        done_clean;
  logic        other_err;

  assign done_clean = done_q && (done_flags_q == '0);
  // INL_ERR: a flag other than ICV_FAIL and REPLAY_FAIL (one count per frame)
  assign other_err  = done_flags_q.malformed || done_flags_q.no_key || done_flags_q.pn_exhaust ||
                      done_flags_q.policy_fail || done_flags_q.ctx_err || done_flags_q.rx_err;

  always_comb begin : p_counters
    cnt_protected_d   = cnt_protected_q + 32'(done_clean && (done_dir_q == InlDirProtect));
    cnt_validated_d   = cnt_validated_q + 32'(done_clean && (done_dir_q == InlDirValidate));
    cnt_icv_fail_d    = cnt_icv_fail_q + 32'(done_q && done_flags_q.icv_fail);
    cnt_replay_fail_d = cnt_replay_fail_q + 32'(done_q && done_flags_q.replay_fail);
    cnt_err_d         = cnt_err_q + 32'(done_q && other_err);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q            <= 1'b0;
      done_dir_q        <= 1'b0;
      done_flags_q      <= '0;
      cnt_protected_q   <= '0;
      cnt_validated_q   <= '0;
      cnt_icv_fail_q    <= '0;
      cnt_replay_fail_q <= '0;
      cnt_err_q   <= '0;
    end else begin
      done_q            <= done_d;
      done_dir_q        <= done_dir_d;
      done_flags_q      <= done_flags_d;
      cnt_protected_q   <= cnt_protected_d;
      cnt_validated_q   <= cnt_validated_d;
      cnt_icv_fail_q    <= cnt_icv_fail_d;
      cnt_replay_fail_q <= cnt_replay_fail_d;
      cnt_err_q   <= cnt_err_d;
    end
  end

  assign cnt_protected_o   = cnt_protected_q;
  assign cnt_validated_o   = cnt_validated_q;
  assign cnt_icv_fail_o    = cnt_icv_fail_q;
  assign cnt_replay_fail_o = cnt_replay_fail_q;
  assign cnt_err_o   = cnt_err_q;

  assign idle_o = !in_frame_q && (icv_beats_q == '0) && (beat_count == '0) && (text_count == '0) &&
                  (frm_count == '0) && !m_axis_tvalid_o && (ends_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(AxisStable_A, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tkeep_o) && $stable(m_axis_tlast_o)
                             && $stable(m_axis_tuser_o))
  `JICE_ASSERT(AxisKeep_A, m_axis_tvalid_o && !m_axis_tlast_o |-> &m_axis_tkeep_o)
  `JICE_ASSERT(OblkStable_A, oblk_valid_i && !oblk_ready_o |=> oblk_valid_i && $stable(oblk_i))
  // Credits: the buffers always have room for what the ingress and the core send
  `JICE_ASSERT(BeatRoom_A, ebuf_push_i |-> beat_buf_in_ready)
  `JICE_ASSERT(TextRoom_A, oblk_valid_i |-> oblk_ready_o)
  `JICE_ASSERT(FrameRoom_A, efrm_push_i |-> frm_buf_in_ready)
  `JICE_ASSERT(EndsRange_A, ends_q <= EndsWidth'(BufDepth + 3))
  `JICE_ASSERT(ResPop_A, res_pop_o |-> res_valid_i)
  // A beat leaves only with its frame's info; a frame's beats start with a frame record
  `JICE_ASSERT(StartInfo_A, go && at_start |-> head_frm_valid)
  `JICE_ASSERT(ResultComplete_A,
               res_valid_i && at_start && head_frm_valid && head_frm.crypto |-> complete)
  // Text blocks match the frame: no block after the last one; the last one is taken by the
  // frame's last beat
  `JICE_ASSERT(TextAfterLast_A, go && take_blk |-> !text_last_q)
  logic text_last_seen;  // the frame's last text block is taken with or before this beat
  assign text_last_seen = take_blk ? head_text.last : text_last_q;
  `JICE_ASSERT(TextLastTaken_A,
               go && head_beat.last && (text_taken_q || take_blk) |-> text_last_seen)
  `JICE_ASSERT(TextOnlyCrypto_A, go && take_blk |-> cur_crypto && cur_has_text)
  `JICE_ASSERT(OffsetRange_A, (text_ofs_q >= 5'd1) && (text_ofs_q <= 5'd16))
  // The hold never waits for room: a held frame of fixed-latency AES has fewer beats than the
  // buffer, so an empty credit count never meets an incomplete held head frame
  if (TimedHold) begin : g_held_fits
    `JICE_ASSERT(
      HeldFits_A,
      head_frm_valid && at_start && head_frm.crypto && !released && !complete |-> !credits_empty_i)
  end
  `JICE_ASSERT(IcvBeatsProtect_A, (icv_beats_q != '0) |-> !in_frame_q)

endmodule : jice_inl_egress
