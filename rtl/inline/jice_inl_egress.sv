// Egress of the inline port: frame beats wait in the egress buffer (jice_ram_2p behind
// jice_ram_fifo), the core's text blocks in the text buffer; the merge writes the text into
// the frame bytes, appends the ICV (protect), puts the status on the last beat and holds each
// frame's first beat until its tail is sure to be ready in time.
//
// Text block k covers frame bytes [T + 16k, T + 16k + 16), T the text start. A beat takes a new
// block when its bytes reach past the last one taken; its text bytes are bytes o16_q.. of
// {new block, last block}, o16_q a register that moves by DataBytes per beat and back by 16 per
// block. The ICV goes into the free bytes of the last beat (a shift by the last beat's count)
// and IcvBeats more beats, the last one with the count of the frame's last beat.
// Release of a frame with crypto work: the hold delay after its J0 (fixed-latency AES), or when
// the whole frame and its result are in, or when its beats fill the buffer (the ingress is then
// stopped, so continuity is not owed). Frames with a start error leave as they arrive.
// Every text block in the text buffer belongs to a beat still in the egress buffer, so the text
// buffer, as deep as the egress buffer, always takes the core's next block.
// Latency: a beat on the port one cycle after the merge; the result of the core is used in the
// cycle it arrives (ICV on the port one cycle after the core's result).
// Frame counters of the registers INL_*, INL_ERR included: one cycle after a frame has left.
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
  // J0 items taken by the core (hold)
  input  logic                 j0_done_i,
  input  logic                 j0_dir_i,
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
  // no frame inside
  output logic                 idle_o
);

  localparam int unsigned IcvBeats = InlIcvBytes / DataBytes;
  localparam int unsigned BeatShift = $clog2(DataBytes);
  localparam int unsigned PreWidth = InlTextStartWidth - BeatShift;
  localparam int unsigned EndsWidth = $clog2(BufDepth + 4);
  localparam int unsigned XtraWidth = $clog2(IcvBeats + 1);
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
  logic           bb_in_ready;
  logic           bb_valid;
  logic           bb_pop;
  jice_inl_beat_t bb;
  logic           tb_valid;
  logic           tb_pop;
  text_t          tb_in;
  text_t          tb;
  logic           ef_in_ready;
  logic           ef_valid;
  logic           ef_pop;
  jice_inl_efrm_t ef;
  logic [$clog2(BufDepth+4)-1:0]  bb_count;
  logic [$clog2(BufDepth+4)-1:0]  tb_count;
  logic [$clog2(MaxFrames+1)-1:0] ef_count;

  jice_ram_fifo #(
    .T    (jice_inl_beat_t),
    .Depth(BufDepth)
  ) u_beat_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (ebuf_push_i),
    .in_ready_o (bb_in_ready),
    .in_data_i  (ebuf_beat_i),
    .out_valid_o(bb_valid),
    .out_ready_i(bb_pop),
    .out_data_o (bb),
    .count_o    (bb_count)
  );

  assign tb_in.data = oblk_i.data;
  assign tb_in.last = oblk_i.last;

  jice_ram_fifo #(
    .T    (text_t),
    .Depth(BufDepth)
  ) u_text_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (oblk_valid_i),
    .in_ready_o (oblk_ready_o),
    .in_data_i  (tb_in),
    .out_valid_o(tb_valid),
    .out_ready_i(tb_pop),
    .out_data_o (tb),
    .count_o    (tb_count)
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
    .in_ready_o (ef_in_ready),
    .in_data_i  (efrm_i),
    .out_valid_o(ef_valid),
    .out_ready_i(ef_pop),
    .out_data_o (ef),
    .count_o    (ef_count)
  );

  // Last beats in the egress buffer: the oldest frame is complete when one is
  logic [EndsWidth-1:0] ends_q;
  logic [EndsWidth-1:0] ends_d;

  always_comb begin : p_ends
    ends_d = ends_q + EndsWidth'(ebuf_push_i && ebuf_beat_i.last) - EndsWidth'(bb_pop && bb.last);
  end

  // -----------------------------------------------------------------------------------------------
  // Hold
  // -----------------------------------------------------------------------------------------------
  logic [1:0] hold_released;
  logic       hold_start;

  if (TimedHold) begin : g_hold
    jice_inl_hold #(
      .ProtectDelay (ProtectDelay),
      .ValidateDelay(ValidateDelay),
      .MaxFrames    (MaxFrames)
    ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .j0_done_i  (j0_done_i),
      .j0_dir_i   (j0_dir_i),
      .start_i    (hold_start),
      .start_dir_i(ef.dir),
      .released_o (hold_released)
    );
  end else begin : g_no_hold
    // Iterative AES: the latency and the rate depend on the traffic; hold the whole frame
    logic unused_hold;
    assign unused_hold   = j0_done_i ^ j0_dir_i ^ hold_start;
    assign hold_released = 2'b00;
  end

  // -----------------------------------------------------------------------------------------------
  // Merge state
  // -----------------------------------------------------------------------------------------------
  logic                    in_frame_q;  // data beats of the current frame remain
  logic                    in_frame_d;
  logic                    c_crypto_q;
  logic                    c_dir_q;
  logic                    c_has_text_q;
  jice_es_t                c_start_err_q;
  logic [PreWidth-1:0]     pre_cnt_q;  // beats before the first text beat
  logic [PreWidth-1:0]     pre_cnt_d;
  logic                    text_on_q;  // the first text beat has left
  logic                    text_on_d;
  logic [BeatShift-1:0]    s_q;  // position of the text start in the first text beat
  logic [4:0]              o16_q;  // window byte of the beat's byte 0: 1..16
  logic [4:0]              o16_d;
  logic [127:0]            cblk_q;  // last text block taken
  logic                    tloaded_q;  // a text block of the frame was taken
  logic                    tloaded_d;
  logic                    tlast_q;  // the frame's last text block was taken
  logic                    tlast_d;
  logic [XtraWidth-1:0]    xtra_q;  // ICV beats still to send
  logic [XtraWidth-1:0]    xtra_d;
  logic [127:0]            icv_rem_q;
  logic [127:0]            icv_rem_d;
  logic [BeatCntWidth-1:0] last_cnt_q;

  // -----------------------------------------------------------------------------------------------
  // Merge: one output beat per cycle
  // -----------------------------------------------------------------------------------------------
  logic       out_room;
  logic       x_go;
  logic       start;
  logic       f_crypto;
  logic       f_dir;
  logic       f_has_text;
  jice_es_t   f_start_err;
  logic       complete;
  logic       released;
  logic       frame_ok;
  logic       text_beat;
  logic       first_text;
  logic [4:0] blk_pos;  // position of the next block's first byte in this beat
  logic       load;
  logic       need_res;
  logic       go;
  logic       append;
  axis_beat_t out_beat;
  jice_es_t   flags;

  assign start       = !in_frame_q;
  assign f_crypto    = start ? ef.crypto : c_crypto_q;
  assign f_dir       = start ? ef.dir : c_dir_q;
  assign f_has_text  = start ? ef.has_text : c_has_text_q;
  assign f_start_err = start ? ef.start_err : c_start_err_q;
  assign complete    = (ends_q != '0);
  // The head frame's result exists only once its last beat is in the buffer (the LEN item
  // follows the last beat), so a result means the whole frame is ready
  assign released    = !ef.crypto || hold_released[ef.dir] || res_valid_i ||
                       (!complete && credits_empty_i);
  assign frame_ok    = !start || (ef_valid && released);

  // The text start is never in beat 0 (AAD_LEN >= 20 > DataBytes)
  assign text_beat  = !start && f_crypto && f_has_text && (pre_cnt_q == '0);
  assign first_text = text_beat && !text_on_q;
  assign blk_pos    = 5'(BlockBytes) - o16_q;
  assign load       = text_beat && ((6'(o16_q) + 6'(DataBytes)) > 6'(BlockBytes)) &&
                      (!bb.last || (5'(bb.cnt) > blk_pos));
  assign need_res   = bb.last && f_crypto;
  assign x_go       = (xtra_q != '0) && out_room;
  assign go         = (xtra_q == '0) && bb_valid && frame_ok && (!load || tb_valid) &&
                      (!need_res || res_valid_i) && out_room;
  assign append     = bb.last && f_crypto && (f_dir == InlDirProtect) && !bb.malformed;

  assign bb_pop      = go;
  assign ef_pop      = go && start;
  assign tb_pop      = go && load;
  assign res_pop_o   = go && need_res;
  assign hold_start  = go && start && ef.crypto;
  assign beat_done_o = go;

  // Status of the frame on its last beat
  always_comb begin : p_flags
    flags           = f_start_err;
    flags.malformed = f_start_err.malformed || bb.malformed;
    if (f_crypto && (f_dir == InlDirValidate)) begin
      flags.icv_fail    = res_i.icv_fail;
      flags.replay_fail = res_i.replay_fail;
    end
  end

  // Output beat: frame bytes, text bytes from the window, ICV bytes past the last byte
  logic [255:0]         text_win;
  logic [255:0]         text_shift;
  logic [255:0]         icv_shift;
  logic [DataWidth-1:0] beat_data;

  always_comb begin : p_merge
    text_win   = {(load ? tb.data : 128'h0), cblk_q};
    text_shift = text_win >> (8 * o16_q);
    icv_shift  = {128'h0, res_i.icv} << (8 * bb.cnt);
    for (int unsigned p = 0; p < DataBytes; p++) begin
      if (BeatCntWidth'(p) >= bb.cnt) begin
        beat_data[8*p+:8] = append ? icv_shift[8*p+:8] : 8'h00;
      end else if (text_beat && (!first_text || (BeatShift'(p) >= s_q))) begin
        beat_data[8*p+:8] = text_shift[8*p+:8];
      end else begin
        beat_data[8*p+:8] = bb.data[8*p+:8];
      end
    end
  end

  always_comb begin : p_out_beat
    out_beat = '0;
    if (xtra_q != '0) begin
      out_beat.data = icv_rem_q[DataWidth-1:0];
      out_beat.keep = (xtra_q == XtraWidth'(1)) ? keep_of(last_cnt_q) : '1;
      out_beat.last = (xtra_q == XtraWidth'(1));
    end else begin
      out_beat.data = beat_data;
      out_beat.keep = (bb.last && !append) ? keep_of(bb.cnt) : '1;
      out_beat.last = bb.last && !append;
      out_beat.user = (bb.last && !append) ? flags : '0;
    end
  end

  // Next-state of the merge
  always_comb begin : p_state
    in_frame_d = in_frame_q;
    pre_cnt_d  = pre_cnt_q;
    text_on_d  = text_on_q;
    o16_d      = o16_q;
    tloaded_d  = tloaded_q;
    tlast_d    = tlast_q;
    xtra_d     = xtra_q;
    icv_rem_d  = icv_rem_q;
    if (x_go) begin
      xtra_d    = xtra_q - 1'b1;
      icv_rem_d = icv_rem_q >> RemShift;
    end else if (go) begin
      if (start) begin
        // beat 0 is never a text beat: the first text beat is beat T / DataBytes
        pre_cnt_d = PreWidth'(ef.text_start >> BeatShift) - 1'b1;
        text_on_d = 1'b0;
        o16_d     = 5'(BlockBytes) - 5'(ef.text_start[BeatShift-1:0]);
        tloaded_d = 1'b0;
        tlast_d   = 1'b0;
      end else if (pre_cnt_q != '0) begin
        pre_cnt_d = pre_cnt_q - 1'b1;
      end
      if (text_beat) begin
        text_on_d = 1'b1;
      end
      // the offset moves for the next beat of the frame (its value after the last is unused)
      if (text_beat && !bb.last) begin
        o16_d = o16_q + 5'(DataBytes) - (load ? 5'(BlockBytes) : 5'd0);
      end
      if (load) begin
        tloaded_d = 1'b1;
        tlast_d   = tb.last;
      end
      in_frame_d = !bb.last;
      if (append) begin
        xtra_d = XtraWidth'(IcvBeats);
        // the bytes of the ICV that did not fit into the last beat
        icv_rem_d = res_i.icv >> (8 * (DataBytes - 32'(bb.cnt)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      pre_cnt_q  <= '0;
      text_on_q  <= 1'b0;
      o16_q      <= 5'(BlockBytes);
      tloaded_q  <= 1'b0;
      tlast_q    <= 1'b0;
      xtra_q     <= '0;
      ends_q     <= '0;
    end else begin
      in_frame_q <= in_frame_d;
      pre_cnt_q  <= pre_cnt_d;
      text_on_q  <= text_on_d;
      o16_q      <= o16_d;
      tloaded_q  <= tloaded_d;
      tlast_q    <= tlast_d;
      xtra_q     <= xtra_d;
      ends_q     <= ends_d;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (go && start) begin
      c_crypto_q    <= ef.crypto;
      c_dir_q       <= ef.dir;
      c_has_text_q  <= ef.has_text;
      c_start_err_q <= ef.start_err;
      s_q           <= ef.text_start[BeatShift-1:0];
    end
  end

  // The last text block and the ICV bytes still to send, each clocked only when it loads
  logic cblk_en;
  logic cblk_clk;
  logic icv_rem_en;
  logic icv_rem_clk;

  assign cblk_en    = go && load;
  assign icv_rem_en = x_go || (go && append);

  jice_clk_gate u_cblk_cg (
    .clk_i    (clk_i),
    .en_i     (cblk_en),
    .test_en_i(test_en_i),
    .clk_o    (cblk_clk)
  );

  always_ff @(posedge cblk_clk) begin
    cblk_q <= tb.data;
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

  always_ff @(posedge clk_i) begin
    if (go && append) begin
      last_cnt_q <= bb.cnt;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Output FIFO (the stream comes from its registers) and frame completion
  // -----------------------------------------------------------------------------------------------
  logic       out_push;
  axis_beat_t out_head;

  assign out_push = go || x_go;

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
  jice_es_t done_flags_d;
  jice_es_t done_flags_q;

  assign frame_done_o = (go && bb.last && !append) || (x_go && (xtra_q == XtraWidth'(1)));

  always_comb begin : p_done
    done_d       = frame_done_o;
    done_dir_d   = x_go ? InlDirProtect : f_dir;
    done_flags_d = x_go ? '0 : flags;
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
                      done_flags_q.policy_fail || done_flags_q.ctx_err;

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

  assign idle_o = !in_frame_q && (xtra_q == '0) && (bb_count == '0) && (tb_count == '0) &&
                  (ef_count == '0) && !m_axis_tvalid_o && (ends_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(AxisStable_A, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tkeep_o) && $stable(m_axis_tlast_o)
                             && $stable(m_axis_tuser_o))
  `JICE_ASSERT(AxisKeep_A, m_axis_tvalid_o && !m_axis_tlast_o |-> &m_axis_tkeep_o)
  `JICE_ASSERT(OblkStable_A, oblk_valid_i && !oblk_ready_o |=> oblk_valid_i && $stable(oblk_i))
  // Credits: the buffers always have room for what the ingress and the core send
  `JICE_ASSERT(BeatRoom_A, ebuf_push_i |-> bb_in_ready)
  `JICE_ASSERT(TextRoom_A, oblk_valid_i |-> oblk_ready_o)
  `JICE_ASSERT(FrameRoom_A, efrm_push_i |-> ef_in_ready)
  `JICE_ASSERT(EndsRange_A, ends_q <= EndsWidth'(BufDepth + 3))
  `JICE_ASSERT(ResPop_A, res_pop_o |-> res_valid_i)
  // A beat leaves only with its frame's info; a frame's beats start with a frame record
  `JICE_ASSERT(StartInfo_A, go && start |-> ef_valid)
  `JICE_ASSERT(ResultComplete_A, res_valid_i && start && ef_valid && ef.crypto |-> complete)
  // Text blocks match the frame: no block after the last one; the last one is taken by the
  // frame's last beat
  `JICE_ASSERT(TextAfterLast_A, go && load |-> !tlast_q)
  `JICE_ASSERT(TextLastTaken_A, go && bb.last && (tloaded_q || load) |-> (load ? tb.last : tlast_q))
  `JICE_ASSERT(TextOnlyCrypto_A, go && load |-> f_crypto && f_has_text)
  `JICE_ASSERT(OffsetRange_A, (o16_q >= 5'd1) && (o16_q <= 5'd16))
  `JICE_ASSERT(XtraProtect_A, (xtra_q != '0) |-> !in_frame_q)

endmodule : jice_inl_egress
