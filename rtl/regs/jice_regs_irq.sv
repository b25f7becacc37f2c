// Interrupt status of the register file (APB clock domain): IRQ_STATUS, IRQ_ENABLE, the
// first-error capture (ERR_INFO, ERR_IDX), the first PN threshold event (INL_PN_CTX) and irq_o.
//
// Interrupt cause messages from the core domain are always accepted (evt_valid_i has no ready);
// their causes set IRQ_STATUS bits, and a cause that arrives in the same cycle as the W1C of
// its bit stays set. ERR_INFO and INL_PN_CTX take the message's information only while their
// VALID bit is clear, after the W1C of ERR or INL_PN in the same cycle, so each keeps the first
// event since its status bit was cleared. Only bits that exist in the configuration are stored:
// CPL of the built queues, ERR, AUTH, INL_PN, STALE and CTX_ECC.
// Latency: IRQ_STATUS and the captures one cycle after the message or the write; irq_o, a
// register, one cycle after IRQ_STATUS or IRQ_ENABLE changes.
`include "jice_assert.svh"
`include "jice_regs_types.svh"
module jice_regs_irq
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_regs_map_pkg::*;
  import jice_regs_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_regs_evt_t = `JICE_REGS_EVT_T(Cfg),
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg)
) (
  input  logic                apb_clk_i,
  input  logic                apb_rst_ni,
  // register writes of the APB side, in the cycle the write takes effect
  input  logic [IrqBits-1:0]  w1c_i,          // IRQ_STATUS bits written 1
  input  logic                enable_wr_i,    // IRQ_ENABLE written
  input  logic [IrqBits-1:0]  enable_i,
  // interrupt cause messages from the core domain
  input  logic                evt_valid_i,
  input  jice_regs_evt_t      evt_i,
  // register values for reads
  output logic [IrqBits-1:0]  irq_status_o,
  output logic [IrqBits-1:0]  irq_enable_o,
  output logic [31:0]         err_info_o,
  output logic [IdxWidth-1:0] err_idx_o,
  output logic [31:0]         pn_ctx_o,
  // interrupt, level
  output logic                irq_o
);

  `JICE_STATIC_ASSERT(NumQueuesRange_A, NumQueues >= 1 && NumQueues <= IrqStatusCplWidth,
                      "Cfg.NumQueues must be 1..8")

  // IRQ bits that exist in this configuration: CPL of the built queues and the global causes
  localparam logic [IrqBits-1:0] IrqImplMask = {5'b11111, IrqStatusCplWidth'((1 << NumQueues) - 1)};

  logic [IrqBits-1:0] status_d;
  logic [IrqBits-1:0] status_q;
  logic [IrqBits-1:0] enable_d;
  logic [IrqBits-1:0] enable_q;
  logic irq_d;
  logic irq_q;
  logic einfo_valid_d;
  logic einfo_valid_q;
  jice_status_e einfo_status_d;
  jice_status_e einfo_status_q;
  jice_mal_e einfo_detail_d;
  jice_mal_e einfo_detail_q;
  logic [QueueWidth-1:0] einfo_qid_d;
  logic [QueueWidth-1:0] einfo_qid_q;
  logic [IdxWidth-1:0] einfo_idx_d;
  logic [IdxWidth-1:0] einfo_idx_q;
  logic pn_valid_d;
  logic pn_valid_q;
  logic [CtxWidth-1:0] pn_ctx_d;
  logic [CtxWidth-1:0] pn_ctx_q;

  logic [IrqBits-1:0] irq_set;
  logic               einfo_keep;
  logic               pn_keep;

  // Causes of a message, at their IRQ_STATUS positions
  always_comb begin
    irq_set = '0;
    if (evt_valid_i) begin
      irq_set[IrqStatusCplLsb+:IrqStatusCplWidth] = IrqStatusCplWidth'(evt_i.cpl);
      irq_set[IrqStatusErrLsb]             = evt_i.err;
      irq_set[IrqStatusAuthLsb]            = evt_i.auth;
      irq_set[IrqStatusInlPnLsb]           = evt_i.inl_pn;
      irq_set[IrqStatusStaleLsb]           = evt_i.stale;
      irq_set[IrqStatusCtxEccLsb]          = evt_i.ctx_ecc;
    end
  end

  always_comb begin
    status_d = ((status_q & ~w1c_i) | irq_set) & IrqImplMask;
    enable_d = enable_q;
    if (enable_wr_i) begin
      enable_d = enable_i & IrqImplMask;
    end
    irq_d = |(status_q & enable_q);
  end

  // ERR_INFO holds the first error since IRQ_STATUS.ERR was last cleared
  assign einfo_keep = einfo_valid_q && !w1c_i[IrqStatusErrLsb];

  always_comb begin
    einfo_valid_d  = einfo_keep;
    einfo_status_d = einfo_status_q;
    einfo_detail_d = einfo_detail_q;
    einfo_qid_d    = einfo_qid_q;
    einfo_idx_d    = einfo_idx_q;
    if (evt_valid_i && evt_i.info_valid && !einfo_keep) begin
      einfo_valid_d  = 1'b1;
      einfo_status_d = evt_i.info_status;
      einfo_detail_d = evt_i.info_detail;
      einfo_qid_d    = evt_i.info_qid;
      einfo_idx_d    = evt_i.info_idx;
    end
  end

  // INL_PN_CTX holds the context of the first PN threshold event since INL_PN was last cleared
  assign pn_keep = pn_valid_q && !w1c_i[IrqStatusInlPnLsb];

  always_comb begin
    pn_valid_d = pn_keep;
    pn_ctx_d   = pn_ctx_q;
    if (evt_valid_i && evt_i.inl_pn && !pn_keep) begin
      pn_valid_d = 1'b1;
      pn_ctx_d   = evt_i.pn_ctx;
    end
  end

  assign irq_status_o = status_q;
  assign irq_enable_o = enable_q;
  assign err_info_o   = (32'(einfo_valid_q) << ErrInfoValidLsb) |
                        (32'(einfo_qid_q) << ErrInfoQueueLsb) |
                        (32'(einfo_detail_q) << ErrInfoDetailLsb) |
                        (32'(einfo_status_q) << ErrInfoStatusLsb);
  assign err_idx_o    = einfo_idx_q;
  assign pn_ctx_o     = (32'(pn_valid_q) << InlPnCtxValidLsb) | (32'(pn_ctx_q) << InlPnCtxCtxLsb);
  assign irq_o        = irq_q;

  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      status_q       <= '0;
      enable_q       <= '0;
      irq_q          <= 1'b0;
      einfo_valid_q  <= 1'b0;
      einfo_status_q <= ST_OK;
      einfo_detail_q <= MAL_NONE;
      einfo_qid_q    <= '0;
      einfo_idx_q    <= '0;
      pn_valid_q     <= 1'b0;
      pn_ctx_q       <= '0;
    end else begin
      status_q       <= status_d;
      enable_q       <= enable_d;
      irq_q          <= irq_d;
      einfo_valid_q  <= einfo_valid_d;
      einfo_status_q <= einfo_status_d;
      einfo_detail_q <= einfo_detail_d;
      einfo_qid_q    <= einfo_qid_d;
      einfo_idx_q    <= einfo_idx_d;
      pn_valid_q     <= pn_valid_d;
      pn_ctx_q       <= pn_ctx_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(IrqBitsBuilt_A, (status_q & ~IrqImplMask) == '0, apb_clk_i, apb_rst_ni)
  `JICE_ASSERT(EnableBitsBuilt_A, (enable_q & ~IrqImplMask) == '0, apb_clk_i, apb_rst_ni)
  // Every message carries a cause, and the error information exactly with ERR
  logic evt_any;  // the message holds at least one cause

  assign evt_any = (|evt_i.cpl) || evt_i.err || evt_i.auth || evt_i.inl_pn || evt_i.stale ||
                   evt_i.ctx_ecc;

  `JICE_ASSERT(EvtNotEmpty_A, !evt_valid_i || evt_any, apb_clk_i, apb_rst_ni)
  `JICE_ASSERT(EvtErrInfo_A, !evt_valid_i || (evt_i.err == evt_i.info_valid), apb_clk_i, apb_rst_ni)
  // No cause is lost: a cause of a message is set in IRQ_STATUS in the next cycle
  `JICE_ASSERT(CauseSet_A, evt_valid_i |=> ((status_q & $past(irq_set)) == $past(irq_set)),
               apb_clk_i, apb_rst_ni)
  // A captured context stays until INL_PN is cleared
  `JICE_ASSERT(PnCtxHeld_A, pn_valid_q && !w1c_i[IrqStatusInlPnLsb] |=> pn_valid_q && $stable
                            (pn_ctx_q), apb_clk_i, apb_rst_ni)

endmodule : jice_regs_irq
