// Inline stream port: MACsec frame protection and validation between an AXI4-Stream ingress and
// egress ("Inline stream port"), with the context store and the crypto core beside it.
//
// jice_inl_ingress takes the frames (credits of the egress buffer and frame records), asks the
// context store for each frame's context and PN, writes the PN, strips a received ICV and hands
// the data beats to jice_inl_asm (items for the core) and jice_inl_egress (frame buffer). The
// core's text blocks and frame results return to the egress, through jice_inl_result for the
// replay read-modify-write of validated frames. Frames leave in ingress order.
// Latency (zonal-gateway, AES-256 bound LA = 56, q = L = 4, frame result LA + q + L after LEN):
// first ingress beat taken -> J0 slot taken 5 cycles (protect, admitted so by the intake) or 6;
// J0 taken -> first egress beat ProtectDelay = 67 (protect) or ValidateDelay = 74 cycles
// (validate, EndRspLatency = 6); the ICV leaves with the last payload beat or on the next cycle.
// inl_busy_o keeps the core's clock gate open.
// key_purge_i (end of a zeroize or install) clears the assembler's key and H registers that hold
// no frame's work.
// Handshakes: valid/ready everywhere; a context response is taken one cycle after the ingress
// (start error) or the assembler (J0) used it.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_inl_types.svh"
module jice_inl
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // Cycles from a frame end request offered to the context store to its response, as the
  // validate hold assumes: the store's bound (jice_inl_pkg, InlEndRspLatency; asserted here)
  parameter int unsigned EndRspLatency = InlEndRspLatency,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg),
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type jice_inl_beat_t = `JICE_INL_BEAT_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // opens the clock gates for scan
  // context store: end of a zeroize or install; the key and H registers without work clear
  input  logic                 key_purge_i,
  // AXI4-Stream ingress from the MAC; tuser is the sideband word on the first beat of a frame
  input  logic                 s_axis_tvalid_i,
  output logic                 s_axis_tready_o,
  input  logic [DataWidth-1:0] s_axis_tdata_i,
  input  logic [DataBytes-1:0] s_axis_tkeep_i,
  input  logic                 s_axis_tlast_i,
  input  jice_sb_t             s_axis_tuser_i,
  // AXI4-Stream egress to the MAC; tuser is the status on the last beat of a frame
  output logic                 m_axis_tvalid_o,
  input  logic                 m_axis_tready_i,
  output logic [DataWidth-1:0] m_axis_tdata_o,
  output logic [DataBytes-1:0] m_axis_tkeep_o,
  output logic                 m_axis_tlast_o,
  output jice_es_t             m_axis_tuser_o,
  // context store: frame start (context, SCI, policy, PN) and frame end (replay check)
  output logic                 ctx_start_req_valid_o,
  input  logic                 ctx_start_req_ready_i,
  output jice_inl_start_req_t  ctx_start_req_o,
  input  logic                 ctx_start_rsp_valid_i,
  output logic                 ctx_start_rsp_ready_o,
  input  jice_inl_start_rsp_t  ctx_start_rsp_i,
  input  jice_ctx_t            ctx_start_rsp_ctx_i,
  // the store takes no frame start in the next cycle (a decode of its registers)
  input  logic                 ctx_start_hold_i,
  output logic                 ctx_end_req_valid_o,
  input  logic                 ctx_end_req_ready_i,
  output jice_inl_end_req_t    ctx_end_req_o,
  input  logic                 ctx_end_rsp_valid_i,
  output logic                 ctx_end_rsp_ready_o,
  input  jice_inl_end_rsp_t    ctx_end_rsp_i,
  // crypto core: items, H powers, text blocks, frame results
  output logic                 inl_item_valid_o,
  input  logic                 inl_item_ready_i,
  output jice_item_t           inl_item_o,
  output logic                 inl_item_j0_o,  // the slot also carries the frame's J0
  output logic [127:0]         inl_icv_o,      // validated frame's LEN: received ICV
  output jice_aes_op_t         inl_aes_op_o,
  output logic                 inl_hpow_valid_o,
  input  logic                 inl_hpow_ready_i,
  output jice_hpow_t           inl_hpow_o,
  input  logic                 inl_oblk_valid_i,
  output logic                 inl_oblk_ready_o,
  input  jice_oblk_t           inl_oblk_i,
  input  logic                 inl_res_valid_i,
  output logic                 inl_res_ready_o,
  input  jice_jres_t           inl_res_i,
  output logic                 inl_busy_o,  // a frame is in the port: keep the core's clock on
  // a lent GHASH slot of the core needs a cycle without an inline block: a free AES input cycle
  // before each protected frame (where the intake times its first beats; core registers)
  input  logic                 inl_gap_req_i,
  // register file: frame counters (wrapping)
  output logic [31:0]          cnt_protected_o,
  output logic [31:0]          cnt_validated_o,
  output logic [31:0]          cnt_icv_fail_o,
  output logic [31:0]          cnt_replay_fail_o,
  output logic [31:0]          cnt_err_o,
  // no frame in the port
  output logic                 idle_o
);

  localparam int unsigned BufDepth = inl_egress_depth(Cfg, EndRspLatency);
  localparam int unsigned WinCntWidth = $clog2(BlockBytes + DataBytes + 1);
  // Frames in the port at most (frame credits), the crypto core's inline capacity
  localparam int unsigned MaxFrames = jice_gcm_core_pkg::inl_max_frames(Cfg);
  localparam int unsigned ProtectDelay = inl_hold_protect(Cfg);
  localparam int unsigned ValidateDelay = inl_hold_validate(Cfg, EndRspLatency);

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth == 64) || (DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(ContextsCheck_A, (Cfg.NumContexts >= 1) && (Cfg.NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(LanesCheck_A, (Cfg.GhashLanes >= 1) && (Cfg.GhashLanes <= 8),
                      "Cfg.GhashLanes must be 1..8")
  `JICE_STATIC_ASSERT(EndRspCheck_A, (EndRspLatency >= 1) && (EndRspLatency <= 16),
                      "EndRspLatency must be 1..16")

  // Ingress to assembler and egress
  logic           asm_valid;
  logic           asm_ready;
  jice_inl_beat_t asm_beat;
  logic           asm_first;
  jice_inl_hdr_t  asm_hdr;
  logic [127:0]   asm_icv;
  logic           ebuf_push;
  jice_inl_beat_t ebuf_beat;
  logic           efrm_push;
  jice_inl_efrm_t efrm;
  logic           tail_push;
  jice_inl_tail_t tail;
  logic           start_rsp_pop;
  logic           start_rsp_take;
  logic           rsp_pop_q;  // the context response is taken from the store
  logic           credits_empty;
  logic           beat_done;
  logic           frame_done;
  logic           j0_done;
  logic           j0_dir;
  logic           item_taken;
  logic           phase_started;
  logic           res_valid;
  jice_inl_res_t  res;
  logic           res_pop;
  logic           ingress_idle;
  logic           asm_idle;
  logic [1:0]     asm_blocks;
  logic [WinCntWidth-1:0] asm_avail;
  logic           asm_open;
  logic           asm_stall;
  logic           core_wait;  // the core leaves an offered item or H-power set waiting
  logic           result_idle;
  logic           egress_idle;

  jice_inl_ingress #(
    .Cfg          (Cfg),
    .BufDepth     (BufDepth),
    .MaxFrames    (MaxFrames),
    .ProtectDelay (ProtectDelay),
    .ValidateDelay(ValidateDelay)
  ) u_ingress (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .test_en_i        (test_en_i),
    .s_axis_tvalid_i  (s_axis_tvalid_i),
    .s_axis_tready_o  (s_axis_tready_o),
    .s_axis_tdata_i   (s_axis_tdata_i),
    .s_axis_tkeep_i   (s_axis_tkeep_i),
    .s_axis_tlast_i   (s_axis_tlast_i),
    .s_axis_tuser_i   (s_axis_tuser_i),
    .start_req_valid_o(ctx_start_req_valid_o),
    .start_req_ready_i(ctx_start_req_ready_i),
    .start_req_o      (ctx_start_req_o),
    .start_rsp_valid_i(ctx_start_rsp_valid_i),
    .start_rsp_pop_o  (start_rsp_pop),
    .start_rsp_i      (ctx_start_rsp_i),
    .start_rsp_ecc_i  (ctx_start_rsp_ctx_i.ecc_error),
    .start_rsp_taken_i(start_rsp_take),
    .start_rsp_done_i (rsp_pop_q),
    .asm_blocks_i     (asm_blocks),
    .asm_avail_i      (asm_avail),
    .asm_open_i       (asm_open),
    .asm_stall_i      (asm_stall),
    .start_hold_i     (ctx_start_hold_i),
    .gap_req_i        (inl_gap_req_i),
    .core_wait_i      (core_wait),
    .asm_valid_o      (asm_valid),
    .asm_ready_i      (asm_ready),
    .asm_beat_o       (asm_beat),
    .asm_first_o      (asm_first),
    .asm_hdr_o        (asm_hdr),
    .asm_icv_o        (asm_icv),
    .ebuf_push_o      (ebuf_push),
    .ebuf_beat_o      (ebuf_beat),
    .efrm_push_o      (efrm_push),
    .efrm_o           (efrm),
    .tail_push_o      (tail_push),
    .tail_o           (tail),
    .beat_done_i      (beat_done),
    .frame_done_i     (frame_done),
    .credits_empty_o  (credits_empty),
    .idle_o           (ingress_idle)
  );

  // Every later slot waits with an item or H-power set that the core leaves waiting: the
  // intake's horizons stay in this cycle (the core's ready is a few gates from its registers)
  assign core_wait = (inl_item_valid_o && !inl_item_ready_i) ||
                     (inl_hpow_valid_o && !inl_hpow_ready_i);

  // The context response is taken one cycle after the ingress (start error) or the assembler
  // (J0) used it, from a register, so that no path runs from the store's response back to its
  // ready; the ingress reads no response while one is used and not yet taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pop_q <= 1'b0;
    end else begin
      rsp_pop_q <= start_rsp_pop || start_rsp_take;
    end
  end

  assign ctx_start_rsp_ready_o = rsp_pop_q;

  jice_inl_asm #(
    .Cfg(Cfg)
  ) u_asm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .beat_valid_i(asm_valid),
    .beat_ready_o(asm_ready),
    .beat_i      (asm_beat),
    .beat_first_i(asm_first),
    .hdr_i       (asm_hdr),
    .icv_i       (asm_icv),
    .rsp_valid_i (ctx_start_rsp_valid_i),
    .rsp_iv_i    (ctx_start_rsp_i.iv),
    .ctx_i       (ctx_start_rsp_ctx_i),
    .rsp_take_o  (start_rsp_take),
    .item_valid_o(inl_item_valid_o),
    .item_ready_i(inl_item_ready_i),
    .item_o      (inl_item_o),
    .item_j0_o   (inl_item_j0_o),
    .icv_o       (inl_icv_o),
    .aes_op_o    (inl_aes_op_o),
    .hpow_valid_o(inl_hpow_valid_o),
    .hpow_ready_i(inl_hpow_ready_i),
    .hpow_o      (inl_hpow_o),
    .j0_done_o   (j0_done),
    .j0_dir_o    (j0_dir),
    .win_blocks_o(asm_blocks),
    .win_avail_o (asm_avail),
    .win_open_o  (asm_open),
    .win_stall_o (asm_stall),
    .idle_o      (asm_idle)
  );

  jice_inl_result #(
    .Cfg          (Cfg),
    .MaxFrames    (MaxFrames),
    .EndRspLatency(EndRspLatency)
  ) u_result (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .tail_push_i    (tail_push),
    .tail_i         (tail),
    .res_valid_i    (inl_res_valid_i),
    .res_ready_o    (inl_res_ready_o),
    .res_i          (inl_res_i),
    .end_req_valid_o(ctx_end_req_valid_o),
    .end_req_ready_i(ctx_end_req_ready_i),
    .end_req_o      (ctx_end_req_o),
    .end_rsp_valid_i(ctx_end_rsp_valid_i),
    .end_rsp_ready_o(ctx_end_rsp_ready_o),
    .end_rsp_i      (ctx_end_rsp_i),
    .out_valid_o    (res_valid),
    .out_o          (res),
    .out_pop_i      (res_pop),
    .idle_o         (result_idle)
  );

  jice_inl_egress #(
    .Cfg          (Cfg),
    .BufDepth     (BufDepth),
    .MaxFrames    (MaxFrames),
    .ProtectDelay (ProtectDelay),
    .ValidateDelay(ValidateDelay)
  ) u_egress (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .test_en_i        (test_en_i),
    .ebuf_push_i      (ebuf_push),
    .ebuf_beat_i      (ebuf_beat),
    .efrm_push_i      (efrm_push),
    .efrm_i           (efrm),
    .oblk_valid_i     (inl_oblk_valid_i),
    .oblk_ready_o     (inl_oblk_ready_o),
    .oblk_i           (inl_oblk_i),
    .res_valid_i      (res_valid),
    .res_i            (res),
    .res_pop_o        (res_pop),
    .item_taken_i     (item_taken),
    .item_j0_i        (inl_item_j0_o),
    .item_last_i      (inl_item_o.job_last),
    .item_dir_i       (inl_item_o.dir),
    .credits_empty_i  (credits_empty),
    .beat_done_o      (beat_done),
    .frame_done_o     (frame_done),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tkeep_o   (m_axis_tkeep_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .m_axis_tuser_o   (m_axis_tuser_o),
    .cnt_protected_o  (cnt_protected_o),
    .cnt_validated_o  (cnt_validated_o),
    .cnt_icv_fail_o   (cnt_icv_fail_o),
    .cnt_replay_fail_o(cnt_replay_fail_o),
    .cnt_err_o        (cnt_err_o),
    .phase_started_o  (phase_started),
    .idle_o           (egress_idle)
  );

  // The hold counts the frame's progress from the items the core takes
  assign item_taken = inl_item_valid_o && inl_item_ready_i;

  // The assembler's own J0 strobe is the handshake of a slot that carries the J0
  `JICE_ASSERT(J0Strobe_A, j0_done == (item_taken && inl_item_j0_o))
  `JICE_ASSERT(J0Dir_A, j0_done |-> j0_dir == inl_item_o.dir)

  assign idle_o = ingress_idle && asm_idle && result_idle && egress_idle;

  // The core gates its clock after a few idle cycles and then takes its first item one cycle
  // late; a frame in the port keeps it awake, so the J0 item of a frame finds it running
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !idle_o;
    end
  end

  assign inl_busy_o = busy_q;

  // Premise of the hold (fixed-latency AES): once a frame's first beat has left, the core takes
  // the frame's remaining items in the cycle they are offered. It holds in jice_gcm_core: the
  // frame is the oldest in the egress, so no older result fills the port's result FIFO or the
  // core's inline result credits, and the egress always takes text blocks.
  `JICE_ASSERT(StartedItemTaken_A, phase_started && inl_item_valid_o |-> inl_item_ready_i)

  // Interfaces of the context store and the crypto core
  `JICE_ASSERT(StartRspStable_A,
               ctx_start_rsp_valid_i && !ctx_start_rsp_ready_o |=> ctx_start_rsp_valid_i && $stable
               (ctx_start_rsp_i) && $stable(ctx_start_rsp_ctx_i))
  `JICE_ASSERT(StartRspReady_A, ctx_start_rsp_ready_o |-> ctx_start_rsp_valid_i)
  `JICE_ASSERT(OblkStable_A, inl_oblk_valid_i && !inl_oblk_ready_o |=> inl_oblk_valid_i && $stable
                             (inl_oblk_i))
  `JICE_ASSERT(ResStable_A, inl_res_valid_i && !inl_res_ready_o |=> inl_res_valid_i && $stable
                            (inl_res_i))

endmodule : jice_inl
