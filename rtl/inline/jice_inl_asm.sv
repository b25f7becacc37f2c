// Block assembler of the inline port: the data beats of a frame with crypto work become the
// crypto core's slots AAD, TEXT and LEN, one slot per cycle; J0 rides the frame's first hash
// slot and a validated frame's received ICV its LEN slot, so a frame costs its GHASH blocks.
// The beats of one frame enter a window of 16 + DataBytes bytes (newest beat on top); a block is
// the 16 bytes from ptr_q (the frame's next byte), cut to the bytes left in the AAD region
// (AAD_LEN + CONF_OFFSET) or in the frame, zero padded and byte reversed into block order. AAD
// blocks start at frame byte 0, text blocks at the text start; GHASH selects the tail powers
// itself (pow = 0). The context response is taken with the first beat (key, IV || 1 and H powers
// into registers); TEXT counters are inc32 from J0; LEN carries the bit lengths. Only J0 slots
// and TEXT carry the AES operand. The next frame's first beat enters while the LEN waits.
// Latency: a block leaves one cycle after the beat that completes it entered the window; the
// frame's first block (with J0) two cycles after its first beat was offered to a free window.
// Key material: key_q, ctr_q, hpow_q and the item register entries are zeroed on key_purge_i
// where no frame holds them. Handshakes: valid/ready on the beats, items and H powers; a hash's
// first slot is offered only after the frame's H powers were taken. For the intake's first-beat
// admission (registers): win_blocks_o, an upper bound (saturating at 3) of the data blocks the
// window's bytes still give; win_avail_o, those bytes, with win_open_o when the frame has no AAD
// cut ahead and its last beat is still to come (the intake then counts its blocks exactly);
// win_stall_o, the item register is full (a slot waited at the core: no block this cycle).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_inl_types.svh"
module jice_inl_asm
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type jice_inl_beat_t = `JICE_INL_BEAT_T(Cfg),
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg),
  localparam int unsigned WinCntWidth = $clog2(BlockBytes + DataBytes + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                test_en_i,  // opens the clock gates for scan
  // end of a zeroize or install: clear the key and H registers that hold no frame's work
  input  logic                key_purge_i,
  // data beats of frames with crypto work
  input  logic                beat_valid_i,
  output logic                beat_ready_o,
  input  jice_inl_beat_t      beat_i,
  input  logic                beat_first_i,  // first data beat of a frame: hdr_i is valid
  input  jice_inl_hdr_t       hdr_i,
  input  logic [127:0]        icv_i,  // validate, last data beat: received ICV, bus order
  // context response of the frame at the store's output: read at J0, taken with it
  input  logic                rsp_valid_i,
  input  logic [95:0]         rsp_iv_i,  // IV of the frame (jice_inl_start_rsp_t)
  input  jice_ctx_t           ctx_i,
  output logic                rsp_take_o,
  // items to the crypto core
  output logic                item_valid_o,
  input  logic                item_ready_i,
  output jice_item_t          item_o,
  output logic                item_j0_o,  // the slot also carries the frame's J0 (aes_op_o)
  output logic [127:0]        icv_o,  // validated frame's LEN: the received ICV, block order
  output jice_aes_op_t        aes_op_o,
  // H powers of each frame, offered with its J0 item
  output logic                hpow_valid_o,
  input  logic                hpow_ready_i,
  output jice_hpow_t          hpow_o,
  // a J0 slot was taken by the core (egress hold)
  output logic                j0_done_o,
  output logic                j0_dir_o,
  // data blocks the window's bytes still give, at most 3 (intake: first-beat admission)
  output logic [1:0]          win_blocks_o,
  output logic [WinCntWidth-1:0] win_avail_o,  // bytes of the frame in the window
  output logic                win_open_o,  // ... which has no AAD cut ahead and more beats due
  output logic                win_stall_o,  // the item register is full: no block this cycle
  // no frame, item or H powers inside
  output logic                idle_o
);

  localparam int unsigned WinBytes = BlockBytes + DataBytes;
  localparam int unsigned WinBits = 8 * WinBytes;
  localparam int unsigned PtrWidth = $clog2(WinBytes + 1);
  localparam logic [4:0] TagLen = 5'(InlIcvBytes);

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  typedef struct packed {
    jice_item_t   item;
    logic         j0;
    logic [127:0] icv;
    jice_aes_op_t aes_op;
  } asm_out_t;

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  // Window of the current frame
  logic [WinBits-1:0]      win_q;
  logic [WinBits-1:0]      win_d;
  logic                    win_valid_q;  // a beat of the frame is in the window
  logic                    win_valid_d;
  logic [BeatCntWidth-1:0] top_cnt_q;  // valid bytes of the newest beat
  logic                    top_last_q;  // the newest beat is the frame's last
  logic [PtrWidth-1:0]     ptr_q;
  logic [PtrWidth-1:0]     ptr_d;
  logic [127:0]            icv_q;
  // Current frame
  logic                    frm_busy_q;  // the window belongs to a frame whose data is not done
  logic                    frm_busy_d;
  logic                    frm_dir_q;
  logic                    frm_has_text_q;
  logic [7:0]              aad_left_q;  // bytes left in the AAD region (MODE with text)
  logic [7:0]              aad_left_d;
  logic                    text_phase_q;
  logic                    text_phase_d;
  logic                    first_hash_q;  // no hash item of the frame has left
  logic                    first_hash_d;
  logic [InlLenWidth-1:0]  aad_cnt_q;
  logic [InlLenWidth-1:0]  aad_cnt_d;
  logic [InlLenWidth-1:0]  text_cnt_q;
  logic [InlLenWidth-1:0]  text_cnt_d;
  // Tail of the previous frame: LEN (with the received ICV when validating)
  logic                    tail_len_q;
  logic                    tail_len_d;
  logic                    tail_first_q;  // LEN is the frame's only hash slot: it carries J0
  logic                    tail_dir_q;
  logic [127:0]            tail_len_blk_q;
  logic [127:0]            tail_icv_q;
  logic                    tail_load;
  logic                    tail_first_in;
  logic [127:0]            tail_len_blk_in;
  // AES operand of the frame
  logic [255:0]            key_q;
  jice_key_size_e          key_size_q;
  logic [127:0]            ctr_q;
  logic [127:0]            ctr_d;
  logic                    ctr_clear;  // key purge: the counter (SCI) clears with the key
  // H powers
  jice_hpow_t              hpow_q;
  logic                    hpow_valid_q;
  logic                    hpow_valid_d;
  // A frame's first slot is in the item register, not yet taken by the core
  logic                    first_open_q;
  logic                    first_open_d;
  // Admission of the next frame's first beat at the intake
  logic [1:0]              win_blocks_q;
  logic [1:0]              win_blocks_d;
  logic [PtrWidth-1:0]     win_avail_q;
  logic                    win_open_q;
  logic                    win_open_d;

  // -----------------------------------------------------------------------------------------------
  // Data blocks from the window
  // -----------------------------------------------------------------------------------------------
  logic [PtrWidth-1:0] avail;  // bytes of the frame from ptr_q to the top of the window
  logic [PtrWidth-1:0] lim;  // bytes a full block may take: 16, or what is left of the AAD
  logic [PtrWidth-1:0] emit_len;
  logic                data_full;
  logic                data_ready;
  logic                data_empty_end;
  logic                frame_done;
  logic [WinBits-1:0]  win_shift;
  logic [127:0]        blk_bus;
  logic [127:0]        blk;

  assign avail = win_valid_q ?
                 (PtrWidth'(WinBytes - DataBytes) + PtrWidth'(top_cnt_q) - ptr_q) : '0;

  always_comb begin : p_lim
    lim = PtrWidth'(BlockBytes);
    if (frm_has_text_q && !text_phase_q && (aad_left_q < 8'(BlockBytes))) begin
      lim = PtrWidth'(aad_left_q);
    end
  end

  assign data_full      = (avail >= lim);
  assign data_ready     = frm_busy_q && win_valid_q &&
                          (data_full || (top_last_q && (avail != '0)));
  // A frame without data bytes (a validated frame of exactly 16 bytes) has only LEN
  assign data_empty_end = frm_busy_q && win_valid_q && top_last_q && (avail == '0);
  assign emit_len       = data_full ? lim : avail;
  assign frame_done     = top_last_q && (avail == emit_len);

  // The block: 16 bytes from ptr_q, the bytes past emit_len cleared, in block order
  always_comb begin : p_blk
    win_shift = win_q >> (8 * ptr_q);
    for (int unsigned b = 0; b < BlockBytes; b++) begin
      blk_bus[8*b+:8] = (PtrWidth'(b) < emit_len) ? win_shift[8*b+:8] : 8'h00;
    end
    blk = jice_bswap128(blk_bus);
  end

  // -----------------------------------------------------------------------------------------------
  // Slot selection: the previous frame's LEN, then data blocks; one slot per cycle. The first
  // hash slot of a frame carries its J0 (the operand from key_q and ctr_q = IV || 1).
  // -----------------------------------------------------------------------------------------------
  logic     spill_in_ready;
  logic     tail_busy;
  logic     first_take;
  logic     sel_len;
  logic     sel_data;
  logic     emit;
  logic     emit_data;
  logic     beat_take;
  asm_out_t out_d;

  assign tail_busy   = tail_len_q;
  assign first_take  = beat_valid_i && beat_ready_o && !frm_busy_q;
  assign sel_len     = tail_len_q;
  assign sel_data    = !tail_busy && data_ready;
  assign emit        = spill_in_ready && (sel_len || sel_data);
  assign emit_data   = spill_in_ready && sel_data;
  // The context response is used with the frame's first beat (key, IV, H powers into registers)
  assign rsp_take_o  = first_take;

  always_comb begin : p_out
    out_d                 = '0;
    out_d.item.nbytes     = BlkCntWidth'(BlockBytes);
    out_d.item.dir        = frm_dir_q;
    out_d.item.tag_len    = TagLen;
    out_d.item.status     = ST_OK;
    out_d.item.detail     = MAL_NONE;
    // The AES operand (key, key size, counter with the SCI) goes only with J0 and TEXT, the
    // items the core enciphers; AAD, LEN and TAG carry a zero operand (the core's AES does not
    // load an inactive slot, so the zero key never reaches a key schedule)
    out_d.aes_op          = '0;
    if (sel_len) begin
      out_d.item.kind       = ITEM_LEN;
      out_d.item.data       = tail_len_blk_q;
      out_d.item.hash_first = tail_first_q;
      out_d.item.hash_last  = 1'b1;
      out_d.item.job_last   = 1'b1;
      out_d.item.dir        = tail_dir_q;
      out_d.j0              = tail_first_q;
      if (tail_dir_q == InlDirValidate) begin
        out_d.icv = jice_bswap128(tail_icv_q);
      end
      if (tail_first_q) begin
        out_d.aes_op.ctr      = ctr_q;
        out_d.aes_op.key      = key_q;
        out_d.aes_op.key_size = key_size_q;
      end
    end else begin
      out_d.item.kind       = text_phase_q ? ITEM_TEXT : ITEM_AAD;
      out_d.item.data       = blk;
      out_d.item.nbytes     = BlkCntWidth'(emit_len);
      out_d.item.hash_first = first_hash_q;
      out_d.item.text_last  = text_phase_q && frame_done;
      out_d.j0              = first_hash_q;
      // The first hash slot is an AAD block (every frame starts with AAD bytes): J0's operand
      if (text_phase_q) begin
        out_d.aes_op.ctr      = ctr_d;
        out_d.aes_op.key      = key_q;
        out_d.aes_op.key_size = key_size_q;
      end else if (first_hash_q) begin
        out_d.aes_op.ctr      = ctr_q;
        out_d.aes_op.key      = key_q;
        out_d.aes_op.key_size = key_size_q;
      end
    end
  end

  // inc32 on each TEXT item: the low 32 bits wrap, bits 127:32 stay
  always_comb begin : p_ctr
    ctr_d = ctr_q;
    if (first_take) begin
      ctr_d = {rsp_iv_i, 32'h0000_0001};
    end else if (sel_data && text_phase_q) begin
      ctr_d = {ctr_q[127:32], ctr_q[31:0] + 32'd1};
    end else if (ctr_clear) begin
      // key purge: the SCI leaves with the key
      ctr_d = '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Window: beats enter on top once the bottom beat is consumed
  // -----------------------------------------------------------------------------------------------
  logic [PtrWidth-1:0] ptr_used;  // ptr_q after this cycle's block
  logic                shift_ok;

  assign ptr_used     = emit_data ? (ptr_q + emit_len) : ptr_q;
  assign shift_ok     = !win_valid_q || (ptr_used >= PtrWidth'(DataBytes));
  // A free window takes the next frame's first beat once the previous frame's H powers and its
  // first slot were taken (the first slot waits on hpow_valid_q, which must be its own frame's)
  // and no LEN that carries the previous frame's J0 waits (its operand is in key_q and ctr_q); a
  // busy one the frame's next beat
  assign beat_ready_o = frm_busy_q ? (!top_last_q && shift_ok) :
                                     (!hpow_valid_q && !first_open_q &&
                                      !(tail_len_q && tail_first_q));
  assign beat_take    = beat_valid_i && beat_ready_o;

  always_comb begin : p_window
    win_d       = win_q;
    win_valid_d = win_valid_q;
    ptr_d       = ptr_used;
    if (beat_take) begin
      win_d       = {beat_i.data, win_q[WinBits-1:8*DataBytes]};
      win_valid_d = 1'b1;
      ptr_d       = (frm_busy_q ? ptr_used : PtrWidth'(WinBytes)) - PtrWidth'(DataBytes);
    end else if ((emit_data && frame_done) || data_empty_end) begin
      win_valid_d = 1'b0;
      ptr_d       = PtrWidth'(WinBytes);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Frame progress and tail
  // -----------------------------------------------------------------------------------------------
  logic frame_end;  // the frame's data is done this cycle: its LEN (and TAG) are due

  assign frame_end = (emit_data && frame_done) || data_empty_end;

  always_comb begin : p_frame
    frm_busy_d   = frm_busy_q;
    aad_left_d   = aad_left_q;
    text_phase_d = text_phase_q;
    first_hash_d = first_hash_q;
    aad_cnt_d    = aad_cnt_q;
    text_cnt_d   = text_cnt_q;
    if (first_take) begin
      frm_busy_d   = 1'b1;
      aad_left_d   = hdr_i.text_start;
      text_phase_d = 1'b0;
      first_hash_d = 1'b1;
      aad_cnt_d    = '0;
      text_cnt_d   = '0;
    end else begin
      if (emit_data) begin
        first_hash_d = 1'b0;
        if (text_phase_q) begin
          text_cnt_d = text_cnt_q + InlLenWidth'(emit_len);
        end else begin
          aad_cnt_d = aad_cnt_q + InlLenWidth'(emit_len);
          if (frm_has_text_q) begin
            aad_left_d = aad_left_q - 8'(emit_len);
            if (aad_left_q == 8'(emit_len)) begin
              text_phase_d = 1'b1;
            end
          end
        end
      end
      if (frame_end) begin
        frm_busy_d = 1'b0;
      end
    end
  end

  assign tail_load       = frame_end;
  assign tail_first_in   = data_empty_end && first_hash_q;
  // [len(A)]_64 || [len(C)]_64 in bits, with this cycle's block counted
  assign tail_len_blk_in = {47'h0, aad_cnt_d, 3'b000, 47'h0, text_cnt_d, 3'b000};

  always_comb begin : p_tail
    tail_len_d = tail_len_q;
    if (tail_load) begin
      tail_len_d = 1'b1;
    end else if (emit && sel_len) begin
      tail_len_d = 1'b0;
    end
  end

  always_comb begin : p_first_open
    first_open_d = first_open_q;
    if (emit && out_d.item.hash_first) begin
      first_open_d = 1'b1;
    end else if (item_valid_o && item_ready_i && item_o.hash_first) begin
      first_open_d = 1'b0;
    end
  end

  // Blocks the window's bytes give after this cycle: up to 16 bytes one block, more two (the
  // window holds at most 16 + DataBytes bytes), one more while the AAD region of a frame with
  // text is open (the block cut at the text start); no frame none
  logic [BeatCntWidth-1:0] top_cnt_d;
  logic [PtrWidth-1:0]     avail_d;
  logic                    split_d;

  assign top_cnt_d = beat_take ? beat_i.cnt : top_cnt_q;
  assign avail_d   = win_valid_d ?
                     (PtrWidth'(WinBytes - DataBytes) + PtrWidth'(top_cnt_d) - ptr_d) : '0;
  assign split_d   = (first_take ? hdr_i.has_text : frm_has_text_q) && !text_phase_d;

  always_comb begin : p_win_blocks
    win_blocks_d = '0;
    if (frm_busy_d) begin
      if (avail_d > PtrWidth'(BlockBytes)) begin
        win_blocks_d = 2'd2;
      end else if (avail_d != '0) begin
        win_blocks_d = 2'd1;
      end
      if (split_d) begin
        win_blocks_d = win_blocks_d + 2'd1;
      end
    end
  end

  // The window's frame has no AAD cut ahead and its last beat is still to come: its remaining
  // blocks are the window's bytes and the intake's beats, divided into 16-byte blocks
  logic top_last_d;

  assign top_last_d = beat_take ? beat_i.last : (frame_end ? 1'b0 : top_last_q);
  assign win_open_d = frm_busy_d && win_valid_d && !top_last_d && !split_d;

  always_comb begin : p_hpow
    hpow_valid_d = hpow_valid_q;
    if (first_take) begin
      hpow_valid_d = 1'b1;
    end else if (hpow_ready_i) begin
      hpow_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q  <= 1'b0;
      ptr_q        <= PtrWidth'(WinBytes);
      top_cnt_q    <= '0;
      top_last_q   <= 1'b0;
      frm_busy_q   <= 1'b0;
      aad_left_q   <= '0;
      text_phase_q <= 1'b0;
      first_hash_q <= 1'b0;
      aad_cnt_q    <= '0;
      text_cnt_q   <= '0;
      tail_len_q   <= 1'b0;
      hpow_valid_q <= 1'b0;
      win_blocks_q <= '0;
      win_avail_q  <= '0;
      win_open_q   <= 1'b0;
      first_open_q <= 1'b0;
    end else begin
      win_valid_q  <= win_valid_d;
      ptr_q        <= ptr_d;
      frm_busy_q   <= frm_busy_d;
      aad_left_q   <= aad_left_d;
      text_phase_q <= text_phase_d;
      first_hash_q <= first_hash_d;
      aad_cnt_q    <= aad_cnt_d;
      text_cnt_q   <= text_cnt_d;
      tail_len_q   <= tail_len_d;
      hpow_valid_q <= hpow_valid_d;
      win_blocks_q <= win_blocks_d;
      win_avail_q  <= avail_d;
      win_open_q   <= win_open_d;
      first_open_q <= first_open_d;
      if (beat_take) begin
        top_cnt_q  <= beat_i.cnt;
        top_last_q <= beat_i.last;
      end else if (frame_end) begin
        top_last_q <= 1'b0;
      end
    end
  end

  // Datapath registers, each bank clocked only when it loads (or, for the key and the H powers,
  // when a purge clears it)
  logic win_clk;
  logic icv_en;
  logic icv_clk;
  logic tail_clk;
  logic ctr_en;
  logic ctr_clk;

  jice_clk_gate u_win_cg (
    .clk_i    (clk_i),
    .en_i     (beat_take),
    .test_en_i(test_en_i),
    .clk_o    (win_clk)
  );

  always_ff @(posedge win_clk) begin
    win_q <= win_d;
  end

  assign icv_en = beat_take && beat_i.last;

  jice_clk_gate u_icv_cg (
    .clk_i    (clk_i),
    .en_i     (icv_en),
    .test_en_i(test_en_i),
    .clk_o    (icv_clk)
  );

  always_ff @(posedge icv_clk) begin
    icv_q <= icv_i;
  end

  // Header of the frame in the window (2 bits), loaded with its first beat
  logic frm_clk;

  jice_clk_gate u_frm_cg (
    .clk_i    (clk_i),
    .en_i     (first_take),
    .test_en_i(test_en_i),
    .clk_o    (frm_clk)
  );

  always_ff @(posedge frm_clk) begin
    frm_dir_q      <= hdr_i.dir;
    frm_has_text_q <= hdr_i.has_text;
  end

  jice_clk_gate u_tail_cg (
    .clk_i    (clk_i),
    .en_i     (tail_load),
    .test_en_i(test_en_i),
    .clk_o    (tail_clk)
  );

  always_ff @(posedge tail_clk) begin
    tail_first_q   <= tail_first_in;
    tail_dir_q     <= frm_dir_q;
    tail_len_blk_q <= tail_len_blk_in;
    tail_icv_q     <= icv_q;
  end

  // Key, counter (it holds the SCI) and H powers: loaded with J0. A purge clears the key and the
  // counter unless a frame may still emit TEXT items with them (its J0 has left and its data is
  // not done; LEN and TAG carry no operand), and the H powers unless they wait for the core; a
  // register of a frame in flight belongs to another context than the purged one (installs and
  // zeroizes wait for the context's frames) and is overwritten by the next J0.
  logic           key_hold;
  logic           key_clear;
  logic           key_en;
  logic           key_clk;
  logic [255:0]   key_d;
  jice_key_size_e key_size_d;
  logic           hpow_clear;
  logic           hpow_en;
  logic           hpow_clk;
  jice_hpow_t     hpow_d;

  assign key_hold   = frm_busy_q || (tail_len_q && tail_first_q);
  assign key_clear  = key_purge_i && !key_hold && !first_take;
  assign key_en     = first_take || key_clear;
  assign key_d      = first_take ? ctx_i.key : '0;
  assign key_size_d = first_take ? ctx_i.key_size : jice_key_size_e'('0);
  assign hpow_clear = key_purge_i && !hpow_valid_q && !first_take;
  assign hpow_en    = first_take || hpow_clear;
  assign hpow_d     = first_take ? ctx_i.hpow : '0;

  jice_clk_gate u_key_cg (
    .clk_i    (clk_i),
    .en_i     (key_en),
    .test_en_i(test_en_i),
    .clk_o    (key_clk)
  );

  always_ff @(posedge key_clk) begin
    key_q      <= key_d;
    key_size_q <= key_size_d;
  end

  jice_clk_gate u_hpow_cg (
    .clk_i    (clk_i),
    .en_i     (hpow_en),
    .test_en_i(test_en_i),
    .clk_o    (hpow_clk)
  );

  always_ff @(posedge hpow_clk) begin
    hpow_q <= hpow_d;
  end

  assign ctr_clear = key_clear;
  assign ctr_en    = first_take || (emit_data && text_phase_q) || ctr_clear;

  jice_clk_gate u_ctr_cg (
    .clk_i    (clk_i),
    .en_i     (ctr_en),
    .test_en_i(test_en_i),
    .clk_o    (ctr_clk)
  );

  always_ff @(posedge ctr_clk) begin
    ctr_q <= ctr_d;
  end

  // -----------------------------------------------------------------------------------------------
  // Output registers: the items through a spill register (ready from a register), one clock
  // gate per entry; a purge clears the entries that hold no item (their key fields)
  // -----------------------------------------------------------------------------------------------
  logic     spill_out_valid;
  logic     spill_out_ready;
  asm_out_t spill_out;
  logic     hpow_gate;  // a hash's first block waits until the frame's H powers are taken

  jice_spill_reg #(
    .T(asm_out_t)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (key_purge_i),
    .in_valid_i (emit),
    .in_ready_o (spill_in_ready),
    .in_data_i  (out_d),
    .out_valid_o(spill_out_valid),
    .out_ready_i(spill_out_ready),
    .out_data_o (spill_out)
  );

  assign hpow_gate       = spill_out.item.hash_first && hpow_valid_q;
  assign item_valid_o    = spill_out_valid && !hpow_gate;
  assign spill_out_ready = item_ready_i && !hpow_gate;
  assign item_o          = spill_out.item;
  assign item_j0_o       = spill_out.j0;
  assign icv_o           = spill_out.icv;
  assign aes_op_o        = spill_out.aes_op;
  assign hpow_valid_o    = hpow_valid_q;
  assign hpow_o          = hpow_q;
  assign j0_done_o       = item_valid_o && item_ready_i && item_j0_o;
  assign j0_dir_o        = item_o.dir;
  assign win_blocks_o    = win_blocks_q;
  assign win_avail_o     = WinCntWidth'(win_avail_q);
  assign win_open_o      = win_open_q;
  assign win_stall_o     = !spill_in_ready;

  assign idle_o = !frm_busy_q && !tail_busy && !spill_out_valid && !hpow_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(BeatStable_A, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i)
                             && $stable(beat_first_i) && $stable(hdr_i) && $stable(icv_i))
  // A free window takes only a first beat; a busy one only beats of its frame
  `JICE_ASSERT(FirstIntoFree_A, beat_take |-> (beat_first_i == !frm_busy_q))
  `JICE_ASSERT(ItemStable_A, item_valid_o && !item_ready_i |=> item_valid_o && $stable(item_o)
                             && $stable(aes_op_o))
  `JICE_ASSERT(HpowStable_A, hpow_valid_o && !hpow_ready_i |=> hpow_valid_o && $stable(hpow_o))
  `JICE_ASSERT(SelOneHot_A, $onehot0({sel_len, sel_data}))
  // The context response of a frame with crypto work holds a key (the ingress checked it)
  `JICE_ASSERT(J0Rsp_A, first_take |-> rsp_valid_i && ctx_i.installed)
  // A frame whose context word has an uncorrectable error never reaches the crypto core
  `JICE_ASSERT(J0EccError_A, first_take |-> !ctx_i.ecc_error)
  `JICE_ASSERT(DataLen_A, emit_data |-> (emit_len != '0))
  // J0 rides exactly the frame's first hash slot, never a TEXT block
  `JICE_ASSERT(
    J0OnFirst_A,
    item_valid_o |-> (item_j0_o == item_o.hash_first) && (!item_j0_o || (item_o.kind != ITEM_TEXT)))
  logic [PtrWidth-1:0] win_top;  // window position past the newest valid byte
  assign win_top = PtrWidth'(WinBytes - DataBytes) + PtrWidth'(top_cnt_q);
  `JICE_ASSERT(PtrRange_A, (ptr_q <= PtrWidth'(WinBytes)) && (!win_valid_q || (ptr_q <= win_top)))
  // A beat enters only when the bottom beat of the window is consumed
  `JICE_ASSERT(ShiftConsumed_A, beat_take && frm_busy_q |-> shift_ok)
  `JICE_ASSERT(TailFree_A, tail_load |-> !tail_busy)
  `JICE_ASSERT(HashFirstAfterHpow_A, item_valid_o && item_o.hash_first |-> !hpow_valid_q)
  // One frame's first slot at a time in the item register, and never taken in its emit cycle
  `JICE_ASSERT(FirstOpenOne_A, emit && out_d.item.hash_first |-> !first_open_q)
  // Only the items that the core enciphers (J0, TEXT) carry a key, key size or counter
  `JICE_ASSERT(OperandOnlyCipher_A,
               item_valid_o && !item_j0_o && (item_o.kind != ITEM_TEXT) |-> (aes_op_o == '0))
  // A purge in an assembler without a frame, a tail, an item or H powers (and no J0 in that
  // cycle) leaves no key, SCI or H powers in it
  logic key_material_zero;  // no key, SCI or H powers in the assembler's registers
  assign key_material_zero = (key_q == '0) && (key_size_q == jice_key_size_e'('0)) &&
                             (ctr_q == '0) && (hpow_q == '0);
  `JICE_ASSERT(PurgeIdle_A, key_purge_i && idle_o && !first_take |=> key_material_zero)
  // Key and IV stay while a frame emits slots with them
  `JICE_ASSERT(PurgeKeepsFrame_A, key_purge_i && key_hold |=> $stable(key_q) && $stable
                                  (ctr_q[127:32]))

endmodule : jice_inl_asm
