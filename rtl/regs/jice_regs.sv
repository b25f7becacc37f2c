// Register file of Jerez-ICE: APB4 slave in the APB clock domain, configuration copies in the
// core clock domain.
//
// jice_regs_apb decodes the map and stores the APB-domain registers (interrupt status in
// jice_regs_irq); jice_regs_core holds the core-domain copies, the interrupt coalescing
// (jice_regs_coal), the BUS_STALE and CTX_ECC_CORR counters, and collects interrupt causes.
// Three jice_hs_cdc crossings join them, each carrying one word at a time: requests (APB to
// core), responses (core to APB) and interrupt cause messages (core to APB). No other signal
// crosses.
// Latency: an access that needs the core domain holds PREADY low for one request crossing, one
// core cycle and one response crossing (5 APB cycles at 100 MHz APB, 500 MHz core, measured by
// the register test); every other access completes in the first cycle of the access phase.
// irq_o follows IRQ_STATUS and IRQ_ENABLE after one APB cycle.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_regs_types.svh"
module jice_regs
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_regs_map_pkg::*;
  import jice_regs_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_regs_req_t = `JICE_REGS_REQ_T(Cfg),
  localparam type jice_regs_evt_t = `JICE_REGS_EVT_T(Cfg),
  localparam int unsigned NumQueues = Cfg.NumQueues
) (
  // clocks and resets
  input  logic                    apb_clk_i,
  input  logic                    apb_rst_ni,
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // APB4 slave (APB clock domain)
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [31:0]             pwdata_i,
  input  logic [3:0]              pstrb_i,
  input  logic [2:0]              pprot_i,
  output logic [31:0]             prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,
  // interrupt, level (APB clock domain)
  output logic                    irq_o,
  // configuration to the scheduler (core clock domain)
  output logic                    global_enable_o,
  output jice_qcfg_t              qcfg_o   [NumQueues],
  output logic [IdxWidth-1:0]     qprod_o  [NumQueues],
  output logic                    qflush_o [NumQueues],
  output logic [2:0]              qprot_o  [NumQueues],
  input  jice_qstat_t             qstat_i  [NumQueues],
  // completion events and status (core clock domain)
  input  logic                    cpl_evt_valid_i,
  input  jice_cpl_evt_t           cpl_evt_i,
  input  logic                    core_idle_i,
  input  logic                    kl_busy_i,
  // inline port: PN threshold, threshold events, frame counters (core clock domain)
  output logic [31:0]             inl_pn_thresh_o,
  output logic [63:0]             inl_xpn_thresh_o,
  // crypto core: look-aside minimum share (INL_LA_SHARE.N)
  output logic [7:0]              la_share_o,
  input  logic                    inl_pn_event_valid_i,
  output logic                    inl_pn_event_ready_o,
  input  logic [CtxWidth-1:0]     inl_pn_event_ctx_i,
  input  logic [31:0]             inl_cnt_protected_i,
  input  logic [31:0]             inl_cnt_validated_i,
  input  logic [31:0]             inl_cnt_icv_fail_i,
  input  logic [31:0]             inl_cnt_replay_fail_i,
  input  logic [31:0]             inl_cnt_err_i,
  // one pulse per AXI4 R (read DMA) or B (write DMA) response dropped (core clock domain)
  input  logic                    rd_stale_i,
  input  logic                    wr_stale_i,
  // context store: reads that corrected a code word (bit 0 key RAM, bit 1 PN RAM), reads with
  // an uncorrectable word (core clock domain)
  input  logic [1:0]              ctx_ecc_corr_i,
  input  logic                    ctx_ecc_uncorr_i,
  input  jice_ctx_ecc_err_t       ctx_ecc_err_i  // with ctx_ecc_uncorr_i: where it was found
);

  // request crossing
  logic           req_src_valid;
  logic           req_src_ready;
  jice_regs_req_t req_src_data;
  logic           req_dst_valid;
  logic           req_dst_ready;
  jice_regs_req_t req_dst_data;
  // response crossing
  logic           rsp_src_valid;
  logic           rsp_src_ready;
  jice_regs_rsp_t rsp_src_data;
  logic           rsp_dst_valid;
  logic           rsp_dst_ready;
  jice_regs_rsp_t rsp_dst_data;
  // interrupt cause crossing
  logic           evt_src_valid;
  logic           evt_src_ready;
  jice_regs_evt_t evt_src_data;
  logic           evt_dst_valid;
  logic           evt_dst_ready;
  jice_regs_evt_t evt_dst_data;

  jice_regs_apb #(
    .Cfg(Cfg)
  ) u_apb (
    .apb_clk_i  (apb_clk_i),
    .apb_rst_ni (apb_rst_ni),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .paddr_i    (paddr_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .pprot_i    (pprot_i),
    .prdata_o   (prdata_o),
    .pready_o   (pready_o),
    .pslverr_o  (pslverr_o),
    .irq_o      (irq_o),
    .req_valid_o(req_src_valid),
    .req_ready_i(req_src_ready),
    .req_o      (req_src_data),
    .rsp_valid_i(rsp_dst_valid),
    .rsp_ready_o(rsp_dst_ready),
    .rsp_i      (rsp_dst_data),
    .evt_valid_i(evt_dst_valid),
    .evt_ready_o(evt_dst_ready),
    .evt_i      (evt_dst_data)
  );

  jice_hs_cdc #(
    .T(jice_regs_req_t)
  ) u_req_cdc (
    .src_clk_i  (apb_clk_i),
    .src_rst_ni (apb_rst_ni),
    .src_valid_i(req_src_valid),
    .src_ready_o(req_src_ready),
    .src_data_i (req_src_data),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(req_dst_valid),
    .dst_ready_i(req_dst_ready),
    .dst_data_o (req_dst_data)
  );

  jice_hs_cdc #(
    .T(jice_regs_rsp_t)
  ) u_rsp_cdc (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(rsp_src_valid),
    .src_ready_o(rsp_src_ready),
    .src_data_i (rsp_src_data),
    .dst_clk_i  (apb_clk_i),
    .dst_rst_ni (apb_rst_ni),
    .dst_valid_o(rsp_dst_valid),
    .dst_ready_i(rsp_dst_ready),
    .dst_data_o (rsp_dst_data)
  );

  jice_hs_cdc #(
    .T(jice_regs_evt_t)
  ) u_evt_cdc (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(evt_src_valid),
    .src_ready_o(evt_src_ready),
    .src_data_i (evt_src_data),
    .dst_clk_i  (apb_clk_i),
    .dst_rst_ni (apb_rst_ni),
    .dst_valid_o(evt_dst_valid),
    .dst_ready_i(evt_dst_ready),
    .dst_data_o (evt_dst_data)
  );

  jice_regs_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_dst_valid),
    .req_ready_o    (req_dst_ready),
    .req_i          (req_dst_data),
    .rsp_valid_o    (rsp_src_valid),
    .rsp_ready_i    (rsp_src_ready),
    .rsp_o          (rsp_src_data),
    .evt_valid_o    (evt_src_valid),
    .evt_ready_i    (evt_src_ready),
    .evt_o          (evt_src_data),
    .global_enable_o(global_enable_o),
    .qcfg_o         (qcfg_o),
    .qprod_o        (qprod_o),
    .qflush_o       (qflush_o),
    .qprot_o        (qprot_o),
    .qstat_i        (qstat_i),
    .cpl_evt_valid_i(cpl_evt_valid_i),
    .cpl_evt_i      (cpl_evt_i),
    .core_idle_i          (core_idle_i),
    .kl_busy_i            (kl_busy_i),
    .inl_pn_thresh_o      (inl_pn_thresh_o),
    .inl_xpn_thresh_o     (inl_xpn_thresh_o),
    .la_share_o           (la_share_o),
    .inl_pn_event_valid_i (inl_pn_event_valid_i),
    .inl_pn_event_ready_o (inl_pn_event_ready_o),
    .inl_pn_event_ctx_i   (inl_pn_event_ctx_i),
    .inl_cnt_protected_i  (inl_cnt_protected_i),
    .inl_cnt_validated_i  (inl_cnt_validated_i),
    .inl_cnt_icv_fail_i   (inl_cnt_icv_fail_i),
    .inl_cnt_replay_fail_i(inl_cnt_replay_fail_i),
    .inl_cnt_err_i        (inl_cnt_err_i),
    .rd_stale_i           (rd_stale_i),
    .wr_stale_i           (wr_stale_i),
    .ctx_ecc_corr_i       (ctx_ecc_corr_i),
    .ctx_ecc_uncorr_i     (ctx_ecc_uncorr_i),
    .ctx_ecc_err_i        (ctx_ecc_err_i)
  );

  // APB4: PSLVERR is valid only in the cycle that completes an access; a core-domain response
  // arrives only while its access waits in the access phase (one word in flight per crossing)
  `JICE_ASSERT(PslverrWithReady_A, pslverr_o |-> (psel_i && penable_i && pready_o), apb_clk_i,
               apb_rst_ni)
  `JICE_ASSERT(RspForWaitingAccess_A, rsp_dst_valid |-> (psel_i && penable_i), apb_clk_i,
               apb_rst_ni)

endmodule : jice_regs
