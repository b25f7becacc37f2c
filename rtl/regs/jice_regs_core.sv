// Core-domain register block of the register file.
//
// Holds the core-domain copies of the configuration (global enable, per-queue jice_qcfg_t, producer
// indices, the PN thresholds, INL_LA_SHARE; Q_COAL in jice_regs_coal) and turns flush requests into
// one-cycle qflush_o pulses. Each request from the APB domain is applied or read in the cycle it is
// taken and answered with one registered response on the response crossing; a write that the
// queue's state forbids (ENABLE or PROD during a flush, PROD outside the ring, a ring register of a
// queue that is not idle) is answered with err and changes nothing, as is, with Cfg.SecureRegs, a
// non-secure request (nonsecure, PPROT[1] of the access) for a secure-only register or a register
// of a secure queue (Q_PROT.AXPROT[1] = 0), read data zero. A new request is taken only after the
// previous response has left. Reads of the queue status, the inline counters, BUS_STALE and
// CTX_ECC_CORR (saturating) return their values at that cycle; CTX_ECC_ERR holds the first
// uncorrectable context-store ECC event until the W1C of IRQ_STATUS.CTX_ECC. Interrupt causes
// (coalesced CPL per queue, ERR, AUTH, INL_PN, STALE, CTX_ECC) set pending bits, with the first
// pending error's and PN event's information; when the event message register is empty the pending
// bits move into it and are cleared in the same cycle, so every cause is either pending or in the
// message: none is lost, none is sent twice. The message is held until the event crossing takes it.
// Completion events, PN events and stale pulses are always accepted (no ready), at most one of each
// per cycle and per source.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_regs_types.svh"
module jice_regs_core
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_regs_map_pkg::*;
  import jice_regs_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_regs_req_t = `JICE_REGS_REQ_T(Cfg),
  localparam type jice_regs_evt_t = `JICE_REGS_EVT_T(Cfg),
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // requests from the APB domain
  input  logic                req_valid_i,
  output logic                req_ready_o,
  input  jice_regs_req_t      req_i,
  // responses to the APB domain
  output logic                rsp_valid_o,
  input  logic                rsp_ready_i,
  output jice_regs_rsp_t      rsp_o,
  // interrupt causes to the APB domain
  output logic                evt_valid_o,
  input  logic                evt_ready_i,
  output jice_regs_evt_t      evt_o,
  // configuration copies and status (core clock domain)
  output logic                global_enable_o,
  output jice_qcfg_t          qcfg_o   [NumQueues],
  output logic [IdxWidth-1:0] qprod_o  [NumQueues],
  output logic                qflush_o [NumQueues],
  output logic [2:0]          qprot_o  [NumQueues],  // AXPROT of each queue's transactions
  input  jice_qstat_t         qstat_i  [NumQueues],
  input  logic                cpl_evt_valid_i,
  input  jice_cpl_evt_t       cpl_evt_i,
  input  logic                core_idle_i,
  input  logic                kl_busy_i,
  // inline port: PN threshold, threshold events, frame counters
  output logic [31:0]         inl_pn_thresh_o,
  output logic [63:0]         inl_xpn_thresh_o,
  // crypto core: look-aside minimum share (INL_LA_SHARE.N, 0 = strict inline priority)
  output logic [7:0]          la_share_o,
  input  logic                inl_pn_event_valid_i,
  output logic                inl_pn_event_ready_o,
  input  logic [CtxWidth-1:0] inl_pn_event_ctx_i,
  input  logic [31:0]         inl_cnt_protected_i,
  input  logic [31:0]         inl_cnt_validated_i,
  input  logic [31:0]         inl_cnt_icv_fail_i,
  input  logic [31:0]         inl_cnt_replay_fail_i,
  input  logic [31:0]         inl_cnt_err_i,
  // AXI4 responses dropped by the read and write DMA (no burst waiting for them)
  input  logic                rd_stale_i,
  input  logic                wr_stale_i,
  // context store: reads that corrected a code word (two RAMs), reads of an uncorrectable word
  input  logic [1:0]          ctx_ecc_corr_i,
  input  logic                ctx_ecc_uncorr_i,
  input  jice_ctx_ecc_err_t   ctx_ecc_err_i  // with ctx_ecc_uncorr_i: where it was found
);

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------
  logic gen_d;
  logic gen_q;
  logic [31:0] pn_thresh_d;
  logic [31:0] pn_thresh_q;
  logic [31:0] xpn_thresh_lo_d;
  logic [31:0] xpn_thresh_lo_q;
  logic [31:0] xpn_thresh_hi_d;
  logic [31:0] xpn_thresh_hi_q;
  logic [7:0]  la_share_d;
  logic [7:0]  la_share_q;
  logic                en_d        [NumQueues];
  logic                en_q        [NumQueues];
  logic [3:0]          weight_d    [NumQueues];
  logic [3:0]          weight_q    [NumQueues];
  logic [3:0]          rsize_d     [NumQueues];
  logic [3:0]          rsize_q     [NumQueues];
  logic [31:0]         dbase_lo_d  [NumQueues];
  logic [31:0]         dbase_lo_q  [NumQueues];
  logic [31:0]         dbase_hi_d  [NumQueues];
  logic [31:0]         dbase_hi_q  [NumQueues];
  logic [31:0]         cbase_lo_d  [NumQueues];
  logic [31:0]         cbase_lo_q  [NumQueues];
  logic [31:0]         cbase_hi_d  [NumQueues];
  logic [31:0]         cbase_hi_q  [NumQueues];
  logic [IdxWidth-1:0] prod_d      [NumQueues];
  logic [IdxWidth-1:0] prod_q      [NumQueues];
  logic                flush_d     [NumQueues];
  logic                flush_q     [NumQueues];
  logic [2:0]          prot_d      [NumQueues];
  logic [2:0]          prot_q      [NumQueues];

  logic                take;     // request taken and applied this cycle
  logic                refuse;   // the request is a write that the queue's state forbids, or
                                 // a non-secure access to a secure-only register
  logic                refuse_state;
  logic                refuse_prot;
  logic                refused;  // request taken and refused this cycle
  logic rsp_valid_d;
  logic rsp_valid_q;
  jice_regs_rsp_t rsp_d;
  jice_regs_rsp_t rsp_q;
  jice_qstat_t qstat_sel;
  logic [31:0] stale_cnt_d;  // BUS_STALE
  logic [31:0] stale_cnt_q;
  logic [32:0] ecc_sum;  // CTX_ECC_CORR
  logic [31:0] ecc_cnt_d;
  logic [31:0] ecc_cnt_q;
  logic ecc_cap_valid_d;  // CTX_ECC_ERR: the first uncorrectable event since the CTX_ECC W1C
  logic ecc_cap_valid_q;
  logic ecc_cap_load;
  logic ecc_w1c;
  jice_ctx_ecc_err_t ecc_cap_q;

  assign req_ready_o = !rsp_valid_q;
  assign qstat_sel   = qstat_i[req_i.qid];
  assign take        = req_valid_i && req_ready_o && !refuse;
  assign refused     = req_valid_i && req_ready_o && refuse;

  // ---------------------------------------------------------------------------------------------
  // Writes refused by the state of the queue (answered with err, nothing changed)
  // ---------------------------------------------------------------------------------------------
  // A flush is pending from its request (flush_q, before the scheduler has registered it) until
  // the scheduler ends it. While it is pending, PROD stays as the flush will set every index to
  // it, and the queue cannot be enabled. A ring register may change only on an idle queue:
  // disabled, nothing prefetched, in flight or flushing (Q_STATUS.BUSY clear), and nothing
  // posted that has not completed (CPL equal to PROD; a flush makes it so). PROD must stay
  // within the ring ahead of the records whose write the engine has requested (qstat.rec): a
  // record can be in memory, and its slot taken by PHASE, before its B response moves CPL, and
  // a slot is reused only after the record of its previous descriptor, which the engine wrote
  // after that job's data, so that descriptor was read long before. On a queue that is not idle
  // PROD may only move forward (never below the descriptors already requested). Two 16-bit
  // subtracts and compares.
  logic                flushing_sel;
  logic                idle_sel;
  logic                ring_idle_sel;
  logic [IdxWidth-1:0] prod_new;
  logic [IdxWidth-1:0] prod_ahead_rec;   // new PROD - records requested, modulo 2^16
  logic [IdxWidth-1:0] prod_ahead_prod;  // new PROD - current PROD, modulo 2^16
  logic [IdxWidth:0]   ring_entries;
  logic                prod_ok;

  assign flushing_sel    = flush_q[req_i.qid] || qstat_sel.flushing;
  assign idle_sel        = !en_q[req_i.qid] && !qstat_sel.busy;
  assign ring_idle_sel   = idle_sel && (prod_q[req_i.qid] == qstat_sel.cpl);
  assign prod_new        = req_i.data[IdxWidth-1:0];
  assign prod_ahead_rec  = prod_new - qstat_sel.rec;
  assign prod_ahead_prod = prod_new - prod_q[req_i.qid];
  assign ring_entries    = (IdxWidth + 1)'(1) << rsize_q[req_i.qid];
  assign prod_ok         = ((IdxWidth + 1)'(prod_ahead_rec) <= ring_entries) &&
                           (idle_sel || ((IdxWidth + 1)'(prod_ahead_prod) <= ring_entries));

  always_comb begin
    unique case (req_i.op)
      CDC_QCTRL_WR:    refuse_state = flushing_sel && req_i.data[QCtrlEnableLsb];
      CDC_PROD_WR:     refuse_state = flushing_sel || !prod_ok;
      CDC_RSIZE_WR, CDC_DBASE_LO_WR, CDC_DBASE_HI_WR, CDC_CBASE_LO_WR, CDC_CBASE_HI_WR,
      CDC_QPROT_WR:    refuse_state = !ring_idle_sel;
      default:         refuse_state = 1'b0;
    endcase
  end

  // Secure-only: the map's registers, and every register of a queue whose AXPROT[1] is 0
  assign refuse_prot = Cfg.SecureRegs && req_i.nonsecure &&
                       (jice_regs_op_secure(req_i.op) ||
                        (jice_regs_op_queue(req_i.op) && !prot_q[req_i.qid][1]));
  assign refuse      = refuse_state || refuse_prot;

  always_comb begin
    gen_d       = gen_q;
    pn_thresh_d     = pn_thresh_q;
    xpn_thresh_lo_d = xpn_thresh_lo_q;
    xpn_thresh_hi_d = xpn_thresh_hi_q;
    la_share_d      = la_share_q;
    if (take && (req_i.op == CDC_CTRL_WR)) begin
      gen_d = req_i.data[0];
    end
    if (take && (req_i.op == CDC_PN_THRESH_WR)) begin
      pn_thresh_d = req_i.data;
    end
    if (take && (req_i.op == CDC_XPN_THRESH_LO_WR)) begin
      xpn_thresh_lo_d = req_i.data;
    end
    if (take && (req_i.op == CDC_XPN_THRESH_HI_WR)) begin
      xpn_thresh_hi_d = req_i.data;
    end
    if (take && (req_i.op == CDC_LA_SHARE_WR)) begin
      la_share_d = req_i.data[InlLaShareNLsb+:InlLaShareNWidth];
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      en_d[q]       = en_q[q];
      weight_d[q]   = weight_q[q];
      rsize_d[q]    = rsize_q[q];
      dbase_lo_d[q] = dbase_lo_q[q];
      dbase_hi_d[q] = dbase_hi_q[q];
      cbase_lo_d[q] = cbase_lo_q[q];
      cbase_hi_d[q] = cbase_hi_q[q];
      prod_d[q]     = prod_q[q];
      flush_d[q]    = 1'b0;
      prot_d[q]     = prot_q[q];
      if (take && (req_i.qid == QueueWidth'(q))) begin
        unique case (req_i.op)
          CDC_QCTRL_WR: begin
            en_d[q]     = req_i.data[QCtrlEnableLsb];
            weight_d[q] = req_i.data[QCtrlWeightLsb+:4];
            flush_d[q]  = req_i.data[QCtrlFlushLsb];
          end
          CDC_RSIZE_WR:    rsize_d[q]    = req_i.data[3:0];
          CDC_DBASE_LO_WR: dbase_lo_d[q] = req_i.data;
          CDC_DBASE_HI_WR: dbase_hi_d[q] = req_i.data;
          CDC_CBASE_LO_WR: cbase_lo_d[q] = req_i.data;
          CDC_CBASE_HI_WR: cbase_hi_d[q] = req_i.data;
          CDC_PROD_WR:     prod_d[q]     = req_i.data[IdxWidth-1:0];
          CDC_QPROT_WR:    prot_d[q]     = req_i.data[2:0];
          default: ;
        endcase
      end
    end
  end

  // BUS_STALE: both DMA engines may drop a response in the same cycle
  assign stale_cnt_d = stale_cnt_q + 32'(rd_stale_i) + 32'(wr_stale_i);

  // CTX_ECC_CORR: both context RAMs may correct a read in the same cycle; saturating
  assign ecc_sum   = 33'(ecc_cnt_q) + 33'(ctx_ecc_corr_i[0]) + 33'(ctx_ecc_corr_i[1]);
  assign ecc_cnt_d = ecc_sum[32] ? '1 : ecc_sum[31:0];

  // Response: read data of the request, zero for writes
  always_comb begin
    rsp_valid_d = rsp_valid_q;
    rsp_d       = rsp_q;
    if (rsp_valid_q && rsp_ready_i) begin
      rsp_valid_d = 1'b0;
    end
    if (refused) begin
      rsp_valid_d = 1'b1;
      rsp_d       = '0;
      rsp_d.err   = 1'b1;
    end
    if (take) begin
      rsp_valid_d = 1'b1;
      rsp_d       = '0;
      unique case (req_i.op)
        CDC_STATUS_RD: begin
          rsp_d.data[StatusIdleLsb]   = core_idle_i;
          rsp_d.data[StatusKeyloadBusyLsb] = kl_busy_i;
        end
        CDC_QSTATUS_RD: begin
          rsp_d.data[QStatusBusyLsb]    = qstat_sel.busy;
          rsp_d.data[QStatusFlushedLsb] = qstat_sel.flushed;
        end
        CDC_QCONS_RD:      rsp_d.data = 32'(qstat_sel.cons);
        CDC_QCPL_RD:       rsp_d.data = 32'(qstat_sel.cpl);
        CDC_INL_PROT_RD:   rsp_d.data = inl_cnt_protected_i;
        CDC_INL_VAL_RD:    rsp_d.data = inl_cnt_validated_i;
        CDC_INL_ICV_RD:    rsp_d.data = inl_cnt_icv_fail_i;
        CDC_INL_REPLAY_RD: rsp_d.data = inl_cnt_replay_fail_i;
        CDC_INL_ERR_RD:    rsp_d.data = inl_cnt_err_i;
        CDC_STALE_RD:      rsp_d.data = stale_cnt_q;
        CDC_ECC_CORR_RD:   rsp_d.data = ecc_cnt_q;
        CDC_ECC_ERR_RD: begin
          rsp_d.data[CtxEccErrCtxLsb+:CtxEccErrCtxWidth]           = ecc_cap_q.ctx;
          rsp_d.data[CtxEccErrCodeWordLsb+:CtxEccErrCodeWordWidth] = ecc_cap_q.code_word;
          rsp_d.data[CtxEccErrPnWordLsb]                           = ecc_cap_q.pn_word;
          rsp_d.data[CtxEccErrValidLsb]                            = ecc_cap_valid_q;
        end
        default: ;
      endcase
    end
  end

  assign rsp_valid_o     = rsp_valid_q;
  assign rsp_o           = rsp_q;
  assign global_enable_o = gen_q;
  assign inl_pn_thresh_o  = pn_thresh_q;
  assign inl_xpn_thresh_o = {xpn_thresh_hi_q, xpn_thresh_lo_q};
  assign la_share_o       = la_share_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_qcfg
    assign qcfg_o[q].enable    = en_q[q];
    assign qcfg_o[q].weight    = weight_q[q];
    assign qcfg_o[q].ring_log2 = rsize_q[q];
    assign qcfg_o[q].dbase     = AddrWidth'({dbase_hi_q[q], dbase_lo_q[q]});
    assign qcfg_o[q].cbase     = AddrWidth'({cbase_hi_q[q], cbase_lo_q[q]});
    assign qprod_o[q]          = prod_q[q];
    assign qflush_o[q]         = flush_q[q];
    assign qprot_o[q]          = prot_q[q];
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt coalescing
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] coal_restart;
  logic [NumQueues-1:0] coal_fire;

  assign coal_restart = (take && (req_i.op == CDC_IRQ_W1C)) ?
                        req_i.data[IrqStatusCplLsb+:NumQueues] : '0;

  jice_regs_coal #(
    .Cfg(Cfg)
  ) u_coal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_wr_i   (take && (req_i.op == CDC_QCOAL_WR)),
    .cfg_qid_i  (req_i.qid),
    .cfg_i      (req_i.data),
    .restart_i  (coal_restart),
    .evt_valid_i(cpl_evt_valid_i),
    .evt_qid_i  (cpl_evt_i.qid),
    .evt_irq_i  (cpl_evt_i.irq),
    .fire_o     (coal_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt causes and first-error capture
  // ---------------------------------------------------------------------------------------------
  // PN threshold events: one context is taken and held until the W1C of IRQ_STATUS.INL_PN
  // arrives (the APB side has then cleared INL_PN_CTX), so every context reaches INL_PN_CTX
  logic pn_held_d;
  logic pn_held_q;
  logic pn_w1c;
  logic pn_event_take;

  assign pn_w1c               = take && (req_i.op == CDC_IRQ_W1C) && req_i.data[IrqStatusInlPnLsb];
  assign inl_pn_event_ready_o = !pn_held_q;
  assign pn_event_take        = inl_pn_event_valid_i && inl_pn_event_ready_o;

  always_comb begin
    pn_held_d = pn_held_q;
    if (pn_w1c) begin
      pn_held_d = 1'b0;
    end
    if (pn_event_take) begin
      pn_held_d = 1'b1;
    end
  end

  // CTX_ECC_ERR: the first uncorrectable event is held until the W1C of IRQ_STATUS.CTX_ECC
  // arrives; an event in the cycle of that W1C is captured
  assign ecc_w1c      = take && (req_i.op == CDC_IRQ_W1C) && req_i.data[IrqStatusCtxEccLsb];
  assign ecc_cap_load = ctx_ecc_uncorr_i && (!ecc_cap_valid_q || ecc_w1c);

  always_comb begin
    ecc_cap_valid_d = ecc_cap_valid_q;
    if (ecc_w1c) begin
      ecc_cap_valid_d = 1'b0;
    end
    if (ecc_cap_load) begin
      ecc_cap_valid_d = 1'b1;
    end
  end

  jice_regs_evt_t pend_d;  // causes not yet in the message register
  jice_regs_evt_t pend_q;
  jice_regs_evt_t msg_d;  // message held for the event crossing
  jice_regs_evt_t msg_q;
  logic msg_valid_d;
  logic msg_valid_q;
  logic           pend_any;
  logic           load_msg;
  logic           new_err;
  logic           new_auth;
  jice_status_e   new_status;

  assign pend_any = (|pend_q.cpl) || pend_q.err || pend_q.auth || pend_q.inl_pn ||
                    pend_q.stale || pend_q.ctx_ecc;
  assign load_msg = !msg_valid_q && pend_any;
  assign new_auth = cpl_evt_valid_i && (cpl_evt_i.status == ST_AUTH_FAIL);
  assign new_err  = cpl_evt_valid_i &&
      (((cpl_evt_i.status != ST_OK) && (cpl_evt_i.status != ST_AUTH_FAIL)) || cpl_evt_i.cpl_err);
  // A completion record that could not be written is reported as a write error
  assign new_status = cpl_evt_i.cpl_err ? ST_WR_ERR : cpl_evt_i.status;

  always_comb begin
    pend_d     = load_msg ? '0 : pend_q;
    pend_d.cpl = pend_d.cpl | coal_fire;
    if (new_auth) begin
      pend_d.auth = 1'b1;
    end
    if (rd_stale_i || wr_stale_i) begin
      pend_d.stale = 1'b1;
    end
    if (ctx_ecc_uncorr_i) begin
      pend_d.ctx_ecc = 1'b1;
    end
    if (pn_event_take) begin
      pend_d.pn_ctx = inl_pn_event_ctx_i;
      pend_d.inl_pn = 1'b1;
    end
    if (new_err) begin
      pend_d.err = 1'b1;
      if (!pend_d.info_valid) begin
        pend_d.info_valid  = 1'b1;
        pend_d.info_status = new_status;
        pend_d.info_detail = cpl_evt_i.detail;
        pend_d.info_qid    = cpl_evt_i.qid;
        pend_d.info_idx    = cpl_evt_i.idx;
      end
    end
  end

  always_comb begin
    msg_valid_d = msg_valid_q;
    msg_d       = msg_q;
    if (msg_valid_q && evt_ready_i) begin
      msg_valid_d = 1'b0;
    end
    if (load_msg) begin
      msg_valid_d = 1'b1;
      msg_d       = pend_q;
    end
  end

  assign evt_valid_o = msg_valid_q;
  assign evt_o       = msg_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q       <= 1'b0;
      pn_thresh_q <= InlPnThreshThreshReset;
      xpn_thresh_lo_q <= InlXpnThreshLoThreshReset;
      xpn_thresh_hi_q <= InlXpnThreshHiThreshReset;
      la_share_q  <= InlLaShareNReset;
      pn_held_q   <= 1'b0;
      stale_cnt_q <= '0;
      ecc_cnt_q   <= '0;
      ecc_cap_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
      pend_q      <= '0;
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      gen_q       <= gen_d;
      pn_thresh_q <= pn_thresh_d;
      xpn_thresh_lo_q <= xpn_thresh_lo_d;
      xpn_thresh_hi_q <= xpn_thresh_hi_d;
      la_share_q  <= la_share_d;
      pn_held_q   <= pn_held_d;
      stale_cnt_q <= stale_cnt_d;
      ecc_cnt_q   <= ecc_cnt_d;
      ecc_cap_valid_q <= ecc_cap_valid_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_q       <= rsp_d;
      pend_q      <= pend_d;
      msg_valid_q <= msg_valid_d;
      msg_q       <= msg_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        en_q[q]       <= 1'b0;
        weight_q[q]   <= '0;
        rsize_q[q]    <= QRingSizeLog2Reset;
        dbase_lo_q[q] <= '0;
        dbase_hi_q[q] <= '0;
        cbase_lo_q[q] <= '0;
        cbase_hi_q[q] <= '0;
        prod_q[q]     <= '0;
        flush_q[q]    <= 1'b0;
        prot_q[q]     <= QProtAxprotReset;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        en_q[q]       <= en_d[q];
        weight_q[q]   <= weight_d[q];
        rsize_q[q]    <= rsize_d[q];
        dbase_lo_q[q] <= dbase_lo_d[q];
        dbase_hi_q[q] <= dbase_hi_d[q];
        cbase_lo_q[q] <= cbase_lo_d[q];
        cbase_hi_q[q] <= cbase_hi_d[q];
        prod_q[q]     <= prod_d[q];
        flush_q[q]    <= flush_d[q];
        prot_q[q]     <= prot_d[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_cap_q <= '0;
    end else if (ecc_cap_load) begin
      ecc_cap_q <= ctx_ecc_err_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(RspHold_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `JICE_ASSERT(EvtHold_A, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `JICE_ASSERT(ReqOpLegal_A, !req_valid_i || (req_i.op <= CDC_LA_SHARE_WR))
  // The captured ECC event is the first one: it changes only while nothing is held or at a clear
  `JICE_ASSERT(EccCapHeld_A, ecc_cap_valid_q && !ecc_w1c |=> ecc_cap_valid_q && $stable(ecc_cap_q))
  `JICE_ASSERT(ReqQueueLegal_A, !req_valid_i || (32'(req_i.qid) < NumQueues))
  `JICE_ASSERT(EvtQueueLegal_A, !cpl_evt_valid_i || (32'(cpl_evt_i.qid) < NumQueues))
  logic msg_any;  // the message holds at least one cause

  assign msg_any = (|msg_q.cpl) || msg_q.err || msg_q.auth || msg_q.inl_pn || msg_q.stale ||
                   msg_q.ctx_ecc;

  `JICE_ASSERT(MsgNotEmpty_A, !msg_valid_q || msg_any)
  // An error cause always carries its information in the same message
  `JICE_ASSERT(MsgErrInfo_A, !msg_valid_q || (msg_q.err == msg_q.info_valid))
  // A PN event is taken only while none is held; it reaches the pending bits with its context
  `JICE_ASSERT(PnOneHeld_A, pn_event_take |-> !pn_held_q)
  `JICE_ASSERT(PnCtxTaken_A, pn_event_take |=> pend_q.inl_pn || msg_q.inl_pn)
  `JICE_ASSERT(PnEventStable_A,
               inl_pn_event_valid_i && !inl_pn_event_ready_o |=> inl_pn_event_valid_i && $stable
               (inl_pn_event_ctx_i))
  // Flush is requested only for a disabled queue (the APB side masks FLUSH with ENABLE)
  for (genvar q = 0; q < NumQueues; q++) begin : g_flush_chk
    `JICE_ASSERT(FlushDisabled_A, !flush_q[q] || !en_q[q])
    logic                flushing;
    logic [IdxWidth-1:0] prod;
    logic [IdxWidth-1:0] prod_ahead;
    assign flushing   = qstat_i[q].flushing;
    assign prod       = prod_q[q];
    assign prod_ahead = prod_q[q] - qstat_i[q].rec;
    // No queue is enabled, and no PROD changes, while its flush is pending
    `JICE_ASSERT(FlushNoEnable_A, flushing |-> !en_q[q])
    `JICE_ASSERT(FlushProdHeld_A, flushing && $past(flushing) |-> $stable(prod))
    // PROD never runs more than the ring size ahead of the records requested
    `JICE_ASSERT(ProdInRing_A, 32'(prod_ahead) <= (32'd1 << rsize_q[q]))
  end
  // The queue's state refuses writes only (a read is refused only for its protection type)
  logic req_is_write;

  assign req_is_write = (req_i.op <= CDC_IRQ_W1C) || (req_i.op >= CDC_XPN_THRESH_LO_WR);

  `JICE_ASSERT(RefuseOnlyWrites_A, req_valid_i && refuse_state |-> req_is_write)

endmodule : jice_regs_core
