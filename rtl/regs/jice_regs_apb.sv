// APB4 slave of the register file (APB clock domain).
//
// Decodes the register map and holds the APB-domain copies of all read-write registers; the
// interrupt status, enable and captures are in jice_regs_irq. Accesses to registers that live in
// the core domain (writes of CTRL, Q_CTRL, the ring registers, Q_PROD, Q_COAL, the PN thresholds,
// INL_LA_SHARE and IRQ_STATUS; reads of STATUS, Q_STATUS, Q_CONS, Q_CPL and the counters) become
// one request on the request crossing, PPROT[1] with it; PREADY stays low until the core-domain
// block answers
// (about 4 APB cycles plus 3 core cycles), and the APB copy of a written register takes the new
// value with the response unless the core refused it (PSLVERR). Every other access, and every
// access that the decode refuses, completes in the first cycle of the access phase. With
// Cfg.SecureRegs a non-secure access (PPROT[1] = 1) to a secure-only register (the map's, and
// every register of a queue whose Q_PROT.AXPROT[1] is 0) is refused here when it would complete
// here, else in the core domain: PSLVERR, read data zero, nothing changed. Interrupt cause
// messages are always accepted. During a reset (of either domain: both reset together) and in
// its first cycle after release every access ends in its first access cycle with PSLVERR and
// changes nothing; one waiting for a response when the reset came then ends the same way.
`include "jice_assert.svh"
`include "jice_regs_types.svh"
module jice_regs_apb
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_regs_map_pkg::*;
  import jice_regs_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_regs_req_t = `JICE_REGS_REQ_T(Cfg),
  localparam type jice_regs_evt_t = `JICE_REGS_EVT_T(Cfg),
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg)
) (
  input  logic                    apb_clk_i,
  input  logic                    apb_rst_ni,
  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [31:0]             pwdata_i,
  input  logic [3:0]              pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */  // PPROT[0] (privileged), PPROT[2] (instruction) unused
  input  logic [2:0]              pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [31:0]             prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,
  // interrupt, level
  output logic                    irq_o,
  // requests to the core-domain register block
  output logic                    req_valid_o,
  input  logic                    req_ready_i,
  output jice_regs_req_t          req_o,
  // responses of the core-domain register block
  input  logic                    rsp_valid_i,
  output logic                    rsp_ready_o,
  input  jice_regs_rsp_t          rsp_i,
  // interrupt causes from the core domain
  input  logic                    evt_valid_i,
  output logic                    evt_ready_o,
  input  jice_regs_evt_t          evt_i
);

  `JICE_STATIC_ASSERT(NumQueuesRange_A, NumQueues >= 1 && NumQueues <= IrqStatusCplWidth,
                      "Cfg.NumQueues must be 1..8")
  `JICE_STATIC_ASSERT(AddrWidthRange_A, AddrWidth >= 32 && AddrWidth <= 64,
                      "AddrWidth must be 32..64")
  // CONFIG register fields
  `JICE_STATIC_ASSERT(NumContextsRange_A, Cfg.NumContexts >= 1 && Cfg.NumContexts <= 256,
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(GhashLanesRange_A, Cfg.GhashLanes >= 1 && Cfg.GhashLanes <= 8,
                      "Cfg.GhashLanes must be 1..8")
  // The scheduler's ring size range is the map's
  `JICE_STATIC_ASSERT(RingSizeRange_A,
                      MinRingLog2 == QRingSizeLog2Min && MaxRingLog2 == QRingSizeLog2Max,
                      "ring size range differs from the map")

  localparam logic [5:0] QueueSlot0 = 6'(QueueBase >> QueueStrideLog2);

  // CONFIG: the configuration this engine is built with
  localparam logic [31:0] ConfigValue = 32'(
      (Cfg.NumQueues << ConfigQueuesLsb) | ((Cfg.NumContexts - 1) << ConfigContextsLsb) |
      (Cfg.GhashLanes << ConfigLanesLsb) | (((Cfg.DataWidth == 128) ? 1 : 0) << ConfigData128Lsb) |
      ((Cfg.AesUnrolled ? 1 : 0) << ConfigUnrolledLsb) |
      (int'(Cfg.AesKeySizes) << ConfigKeysizesLsb));

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,  // no access, or an access completing in its first cycle
    APB_WAIT = 2'd1,  // request sent across, waiting for the response
    APB_DONE = 2'd2   // response held in rdata_q, PREADY high
  } apb_state_e;

  // ---------------------------------------------------------------------------------------------
  // Register storage (APB domain)
  // ---------------------------------------------------------------------------------------------
  apb_state_e state_d;
  apb_state_e state_q;
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;
  logic rsp_err_d;  // the core refused the write: PSLVERR with PREADY in APB_DONE
  logic rsp_err_q;
  logic ctrl_en_d;
  logic ctrl_en_q;
  logic [31:0] pn_thresh_d;
  logic [31:0] pn_thresh_q;
  logic [31:0] xpn_thresh_lo_d;
  logic [31:0] xpn_thresh_lo_q;
  logic [31:0] xpn_thresh_hi_d;
  logic [31:0] xpn_thresh_hi_q;
  logic [7:0]  la_share_d;
  logic [7:0]  la_share_q;

  logic                 q_en_d       [NumQueues];
  logic                 q_en_q       [NumQueues];
  logic [3:0]           q_weight_d   [NumQueues];
  logic [3:0]           q_weight_q   [NumQueues];
  logic [3:0]           q_rsize_d    [NumQueues];
  logic [3:0]           q_rsize_q    [NumQueues];
  logic [31:0]          q_dbase_lo_d [NumQueues];
  logic [31:0]          q_dbase_lo_q [NumQueues];
  logic [31:0]          q_dbase_hi_d [NumQueues];
  logic [31:0]          q_dbase_hi_q [NumQueues];
  logic [31:0]          q_cbase_lo_d [NumQueues];
  logic [31:0]          q_cbase_lo_q [NumQueues];
  logic [31:0]          q_cbase_hi_d [NumQueues];
  logic [31:0]          q_cbase_hi_q [NumQueues];
  logic [IdxWidth-1:0]  q_prod_d     [NumQueues];
  logic [IdxWidth-1:0]  q_prod_q     [NumQueues];
  logic [31:0]          q_coal_d     [NumQueues];
  logic [31:0]          q_coal_q     [NumQueues];
  logic [2:0]           q_prot_d     [NumQueues];
  logic [2:0]           q_prot_q     [NumQueues];

  // Interrupt status, enable and captures (jice_regs_irq)
  logic [IrqBits-1:0]   irq_status;
  logic [IrqBits-1:0]   irq_enable;
  logic [31:0]          err_info;
  logic [IdxWidth-1:0]  err_idx;
  logic [31:0]          pn_ctx;
  logic [IrqBits-1:0]   irq_w1c;
  logic                 irq_enable_wr;

  // ---------------------------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------------------------
  logic                   access;
  logic [5:0]             qslot;
  logic                   in_queue;
  logic [QueueWidth-1:0]  qsel;
  logic [QueueOffsWidth-1:0] qoffs;
  logic                   dec_hit;       // mapped register
  logic                   dec_ro;        // read-only register
  logic                   dec_ring;      // ring register: writable only while the queue is disabled
  logic                   dec_rsize;     // Q_RING_SIZE: value checked
  logic                   dec_core_wr;   // a write crosses to the core domain
  logic                   dec_core_rd;   // a read crosses to the core domain
  logic                   dec_secure;    // secure-only register (of the map, or of a secure queue)
  logic                   prot_err;      // a non-secure access to it that completes here
  jice_regs_op_e          dec_op;
  logic [31:0]            dec_wdata;     // write value masked to the register's fields
  logic [31:0]            local_rdata;
  logic                   rsize_legal;
  logic                   acc_err;
  logic                   needs_core;

  assign access   = psel_i && penable_i;
  assign qslot    = paddr_i[ApbAddrWidth-1:QueueStrideLog2];
  assign in_queue = (qslot >= QueueSlot0) && (qslot < QueueSlot0 + 6'(NumQueues));
  assign qsel     = QueueWidth'(qslot - QueueSlot0);
  assign qoffs    = paddr_i[QueueOffsWidth-1:0];
  assign rsize_legal = (pwdata_i[3:0] >= 4'(QRingSizeLog2Min)) &&
                       (pwdata_i[3:0] <= 4'(QRingSizeLog2Max));

  // Global registers
  always_comb begin
    dec_hit     = 1'b0;
    dec_ro      = 1'b0;
    dec_ring    = 1'b0;
    dec_rsize   = 1'b0;
    dec_core_wr = 1'b0;
    dec_core_rd = 1'b0;
    dec_secure  = 1'b0;
    dec_op      = CDC_CTRL_WR;
    dec_wdata   = '0;
    local_rdata = '0;
    if (paddr_i[1:0] != 2'b00) begin
      // unaligned: unmapped
    end else if (paddr_i < QueueBase) begin
      // Secure-only registers of the map (RegXSecure of the generated map package)
      unique case (paddr_i)
        RegCtrl:           dec_secure = RegCtrlSecure;
        RegIrqStatus:      dec_secure = RegIrqStatusSecure;
        RegIrqEnable:      dec_secure = RegIrqEnableSecure;
        RegErrInfo:        dec_secure = RegErrInfoSecure;
        RegErrIdx:         dec_secure = RegErrIdxSecure;
        RegInlPnThresh:    dec_secure = RegInlPnThreshSecure;
        RegInlPnCtx:       dec_secure = RegInlPnCtxSecure;
        RegInlXpnThreshLo: dec_secure = RegInlXpnThreshLoSecure;
        RegInlXpnThreshHi: dec_secure = RegInlXpnThreshHiSecure;
        RegCtxEccCorr:     dec_secure = RegCtxEccCorrSecure;
        RegCtxEccErr:      dec_secure = RegCtxEccErrSecure;
        RegInlLaShare:     dec_secure = RegInlLaShareSecure;
        default:           dec_secure = 1'b0;
      endcase
      unique case (paddr_i)
        RegId: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = IdIdReset;
        end
        RegVersion: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = VersionVersionReset;
        end
        RegConfig: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = ConfigValue;
        end
        RegCtrl: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_CTRL_WR;
          dec_wdata   = {31'b0, pwdata_i[0]};
          local_rdata = {31'b0, ctrl_en_q};
        end
        RegStatus: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_STATUS_RD;
        end
        RegIrqStatus: begin
          // W1C; the CPL bits written 1 restart the coalescing of their queues (core domain)
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_IRQ_W1C;
          dec_wdata   = 32'(pwdata_i[IrqBits-1:0]);
          local_rdata = 32'(irq_status);
        end
        RegIrqEnable: begin
          dec_hit     = 1'b1;
          local_rdata = 32'(irq_enable);
        end
        RegErrInfo: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = err_info;
        end
        RegErrIdx: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = 32'(err_idx);
        end
        RegInlLaShare: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_LA_SHARE_WR;
          dec_wdata   = 32'(pwdata_i[InlLaShareNLsb+:InlLaShareNWidth]) << InlLaShareNLsb;
          local_rdata = 32'(la_share_q) << InlLaShareNLsb;
        end
        RegInlPnThresh: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_PN_THRESH_WR;
          dec_wdata   = pwdata_i;
          local_rdata = pn_thresh_q;
        end
        RegInlPnCtx: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          local_rdata = pn_ctx;
        end
        RegInlXpnThreshLo: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_XPN_THRESH_LO_WR;
          dec_wdata   = pwdata_i;
          local_rdata = xpn_thresh_lo_q;
        end
        RegInlXpnThreshHi: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_XPN_THRESH_HI_WR;
          dec_wdata   = pwdata_i;
          local_rdata = xpn_thresh_hi_q;
        end
        RegInlProtected: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_INL_PROT_RD;
        end
        RegInlValidated: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_INL_VAL_RD;
        end
        RegInlIcvFail: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_INL_ICV_RD;
        end
        RegInlReplayFail: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_INL_REPLAY_RD;
        end
        RegInlErr: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_INL_ERR_RD;
        end
        RegBusStale: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_STALE_RD;
        end
        RegCtxEccCorr: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_ECC_CORR_RD;
        end
        RegCtxEccErr: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_ECC_ERR_RD;
        end
        default: ;
      endcase
    end else if (in_queue) begin
      // Every register of a secure queue, and Q_PROT of every queue
      dec_secure = !q_prot_q[qsel][1] || ((qoffs == RegQProt) && RegQProtSecure);
      unique case (qoffs)
        RegQCtrl: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_QCTRL_WR;
          // FLUSH acts only in a write that leaves ENABLE at 0
          dec_wdata   = {20'b0, pwdata_i[QCtrlWeightLsb+:4], 6'b0,
                         pwdata_i[QCtrlFlushLsb] && !pwdata_i[QCtrlEnableLsb],
                         pwdata_i[QCtrlEnableLsb]};
          local_rdata = {20'b0, q_weight_q[qsel], 7'b0, q_en_q[qsel]};
        end
        RegQStatus: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_QSTATUS_RD;
        end
        RegQRingSize: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_rsize   = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_RSIZE_WR;
          dec_wdata   = {28'b0, pwdata_i[3:0]};
          local_rdata = {28'b0, q_rsize_q[qsel]};
        end
        RegQDbaseLo: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_DBASE_LO_WR;
          dec_wdata   = pwdata_i & DbaseLoMask;
          local_rdata = q_dbase_lo_q[qsel];
        end
        RegQDbaseHi: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_DBASE_HI_WR;
          dec_wdata   = pwdata_i & BaseHiMask;
          local_rdata = q_dbase_hi_q[qsel];
        end
        RegQCbaseLo: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_CBASE_LO_WR;
          dec_wdata   = pwdata_i & CbaseLoMask;
          local_rdata = q_cbase_lo_q[qsel];
        end
        RegQCbaseHi: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_CBASE_HI_WR;
          dec_wdata   = pwdata_i & BaseHiMask;
          local_rdata = q_cbase_hi_q[qsel];
        end
        RegQProd: begin
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_PROD_WR;
          dec_wdata   = {16'b0, pwdata_i[IdxWidth-1:0]};
          local_rdata = 32'(q_prod_q[qsel]);
        end
        RegQCons: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_QCONS_RD;
        end
        RegQCpl: begin
          dec_hit     = 1'b1;
          dec_ro      = 1'b1;
          dec_core_rd = 1'b1;
          dec_op      = CDC_QCPL_RD;
        end
        RegQCoal: begin
          // may be written while the queue is enabled
          dec_hit     = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_QCOAL_WR;
          dec_wdata   = pwdata_i;
          local_rdata = q_coal_q[qsel];
        end
        RegQProt: begin
          dec_hit     = 1'b1;
          dec_ring    = 1'b1;
          dec_core_wr = 1'b1;
          dec_op      = CDC_QPROT_WR;
          dec_wdata   = {29'b0, pwdata_i[2:0]};
          local_rdata = {29'b0, q_prot_q[qsel]};
        end
        default: ;
      endcase
    end
  end

  // PSLVERR: unmapped; on writes also read-only, partial strobes, a ring register of an enabled
  // queue, or an illegal ring size; a non-secure access to a secure-only register that does not
  // cross (one that crosses is checked in the core domain)
  always_comb begin
    if (pwrite_i) begin
      prot_err = Cfg.SecureRegs && pprot_i[1] && dec_secure && !dec_core_wr;
      acc_err  = !dec_hit || dec_ro || (pstrb_i != 4'hF) || (dec_ring && q_en_q[qsel]) ||
                 (dec_rsize && !rsize_legal) || prot_err;
      needs_core = !acc_err && dec_core_wr;
    end else begin
      prot_err   = Cfg.SecureRegs && pprot_i[1] && dec_secure && !dec_core_rd;
      acc_err    = !dec_hit || prot_err;
      needs_core = !acc_err && dec_core_rd;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Access state machine and crossing requests
  // ---------------------------------------------------------------------------------------------
  logic start_core;   // request accepted by the crossing
  logic local_wr;     // write completing in the APB domain only
  logic req_wr;       // write whose request leaves for the core domain
  logic core_wr;      // write accepted by the core domain: its APB copy is updated
  logic live_q;       // out of reset since the last cycle: accesses are served
  logic refused;      // an access during or just after a reset: PSLVERR, nothing changes

  assign refused     = (state_q == APB_IDLE) && access && !live_q;
  assign req_valid_o = (state_q == APB_IDLE) && access && needs_core && live_q;
  assign req_o.op    = dec_op;
  assign req_o.qid   = qsel;
  assign req_o.nonsecure = pprot_i[1];
  assign req_o.data  = dec_wdata;
  assign start_core  = req_valid_o && req_ready_i;
  assign local_wr    = (state_q == APB_IDLE) && access && pwrite_i && !acc_err && !dec_core_wr &&
                       live_q;
  assign req_wr      = start_core && pwrite_i;
  // The access's address and data are held by the master until PREADY, so the decode of the
  // waiting access still names the register when its response arrives
  assign core_wr     = (state_q == APB_WAIT) && rsp_valid_i && pwrite_i && !rsp_i.err;
  assign rsp_ready_o = 1'b1;
  assign evt_ready_o = 1'b1;

  always_comb begin
    state_d   = state_q;
    rdata_d   = rdata_q;
    rsp_err_d = rsp_err_q;
    unique case (state_q)
      APB_IDLE: begin
        if (start_core) begin
          state_d = APB_WAIT;
        end
      end
      APB_WAIT: begin
        if (rsp_valid_i) begin
          state_d   = APB_DONE;
          rdata_d   = pwrite_i ? 32'b0 : rsp_i.data;
          rsp_err_d = rsp_i.err;
        end
      end
      APB_DONE: begin
        state_d = APB_IDLE;
      end
      default: state_d = APB_IDLE;
    endcase
  end

  assign pready_o  = ((state_q == APB_IDLE) && access && !needs_core) || refused ||
                     (state_q == APB_DONE);
  assign pslverr_o = ((state_q == APB_IDLE) && access && acc_err) || refused ||
                     ((state_q == APB_DONE) && rsp_err_q);
  assign prdata_o  = (state_q == APB_DONE) ? rdata_q :
                     ((state_q == APB_IDLE) && access && !pwrite_i && !acc_err && live_q) ?
                     local_rdata : 32'b0;

  // ---------------------------------------------------------------------------------------------
  // APB-domain copies of the core-domain configuration
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ctrl_en_d   = ctrl_en_q;
    pn_thresh_d     = pn_thresh_q;
    xpn_thresh_lo_d = xpn_thresh_lo_q;
    xpn_thresh_hi_d = xpn_thresh_hi_q;
    la_share_d      = la_share_q;
    if (core_wr && (dec_op == CDC_CTRL_WR)) begin
      ctrl_en_d = dec_wdata[0];
    end
    if (core_wr && (dec_op == CDC_PN_THRESH_WR)) begin
      pn_thresh_d = dec_wdata;
    end
    if (core_wr && (dec_op == CDC_XPN_THRESH_LO_WR)) begin
      xpn_thresh_lo_d = dec_wdata;
    end
    if (core_wr && (dec_op == CDC_XPN_THRESH_HI_WR)) begin
      xpn_thresh_hi_d = dec_wdata;
    end
    if (core_wr && (dec_op == CDC_LA_SHARE_WR)) begin
      la_share_d = dec_wdata[InlLaShareNLsb+:InlLaShareNWidth];
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      q_en_d[q]       = q_en_q[q];
      q_weight_d[q]   = q_weight_q[q];
      q_rsize_d[q]    = q_rsize_q[q];
      q_dbase_lo_d[q] = q_dbase_lo_q[q];
      q_dbase_hi_d[q] = q_dbase_hi_q[q];
      q_cbase_lo_d[q] = q_cbase_lo_q[q];
      q_cbase_hi_d[q] = q_cbase_hi_q[q];
      q_prod_d[q]     = q_prod_q[q];
      q_coal_d[q]     = q_coal_q[q];
      q_prot_d[q]     = q_prot_q[q];
      if (core_wr && (qsel == QueueWidth'(q))) begin
        unique case (dec_op)
          CDC_QCTRL_WR: begin
            q_en_d[q]     = dec_wdata[QCtrlEnableLsb];
            q_weight_d[q] = dec_wdata[QCtrlWeightLsb+:4];
          end
          CDC_RSIZE_WR:    q_rsize_d[q]    = dec_wdata[3:0];
          CDC_DBASE_LO_WR: q_dbase_lo_d[q] = dec_wdata;
          CDC_DBASE_HI_WR: q_dbase_hi_d[q] = dec_wdata;
          CDC_CBASE_LO_WR: q_cbase_lo_d[q] = dec_wdata;
          CDC_CBASE_HI_WR: q_cbase_hi_d[q] = dec_wdata;
          CDC_PROD_WR:     q_prod_d[q]     = dec_wdata[IdxWidth-1:0];
          CDC_QCOAL_WR:    q_coal_d[q]     = dec_wdata;
          CDC_QPROT_WR:    q_prot_d[q]     = dec_wdata[2:0];
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt status, enable and captures
  // ---------------------------------------------------------------------------------------------
  // The W1C of IRQ_STATUS acts as its request leaves for the core domain, before any cause that
  // the core domain raises after the request's coalescing restart can arrive
  assign irq_w1c       = (req_wr && (dec_op == CDC_IRQ_W1C)) ? dec_wdata[IrqBits-1:0] : '0;
  assign irq_enable_wr = local_wr && (paddr_i == RegIrqEnable);

  jice_regs_irq #(
    .Cfg(Cfg)
  ) u_irq (
    .apb_clk_i   (apb_clk_i),
    .apb_rst_ni  (apb_rst_ni),
    .w1c_i       (irq_w1c),
    .enable_wr_i (irq_enable_wr),
    .enable_i    (pwdata_i[IrqBits-1:0]),
    .evt_valid_i (evt_valid_i),
    .evt_i       (evt_i),
    .irq_status_o(irq_status),
    .irq_enable_o(irq_enable),
    .err_info_o  (err_info),
    .err_idx_o   (err_idx),
    .pn_ctx_o    (pn_ctx),
    .irq_o       (irq_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      state_q     <= APB_IDLE;
      live_q      <= 1'b0;
      rdata_q     <= '0;
      rsp_err_q   <= 1'b0;
      ctrl_en_q   <= 1'b0;
      pn_thresh_q <= InlPnThreshThreshReset;
      xpn_thresh_lo_q <= InlXpnThreshLoThreshReset;
      xpn_thresh_hi_q <= InlXpnThreshHiThreshReset;
      la_share_q <= InlLaShareNReset;
    end else begin
      state_q     <= state_d;
      live_q      <= 1'b1;
      rdata_q     <= rdata_d;
      rsp_err_q   <= rsp_err_d;
      ctrl_en_q   <= ctrl_en_d;
      pn_thresh_q <= pn_thresh_d;
      xpn_thresh_lo_q <= xpn_thresh_lo_d;
      xpn_thresh_hi_q <= xpn_thresh_hi_d;
      la_share_q <= la_share_d;
    end
  end

  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        q_en_q[q]       <= 1'b0;
        q_weight_q[q]   <= '0;
        q_rsize_q[q]    <= QRingSizeLog2Reset;
        q_dbase_lo_q[q] <= '0;
        q_dbase_hi_q[q] <= '0;
        q_cbase_lo_q[q] <= '0;
        q_cbase_hi_q[q] <= '0;
        q_prod_q[q]     <= '0;
        q_coal_q[q]     <= '0;
        q_prot_q[q]     <= QProtAxprotReset;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        q_en_q[q]       <= q_en_d[q];
        q_weight_q[q]   <= q_weight_d[q];
        q_rsize_q[q]    <= q_rsize_d[q];
        q_dbase_lo_q[q] <= q_dbase_lo_d[q];
        q_dbase_hi_q[q] <= q_dbase_hi_d[q];
        q_cbase_lo_q[q] <= q_cbase_lo_d[q];
        q_cbase_hi_q[q] <= q_cbase_hi_d[q];
        q_prod_q[q]     <= q_prod_d[q];
        q_coal_q[q]     <= q_coal_d[q];
        q_prot_q[q]     <= q_prot_d[q];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // APB4: the master holds the access until PREADY
  `JICE_ASSERT(ApbHold_A, access && !pready_o |=> access && $stable(paddr_i) && $stable(pwrite_i)
                          && $stable(pwdata_i), apb_clk_i, apb_rst_ni)
  `JICE_ASSERT(ApbEnableAfterSetup_A, $rose(penable_i) |-> $past(psel_i) && psel_i, apb_clk_i,
               apb_rst_ni)
  // Crossing request held stable until taken
  `JICE_ASSERT(ReqHold_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), apb_clk_i,
               apb_rst_ni)
  // A response arrives only for an outstanding request
  `JICE_ASSERT(RspExpected_A, rsp_valid_i |-> state_q == APB_WAIT, apb_clk_i, apb_rst_ni)
  `JICE_ASSERT(StateLegal_A, state_q inside {APB_IDLE, APB_WAIT, APB_DONE}, apb_clk_i, apb_rst_ni)
  `JICE_ASSERT(ErrOnlyWithReady_A, !pslverr_o || pready_o, apb_clk_i, apb_rst_ni)
  // The core domain refuses reads only for their protection type, and a refused read returns 0
  `JICE_ASSERT(RspErrOnWrite_A, rsp_valid_i && rsp_i.err |-> pwrite_i || pprot_i[1], apb_clk_i,
               apb_rst_ni)
  `JICE_ASSERT(RspErrZero_A, rsp_valid_i && rsp_i.err |-> rsp_i.data == '0, apb_clk_i, apb_rst_ni)
  // A non-secure access to a secure-only register never changes an APB-domain register
  `JICE_ASSERT(SecureNoLocalWrite_A, local_wr |-> !(Cfg.SecureRegs && pprot_i[1] && dec_secure),
               apb_clk_i, apb_rst_ni)

endmodule : jice_regs_apb
