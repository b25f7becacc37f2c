// Intake of the inline port's ingress: AXI4-Stream beats into the intake FIFO, the beat and frame
// credits of the egress, the sideband checks and the frame start requests to the context store.
// A beat is taken only with a credit of the egress buffer and, on a first beat, a frame credit
// and room for its context request, so every beat behind the intake has its egress entry.
// Protected first beats (unrolled AES, 128-bit beats): horizons counted from the beats taken give
// the cycle in which the assembler's window is free for a new frame and the cycle after the last
// egress beat of the frames taken; a protected first beat is taken only when its frame enters
// the window EntryProtect cycles later, its first egress beat (J0 + ProtectDelay) finds the
// egress free, the store takes its start in the next cycle (start hold) and, on the core's gap
// request, a free cycle precedes it. Validated first beats, and all first beats where no horizon
// is kept: the blocks still due for earlier frames (window and intake FIFO, exact when the FIFO
// holds just the rest of the window's frame) are at most 4 (validate) or 3. s_axis_tready_o
// depends on registers, the core's slot ready and, on a first beat, the offered DIR bit. The
// sideband is checked here (MALFORMED start error); a frame without that error sends {ctx, dir}
// when its first beat is taken (request FIFO, out one cycle later). tkeep: a beat before the last
// counts DataBytes bytes, the last beat up to its highest set bit; a byte whose tkeep is clear is
// taken as zero, any other tkeep than the count's contiguous bytes marks the beat (MALFORMED).
// Beat credits return when a beat leaves the egress buffer or the ICV strip drops it; frame
// credits when a frame leaves. Latency: a beat is at the FIFO output one cycle later.
// Handshakes: valid/ready on s_axis, start_req and the intake FIFO output (head).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_inl_types.svh"
module jice_inl_intake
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
  localparam type jice_inl_intake_t = `JICE_INL_INTAKE_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg),
  localparam int unsigned WinCntWidth = $clog2(BlockBytes + DataBytes + 1)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // opens the clock gates for scan
  // AXI4-Stream ingress; tuser is the sideband word on the first beat of a frame
  input  logic                 s_axis_tvalid_i,
  output logic                 s_axis_tready_o,
  input  logic [DataWidth-1:0] s_axis_tdata_i,
  input  logic [DataBytes-1:0] s_axis_tkeep_i,
  input  logic                 s_axis_tlast_i,
  input  jice_sb_t             s_axis_tuser_i,
  // frame start requests to the context store
  output logic                 start_req_valid_o,
  input  logic                 start_req_ready_i,
  output jice_inl_start_req_t  start_req_o,
  // intake FIFO output to the head stage
  output logic                 head_valid_o,
  input  logic                 head_ready_i,
  output jice_inl_intake_t     head_o,
  input  logic [1:0]           strip_drops_i,  // beats the ICV strip drops with this head
  // data blocks the assembler's window still gives for its frame, at most 3; the window's
  // bytes of a frame with no AAD cut ahead and its last beat still to come (registers)
  input  logic [1:0]           asm_blocks_i,
  input  logic [WinCntWidth-1:0] asm_avail_i,
  input  logic                 asm_open_i,
  // the assembler's item register is full (a slot waited at the core): every block one cycle
  // later (register)
  input  logic                 asm_stall_i,
  // the context store takes no frame start in the next cycle (a key-load operation or a PN
  // write of its pipeline; a decode of the store's registers)
  input  logic                 start_hold_i,
  // the core asks for a cycle without an inline slot for a lent GHASH slot (its registers):
  // a protected first beat is taken only after a cycle in which the window was free for it
  input  logic                 gap_req_i,
  // the core leaves an offered inline item or H-power set waiting in this cycle: every later
  // slot, J0 and release one cycle later (from the core's registers and the item register)
  input  logic                 core_wait_i,
  // checks only: the head stage holds a first beat for its context response
  input  logic                 head_rsp_wait_i,
  // credit returns: a beat left the egress buffer, a frame left the egress
  input  logic                 beat_done_i,
  input  logic                 frame_done_i,
  output logic                 credits_empty_o,  // no egress buffer credit left
  // no beat or request inside, every credit home
  output logic                 idle_o
);

  // The intake absorbs the context read of a frame (3 beats) and the items of a frame that take
  // no beat (J0, LEN, TAG, a block split at the text start): 8 beats, so that a frame alone in
  // the port is taken at one beat per cycle
  localparam int unsigned IntakeDepth = 8;
  localparam int unsigned ReqDepth = 2;
  // Cycles from a first beat accepted to the assembler's window taking it (intake FIFO, context
  // read): the earlier frames' blocks that may still be due when it is accepted
  localparam int unsigned AdmitBlocks = 3;
  // The same for a validated frame's first beat, which the ICV strip holds one cycle more
  localparam int unsigned AdmitBlocksValidate = AdmitBlocks + 1;
  // The exact count of a frame's remaining blocks (128-bit beats: no drain beat of a short
  // validated frame sits outside the window and the intake FIFO)
  localparam bit ExactCount = (DataWidth == 128);
  localparam bit CountStall = Cfg.AesUnrolled;
  // Horizons for protected first beats: the fixed-latency AES with 128-bit beats, where the
  // first-beat bound applies and a beat holds at most one block boundary besides the AAD cut
  localparam bit HorizonAdmit = Cfg.AesUnrolled && (DataWidth == 128);
  // Cycles from a first beat taken to its frame's first beat in the assembler's window (intake
  // FIFO, context read; a validated frame's first data beat waits for the next beat in the ICV
  // strip), and from the window to the J0 slot taken by the core (item register)
  localparam int unsigned EntryProtect = 3;
  localparam int unsigned EntryValidate = EntryProtect + 1;
  localparam int unsigned EntryToJ0 = 2;
  // Cycles from a frame's first beat in the window (its context response taken) to the next
  // frame's: the context store takes the next frame start once its response register is free,
  // two cycles after the response was used (taken from a register a cycle after use), and
  // answers two cycles later; the window itself needs 3 (the J0 slot taken), 4 for a frame
  // without data blocks (its LEN carries the J0)
  localparam int unsigned WinMinCycles = 4;
  // The horizons saturate far above their largest true value (the beats in the port)
  localparam int unsigned HzWidth = 10;
  localparam logic [HzWidth-1:0] HzMax = '1;
  localparam int unsigned RemWidth = $clog2(BlockBytes + DataBytes + IntakeDepth * DataBytes + 16);
  localparam int unsigned BufCntWidth = $clog2(BufDepth + 1);
  localparam int unsigned FrmCntWidth = $clog2(MaxFrames + 1);

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth == 64) || (DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(BufDepthCheck_A, BufDepth >= 16, "BufDepth must be at least 16")
  `JICE_STATIC_ASSERT(MaxFramesCheck_A, MaxFrames >= 2, "MaxFrames must be at least 2")
  // The core leaves the lent GHASH gaps of protected frames to the port where it times them
  `JICE_STATIC_ASSERT(GapsCheck_A, HorizonAdmit == jice_gcm_core_pkg::inl_port_gaps(Cfg),
                      "the core's inl_port_gaps must match the intake's timed admission")

  logic                    at_first_q;  // the next beat on the port starts a frame
  logic                    at_first_d;
  logic                    take;
  logic                    intake_ready;
  logic                    req_ready;
  logic                    req_push;
  logic                    sb_bad;
  logic [BeatCntWidth-1:0] port_cnt;
  logic [DataBytes-1:0]    keep_expect;
  logic                    keep_bad;
  logic [DataWidth-1:0]    port_data;
  jice_inl_intake_t        intake_in;
  logic [BufCntWidth-1:0]  beat_cred_q;
  logic [BufCntWidth-1:0]  beat_cred_d;
  logic [FrmCntWidth-1:0]  frame_cred_q;
  logic [FrmCntWidth-1:0]  frame_cred_d;
  logic                    head_pop;
  logic                    beat_cred_avail;
  logic                    frame_cred_avail;
  logic                    first_admit;
  logic                    admit_protect;  // earlier blocks allow a protected first beat
  logic                    admit_validate;  // earlier blocks allow a validated first beat
  logic [$clog2(IntakeDepth+4)-1:0] blocks_due;
  logic [$clog2(IntakeDepth+4)-1:0] blocks_bound;  // window bound plus one per beat
  logic [$clog2(IntakeDepth+4)-1:0] blocks_exact;  // the blocks of the window's frame
  logic                    exact_ok;
  logic [RemWidth-1:0]     rem_bytes;  // bytes the window's frame still gives
  logic [$clog2(IntakeDepth+1)-1:0] lasts_q;  // last beats of frames in the intake FIFO
  logic [$clog2(IntakeDepth+1)-1:0] lasts_d;
  logic [BeatCntWidth-1:0] last_cnt_q;  // bytes of the newest last beat taken
  logic [BeatCntWidth-1:0] last_cnt_d;
  logic [$clog2(IntakeDepth+1)-1:0] intake_count;

  // Sideband checks of "Inline stream port", section "Errors" (MALFORMED start error)
  always_comb begin : p_sb_check
    sb_bad = 1'b0;
    if (s_axis_tuser_i.mode == jice_inl_mode_e'(2'd3)) begin
      sb_bad = 1'b1;
    end
    if ((s_axis_tuser_i.conf_offset != '0) && (s_axis_tuser_i.mode != INL_CONF_OFS)) begin
      sb_bad = 1'b1;
    end
    if ((s_axis_tuser_i.aad_len < 8'(InlAadLenMin)) ||
        (s_axis_tuser_i.aad_len > 8'(InlAadLenMax))) begin
      sb_bad = 1'b1;
    end
    if (32'(s_axis_tuser_i.ctx) >= Cfg.NumContexts) begin
      sb_bad = 1'b1;
    end
    // bit InlRxErrBit is RX_ERR on a frame of one beat, not a reserved bit
    for (int unsigned i = 0; i < $bits(s_axis_tuser_i.reserved); i++) begin
      if ((i != InlRxErrBit) && s_axis_tuser_i.reserved[i]) begin
        sb_bad = 1'b1;
      end
    end
  end

  // Valid bytes of a beat: all before the last beat; on the last beat up to the highest set
  // tkeep bit, at least one
  always_comb begin : p_port_cnt
    port_cnt = BeatCntWidth'(1);
    for (int unsigned i = 1; i < DataBytes; i++) begin
      if (s_axis_tkeep_i[i]) begin
        port_cnt = BeatCntWidth'(i + 1);
      end
    end
    if (!s_axis_tlast_i) begin
      port_cnt = BeatCntWidth'(DataBytes);
    end
  end

  // tkeep outside the contract: not the contiguous bytes of the count; cleared bytes are zero
  always_comb begin : p_keep_check
    for (int unsigned i = 0; i < DataBytes; i++) begin
      keep_expect[i]    = (BeatCntWidth'(i) < port_cnt);
      port_data[8*i+:8] = s_axis_tkeep_i[i] ? s_axis_tdata_i[8*i+:8] : 8'h00;
    end
    keep_bad = (s_axis_tkeep_i != keep_expect);
  end

  // -----------------------------------------------------------------------------------------------
  // Horizons of the protected first-beat admission. Each counts cycles from the current cycle and
  // falls by one per cycle; they assume that the core takes every inline slot when offered, that
  // the context store takes each start request in the cycle after its first beat and that the
  // egress is always ready. A cycle in which the core leaves a slot waiting moves every later
  // slot, J0 and release by one: the horizons stay (freeze) in that very cycle, so a first beat
  // offered in it is judged with the delay (the item register fills one cycle later). A start
  // request refused by the store moves its frame and every later one by one: the horizons stay
  // in the next cycle (registered), in which, as in the refusal's cycle, no protected first beat
  // can be due (the refused frame's window entry is at least 5 cycles ahead). The egress horizon
  // also stays in a cycle without a beat inside a frame (an ingress pause delays the frame's
  // items and its release).
  //   emit_hz:   the last data block of the beats taken leaves the window
  //   free_hz:   the window takes the next frame's first beat (the LEN cycle of the last frame)
  //   entry_hz:  the open frame's first beat entered the window (or will)
  //   egress_hz: the cycle after the last egress beat of the frames taken
  // Per beat taken: a first beat enters the window at max(free_hz, Entry); the beats give one
  // data block each and the last beat one more where the AAD cut leaves a block of its own
  // (below), each block a cycle after the last one or two cycles after its beat is taken; a
  // validated frame's first beat gives none (the ICV strip shifts its data by one beat, whose
  // last data beat has the last beat's count). The frame's J0 follows its entry by EntryToJ0,
  // its first egress beat its J0 by the hold's delay, and its egress beats are one per ingress
  // beat, plus the ICV beat when protecting. A frame without a start error and, when validated,
  // without padding is counted exactly; a start error, a MALFORMED end or padding only makes the
  // count larger (its frame gives fewer blocks and beats), which may hold a later protected first
  // beat longer than needed, never shorter.
  // -----------------------------------------------------------------------------------------------
  logic                         p_dir_q;  // direction of the frame open at the port
  logic                         p_has_text_q;  // its mode has text after the AAD region
  logic [3:0]                   p_cut_q;  // the AAD region's end within its block
  logic [7:0]                   p_aad_rem_q;  // AAD bytes from the next data beat on, saturating
  logic                         cur_dir;
  logic                         cur_has_text;
  logic [3:0]                   cur_cut;
  logic [7:0]                   cur_aad_rem;  // AAD bytes from the data beat this beat gives
  logic [7:0]                   first_text_start;
  logic                         cut_block;  // the last beat gives a block of its own at the cut
  logic [1:0]                   beat_blocks;
  logic [HzWidth-1:0]           emit_hz_q;
  logic [HzWidth-1:0]           free_hz_q;
  logic [HzWidth-1:0]           entry_hz_q;
  logic [HzWidth-1:0]           egress_hz_q;
  logic [HzWidth-1:0]           emit_hz_d;
  logic [HzWidth-1:0]           free_hz_d;
  logic [HzWidth-1:0]           entry_hz_d;
  logic [HzWidth-1:0]           egress_hz_d;
  logic [HzWidth:0]             emit_now;  // the horizons as seen in this cycle
  logic [HzWidth:0]             free_now;
  logic [HzWidth:0]             entry_now;
  logic [HzWidth:0]             egress_now;
  logic                         open_run;  // window and egress free, no hold in this cycle
  logic                         open_held;  // the same, with a hold in this cycle
  logic [HzWidth:0]             entry_new;
  logic [HzWidth:0]             emit_new;
  logic [HzWidth:0]             free_new;
  logic [HzWidth:0]             egress_new;
  logic [HzWidth:0]             release_at;  // the first egress beat of a frame starting here
  logic                         slot_stall;  // a slot waits at the core in this cycle
  logic                         start_wait;  // the store refuses the start request at its output
  logic                         start_wait_q;  // it did so in the last cycle
  logic                         hz_hold;  // the horizons stay in this cycle
  logic                         port_pause;  // no beat in this cycle inside a frame
  logic                         hz_open;  // the window and the egress are free for a first beat
  logic                         hz_admit;
  logic                         gap_left_q;  // a cycle without a slot precedes the next frame
  logic                         gap_left_d;

  function automatic logic [HzWidth:0] hz_max(logic [HzWidth:0] a, logic [HzWidth:0] b);
    return (a > b) ? a : b;
  endfunction

  // One cycle on: down by one, at least zero; at most HzMax
  function automatic logic [HzWidth-1:0] hz_next(logic [HzWidth:0] x);
    logic [HzWidth:0] y;
    y = (x == '0) ? '0 : x - 1'b1;
    return (y > (HzWidth + 1)'(HzMax)) ? HzMax : HzWidth'(y);
  endfunction

  assign first_text_start = s_axis_tuser_i.aad_len +
                            ((s_axis_tuser_i.mode == INL_CONF_OFS) ?
                             8'(s_axis_tuser_i.conf_offset) : 8'd0);
  assign cur_dir          = at_first_q ? s_axis_tuser_i.dir : p_dir_q;
  assign cur_has_text     = at_first_q ? ((s_axis_tuser_i.mode == INL_CONF) ||
                                          (s_axis_tuser_i.mode == INL_CONF_OFS)) : p_has_text_q;
  assign cur_cut          = at_first_q ? first_text_start[3:0] : p_cut_q;
  assign cur_aad_rem      = at_first_q ? first_text_start : p_aad_rem_q;

  // The frame's data blocks are ceil(R/16) + ceil((N-R)/16) with R the AAD region (text start)
  // and N the data length, one per data beat plus one exactly when R ends inside a block
  // (R mod 16 = r > 0), text follows (N > R) and the last data beat holds more than r bytes.
  assign cut_block   = s_axis_tlast_i && cur_has_text && (cur_cut != '0) &&
                       (cur_aad_rem < 8'(port_cnt)) && (port_cnt > BeatCntWidth'(cur_cut));
  always_comb begin : p_beat_blocks
    beat_blocks = 2'd1 + 2'(cut_block);
    if (at_first_q && (cur_dir == InlDirValidate)) begin
      // held by the ICV strip; a single beat shorter than the ICV leaves unstripped
      beat_blocks = 2'(s_axis_tlast_i && (port_cnt != BeatCntWidth'(DataBytes)));
    end
  end

  assign slot_stall = CountStall && core_wait_i;
  assign start_wait = start_req_valid_o && !start_req_ready_i;
  assign hz_hold    = slot_stall || start_wait_q;
  assign port_pause = !at_first_q && !take;
  assign emit_now   = (HzWidth + 1)'(emit_hz_q) + (HzWidth + 1)'(hz_hold);
  assign free_now   = (HzWidth + 1)'(free_hz_q) + (HzWidth + 1)'(hz_hold);
  assign entry_now  = (HzWidth + 1)'(entry_hz_q) + (HzWidth + 1)'(hz_hold);
  assign egress_now = (HzWidth + 1)'(egress_hz_q) + (HzWidth + 1)'(hz_hold || port_pause);
  // A protected first beat enters the window at EntryProtect and its first egress beat finds the
  // egress free: comparisons of registers, selected by the hold of the cycle (free_now at most
  // EntryProtect, the egress horizon plus the hold at most the release bound; the core's wait
  // is a few gates from its registers and the item register's; a first beat is offered outside
  // a frame, where no pause is counted)
  assign open_run   = (free_hz_q <= HzWidth'(EntryProtect)) &&
                      (egress_hz_q <= HzWidth'(EntryProtect + EntryToJ0 + ProtectDelay));
  assign open_held  = (free_hz_q <= HzWidth'(EntryProtect - 1)) &&
                      (egress_hz_q <= HzWidth'(EntryProtect + EntryToJ0 + ProtectDelay - 1));
  // The store announces the cycles in which it takes no frame start: a first beat taken now
  // sends its start request in the next cycle, so it waits at the port instead (not counted in
  // its latency) and its start is then taken on time. While the core asks for a gap (a lent
  // GHASH slot needs a cycle without an inline block at GHASH), a protected first beat is taken
  // only after a cycle in which the window could have taken it and did not, so one cycle
  // without a slot precedes its frame's J0 slot at the core; the core holds no protected J0
  // slot for the lent slot, and the frame's latency counts from the first beat, as before.
  assign hz_open    = hz_hold ? open_held : open_run;
  assign hz_admit   = hz_open && !start_hold_i && (!gap_req_i || gap_left_q);

  // A free window at a first-beat position without a first beat taken: the next frame enters
  // the window at least one cycle after it is free
  always_comb begin : p_gap_left
    gap_left_d = gap_left_q;
    if (take && at_first_q) begin
      gap_left_d = 1'b0;
    end else if (at_first_q && (free_now <= (HzWidth + 1)'(EntryProtect))) begin
      gap_left_d = 1'b1;
    end
  end

  always_comb begin : p_horizons
    entry_new  = entry_now;
    emit_new   = emit_now;
    free_new   = free_now;
    egress_new = egress_now;
    release_at = '0;
    if (take) begin
      if (at_first_q) begin
        entry_new  = hz_max(free_now, (HzWidth + 1)'((cur_dir == InlDirValidate) ?
                                                     EntryValidate : EntryProtect));
        emit_new   = entry_new + (HzWidth + 1)'(beat_blocks);
        release_at = entry_new + (HzWidth + 1)'(EntryToJ0) +
                     (HzWidth + 1)'((cur_dir == InlDirValidate) ? ValidateDelay : ProtectDelay);
        egress_new = hz_max(egress_now, release_at) + 1'b1;
      end else begin
        emit_new   = hz_max(emit_now, (HzWidth + 1)'(1)) + (HzWidth + 1)'(beat_blocks);
        egress_new = egress_now + 1'b1;
      end
      if (s_axis_tlast_i) begin
        free_new = hz_max(emit_new + 1'b1, entry_new + (HzWidth + 1)'(WinMinCycles));
        if (cur_dir == InlDirProtect) begin
          egress_new = egress_new + 1'b1;
        end
      end
    end
    emit_hz_d   = hz_next(emit_new);
    free_hz_d   = hz_next(free_new);
    entry_hz_d  = hz_next(entry_new);
    egress_hz_d = hz_next(egress_new);
    if (!HorizonAdmit) begin
      // no horizon kept: the counts above hold for 128-bit beats only
      emit_hz_d   = '0;
      free_hz_d   = '0;
      entry_hz_d  = '0;
      egress_hz_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_dir_q      <= 1'b0;
      p_has_text_q <= 1'b0;
      p_cut_q      <= '0;
      p_aad_rem_q  <= '0;
      emit_hz_q    <= '0;
      free_hz_q    <= '0;
      entry_hz_q   <= '0;
      egress_hz_q  <= '0;
      start_wait_q <= 1'b0;
      gap_left_q   <= 1'b0;
    end else begin
      start_wait_q <= start_wait;
      gap_left_q   <= HorizonAdmit && gap_left_d;
      emit_hz_q   <= emit_hz_d;
      free_hz_q   <= free_hz_d;
      entry_hz_q  <= entry_hz_d;
      egress_hz_q <= egress_hz_d;
      if (take) begin
        p_dir_q      <= cur_dir;
        p_has_text_q <= cur_has_text;
        p_cut_q      <= cur_cut;
        // the next data beat: beat 1 of a protected frame, beat 0 of a validated one (given by
        // the next ingress beat)
        if (!at_first_q || (cur_dir == InlDirProtect)) begin
          p_aad_rem_q <= (cur_aad_rem > 8'(DataBytes)) ? cur_aad_rem - 8'(DataBytes) : 8'd0;
        end else begin
          p_aad_rem_q <= cur_aad_rem;
        end
      end
    end
  end

  assign beat_cred_avail  = (beat_cred_q != '0);
  assign frame_cred_avail = (frame_cred_q != '0);
  // A first beat waits until the earlier frames' blocks leave the assembler before it reaches
  // the window: within 3 cycles (protect) or 4 (validate). Both comparisons are of registers;
  // the offered beat's DIR bit only selects one of them.
  // The bound counts the window's partly filled block and the intake beat that completes it
  // twice. When the intake FIFO holds the rest of the window's frame and nothing else (one last
  // beat, and it is the newest beat: the port waits for a first beat), the frame's remaining
  // blocks are exact: the window's bytes, DataBytes for each beat before the last and the last
  // beat's bytes, in 16-byte blocks (text phase or no text: no AAD cut), and one cycle more when
  // the window holds less than a block (it takes a beat before its next block: after an ingress
  // pause inside the frame). For a validated frame the beat held by the ICV strip (16 bytes)
  // stands for the 16 ICV bytes in the intake beats.
  assign blocks_bound     = $bits(blocks_due)'(asm_blocks_i) + $bits(blocks_due)'(intake_count);
  assign exact_ok         = ExactCount && asm_open_i && at_first_q && (32'(lasts_q) == 1);
  assign rem_bytes        = RemWidth'(asm_avail_i) + RemWidth'(last_cnt_q) +
                            RemWidth'(DataBytes) * (RemWidth'(intake_count) - RemWidth'(1));
  assign blocks_exact     = $bits(blocks_due)'((rem_bytes + RemWidth'(BlockBytes - 1)) >>
                                               $clog2(BlockBytes)) +
                            $bits(blocks_due)'(asm_avail_i < WinCntWidth'(BlockBytes));
  // A full item register (a slot that waited at the core, as a J0 slot held for a lent slot or
  // the look-aside share) keeps the window from giving a block in this cycle: one more cycle.
  // Counted with the unrolled AES only, where the first-beat bound applies (the iterative AES
  // stalls its items by nature and its frames leave by store and forward).
  assign blocks_due       = (exact_ok ? blocks_exact : blocks_bound) +
                            $bits(blocks_due)'(CountStall && asm_stall_i);
  assign admit_protect    = HorizonAdmit ? hz_admit :
                            (blocks_due <= $bits(blocks_due)'(AdmitBlocks));
  assign admit_validate   = (blocks_due <= $bits(blocks_due)'(AdmitBlocksValidate));
  assign first_admit      = (s_axis_tuser_i.dir == InlDirValidate) ? admit_validate :
                                                                     admit_protect;
  assign s_axis_tready_o  = intake_ready && beat_cred_avail &&
                            (!at_first_q || (frame_cred_avail && req_ready && first_admit));
  assign take             = s_axis_tvalid_i && s_axis_tready_o;
  assign req_push         = take && at_first_q && !sb_bad;
  assign credits_empty_o  = !beat_cred_avail;
  assign head_pop         = head_valid_o && head_ready_i;

  always_comb begin : p_intake_in
    intake_in.data     = port_data;
    intake_in.cnt      = port_cnt;
    intake_in.last     = s_axis_tlast_i;
    intake_in.first    = at_first_q;
    intake_in.keep_bad = keep_bad;
    intake_in.sb     = s_axis_tuser_i;
    intake_in.sb_bad = sb_bad;
  end

  always_comb begin : p_at_first
    at_first_d = at_first_q;
    if (take) begin
      at_first_d = s_axis_tlast_i;
    end
  end

  // Beat credits: taken by every beat on the port, returned when a beat leaves the egress
  // buffer or when the ICV strip drops it
  always_comb begin : p_beat_cred
    beat_cred_d = beat_cred_q - BufCntWidth'(take) + BufCntWidth'(beat_done_i) +
                  (head_pop ? BufCntWidth'(strip_drops_i) : '0);
  end

  // Last beats in the intake FIFO, and the byte count of the newest one taken
  always_comb begin : p_lasts
    lasts_d    = lasts_q + $bits(lasts_q)'(take && s_axis_tlast_i) -
                 $bits(lasts_q)'(head_pop && head_o.last);
    last_cnt_d = (take && s_axis_tlast_i) ? port_cnt : last_cnt_q;
  end

  // Frame credits: taken by a first beat, returned when the frame's last beat leaves the egress
  always_comb begin : p_frame_cred
    frame_cred_d = frame_cred_q - FrmCntWidth'(take && at_first_q) + FrmCntWidth'(frame_done_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_first_q   <= 1'b1;
      beat_cred_q  <= BufCntWidth'(BufDepth);
      frame_cred_q <= FrmCntWidth'(MaxFrames);
      lasts_q      <= '0;
      last_cnt_q   <= '0;
    end else begin
      at_first_q   <= at_first_d;
      lasts_q      <= lasts_d;
      last_cnt_q   <= last_cnt_d;
      beat_cred_q  <= beat_cred_d;
      frame_cred_q <= frame_cred_d;
    end
  end

  jice_inl_start_req_t req_in;
  assign req_in.ctx = s_axis_tuser_i.ctx;
  assign req_in.dir = s_axis_tuser_i.dir;
  assign req_in.pn  = (s_axis_tuser_i.dir == InlDirValidate) ? s_axis_tuser_i.pn : '0;

  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (jice_inl_start_req_t),
    .Depth    (ReqDepth),
    .ClockGate(1'b0)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (req_push),
    .in_ready_o (req_ready),
    .in_data_i  (req_in),
    .out_valid_o(start_req_valid_o),
    .out_ready_i(start_req_ready_i),
    .out_data_o (start_req_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Beats of 140 to 206 bits: one clock gate per entry
  jice_fifo #(
    .T    (jice_inl_intake_t),
    .Depth(IntakeDepth)
  ) u_intake_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (take),
    .in_ready_o (intake_ready),
    .in_data_i  (intake_in),
    .out_valid_o(head_valid_o),
    .out_ready_i(head_ready_i),
    .out_data_o (head_o),
    .count_o    (intake_count)
  );

  assign idle_o = (intake_count == '0) && !start_req_valid_o &&
                  (beat_cred_q == BufCntWidth'(BufDepth)) &&
                  (frame_cred_q == FrmCntWidth'(MaxFrames));

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  // Port contract of the MAC side
  `JICE_ASSERT(AxisStable_A, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable
                             (s_axis_tdata_i) && $stable(s_axis_tkeep_i) && $stable(s_axis_tlast_i)
                             && $stable(s_axis_tuser_i))
  // A tkeep violation is taken (MALFORMED at the frame's end), never dropped or counted short
  `JICE_ASSERT(KeepCount_A, take && !s_axis_tlast_i |-> port_cnt == BeatCntWidth'(DataBytes))
  `JICE_ASSERT(KeepCountLast_A, take |-> port_cnt != '0)
  // Requests of the context store
  `JICE_ASSERT(ReqStable_A, start_req_valid_o && !start_req_ready_i |=> start_req_valid_o && $stable
                            (start_req_o))
  // Credits: returns never exceed the depth, and the egress returns only credits it holds
  `JICE_ASSERT(BeatCredRange_A, beat_cred_q <= BufCntWidth'(BufDepth))
  `JICE_ASSERT(FrameCredRange_A, frame_cred_q <= FrmCntWidth'(MaxFrames))
  `JICE_ASSERT(BeatDoneHeld_A, beat_done_i |-> (beat_cred_q != BufCntWidth'(BufDepth)))
  `JICE_ASSERT(FrameDoneHeld_A, frame_done_i |-> (frame_cred_q != FrmCntWidth'(MaxFrames)))
  // Every beat in the intake FIFO holds a beat credit, so its egress buffer entry is reserved:
  // a credit returned early by the egress or the ICV strip shows here as a deficit
  `JICE_ASSERT(IntakeBeatsHeld_A, 32'(intake_count) <= (BufDepth - 32'(beat_cred_q)))
  // First-beat admission: the exact count exceeds the bound only by the cycle of a window that
  // waits for a beat, and the last beats in the intake FIFO are among its beats
  `JICE_ASSERT(ExactBelowBound_A, exact_ok |-> (blocks_exact <= blocks_bound + 1'b1))
  `JICE_ASSERT(LastsRange_A, lasts_q <= intake_count)
  // Horizons: never at their saturation value (far above the port's contents), the window free
  // no earlier than the last block, and an open frame's entry no later than its blocks
  // The admission's select equals the comparison of the horizons as seen in this cycle
  logic [HzWidth:0] egress_held;
  logic             open_now;
  assign egress_held = (HzWidth + 1)'(egress_hz_q) + (HzWidth + 1)'(hz_hold);
  assign open_now    = (free_now <= (HzWidth + 1)'(EntryProtect)) &&
                       (egress_held <= (HzWidth + 1)'(EntryProtect + EntryToJ0 + ProtectDelay));
  `JICE_ASSERT(OpenSelect_A, hz_open == open_now)
  `JICE_ASSERT(HorizonRange_A,
               (emit_hz_q != HzMax) && (free_hz_q != HzMax) && (egress_hz_q != HzMax))
  `JICE_ASSERT(FreeAfterEmit_A, at_first_q |-> (free_hz_q > emit_hz_q) || (free_hz_q == '0))
  `JICE_ASSERT(EntryBeforeEmit_A, !at_first_q |-> (entry_hz_q <= emit_hz_q))
  // A protected first beat taken under the horizons reaches the head stage of the ingress (the
  // window, or the start-error decision) at most EntryProtect cycles later (earlier with a
  // sideband MALFORMED, which needs no context read); frames reach the head in order, so a
  // protected first beat there ends the oldest wait. The horizons count the store's refusals
  // (announced ahead) and the core's waits (in their cycle), so the check holds for every such
  // first beat except those taken before a wait of the core that delays them (a J0 slot held for
  // a key install's lent AES slot, a lent GHASH slot or the look-aside share): those already
  // taken are then excused (counted as late), and every later one is checked. A start response
  // later than 2 cycles after its request (not made by this engine's store) is not counted by
  // the horizons: the check rests from it until the port is idle.
  localparam int unsigned LateWidth = $clog2(MaxFrames + 1);
  logic [EntryProtect-1:0] due_q;  // bit i: a protected first beat is due at the head in i cycles
  logic [EntryProtect-1:0] due_d;
  logic [EntryProtect-1:0] due_left;  // the waits not ended in this cycle
  logic [LateWidth-1:0]    late_q;  // excused first beats not yet at the head
  logic [LateWidth-1:0]    late_d;
  logic                    late_pop;  // the first beat at the head is an excused one
  logic                    prot_first_take;
  logic                    prot_first_head;
  logic [1:0]              since_req_q;  // cycles since the cycle after a request was taken
  logic                    deviation;  // a wait that delays the first beats already taken
  logic                    rsp_late;  // a first beat at the head waits for a late response
  logic                    rest_q;  // the check rests
  assign prot_first_take = HorizonAdmit && take && at_first_q &&
                           (s_axis_tuser_i.dir == InlDirProtect);
  assign prot_first_head = head_pop && head_o.first && (head_o.sb.dir == InlDirProtect);
  assign rsp_late        = head_rsp_wait_i && !start_req_valid_o && (since_req_q != 2'd0);
  assign deviation       = core_wait_i || rsp_late;
  assign late_pop        = prot_first_head && (late_q != '0);
  always_comb begin : p_due
    due_left = (prot_first_head && !late_pop) ? (due_q & (due_q - 1'b1)) : due_q;
    late_d   = late_q - LateWidth'(late_pop);
    due_d    = (due_left >> 1);
    if (deviation) begin
      late_d = late_d + LateWidth'($countones(due_left));
      due_d  = '0;
    end
    if (prot_first_take) begin
      due_d = due_d | (EntryProtect'(1) << (EntryProtect - 1));
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q       <= '0;
      late_q      <= '0;
      since_req_q <= '0;
      rest_q      <= 1'b0;
    end else begin
      due_q       <= due_d;
      late_q      <= late_d;
      rest_q      <= rsp_late || (rest_q && !idle_o);
      since_req_q <= (start_req_valid_o && start_req_ready_i) ? 2'd0 :
                     (since_req_q == 2'd3) ? 2'd3 : since_req_q + 1'b1;
    end
  end
  `JICE_ASSERT(AdmitOnTime_A, due_q[0] && !deviation && !rest_q |-> prot_first_head && !late_pop)
  `JICE_ASSERT(LateRange_A, 32'(late_q) <= MaxFrames)
  // The start request of a protected first beat taken under the horizons is taken by the store
  // in the next cycle (the store announced every other cycle), and no such first beat is taken
  // while a start request waits (the horizons are then far from due)
  `JICE_ASSERT(StartOnTime_A,
               prot_first_take && req_push |=> start_req_valid_o && start_req_ready_i)
  `JICE_ASSERT(NoAdmitInStartWait_A, prot_first_take |-> !start_wait && !start_wait_q)

endmodule : jice_inl_intake
