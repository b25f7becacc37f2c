// Jerez-ICE top level: multi-context AES-GCM and GMAC engine.
//
// Look-aside path: register file (APB clock domain) -> scheduler -> read DMA -> formatter ->
// crypto core (AES, GHASH, tag unit) -> write DMA -> completion. Keys enter only through the
// key-load port into the context store. Inline path: AXI4-Stream ingress -> inline port
// (jice_inl: frame start and end in the context store, items into the crypto core ahead of the
// look-aside items) -> AXI4-Stream egress; the inline port's registers are in the register file.
// Clocks: clk_i (core, 500 MHz target) for everything but the APB side of the register file,
// apb_clk_i (100 MHz target) for APB4 and irq_o. Resets are active low and asynchronous; either
// one resets the whole block, released synchronously in each domain by jice_rst_sync.
// Configuration: the parameter Cfg sizes the AXI4 and stream data ports and is passed to every
// unit; each field is checked against the legal range of the architecture specification.
// Latency: targets of the specification: first inline egress beat at most 72 cycles after the
// first ingress beat (AES-256), ICV within 16 cycles of the last payload beat.
// Handshakes: valid/ready on every AXI4 and AXI4-Stream channel and on the key-load request and
// response; APB4 with pready_o and pslverr_o; irq_o is a level.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_top
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg)
) (
  // Core clock and reset
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // APB clock and reset
  input  logic                         apb_clk_i,
  input  logic                         apb_rst_ni,
  // Design for test: forces clock gates open and bypasses the reset synchronizers
  input  logic                         test_en_i,
  // APB4 slave
  input  logic                         psel_i,
  input  logic                         penable_i,
  input  logic                         pwrite_i,
  input  logic [11:0]                  paddr_i,
  input  logic [31:0]                  pwdata_i,
  input  logic [3:0]                   pstrb_i,
  input  logic [2:0]                   pprot_i,
  output logic [31:0]                  prdata_o,
  output logic                         pready_o,
  output logic                         pslverr_o,
  // Interrupt, level, APB clock domain
  output logic                         irq_o,
  // AXI4 master: write address
  output logic [IdWidth-1:0]           m_axi_awid_o,
  output logic [AddrWidth-1:0]         m_axi_awaddr_o,
  output logic [7:0]                   m_axi_awlen_o,
  output logic [2:0]                   m_axi_awsize_o,
  output logic [1:0]                   m_axi_awburst_o,
  output logic                         m_axi_awlock_o,
  output logic [3:0]                   m_axi_awcache_o,
  output logic [2:0]                   m_axi_awprot_o,
  output logic [3:0]                   m_axi_awqos_o,
  output logic                         m_axi_awvalid_o,
  input  logic                         m_axi_awready_i,
  // AXI4 master: write data
  output logic [DataWidth-1:0]         m_axi_wdata_o,
  output logic [DataBytes-1:0]         m_axi_wstrb_o,
  output logic                         m_axi_wlast_o,
  output logic                         m_axi_wvalid_o,
  input  logic                         m_axi_wready_i,
  // AXI4 master: write response
  input  logic [IdWidth-1:0]           m_axi_bid_i,
  input  logic [1:0]                   m_axi_bresp_i,
  input  logic                         m_axi_bvalid_i,
  output logic                         m_axi_bready_o,
  // AXI4 master: read address
  output logic [IdWidth-1:0]           m_axi_arid_o,
  output logic [AddrWidth-1:0]         m_axi_araddr_o,
  output logic [7:0]                   m_axi_arlen_o,
  output logic [2:0]                   m_axi_arsize_o,
  output logic [1:0]                   m_axi_arburst_o,
  output logic                         m_axi_arlock_o,
  output logic [3:0]                   m_axi_arcache_o,
  output logic [2:0]                   m_axi_arprot_o,
  output logic [3:0]                   m_axi_arqos_o,
  output logic                         m_axi_arvalid_o,
  input  logic                         m_axi_arready_i,
  // AXI4 master: read data
  input  logic [IdWidth-1:0]           m_axi_rid_i,
  input  logic [DataWidth-1:0]         m_axi_rdata_i,
  input  logic [1:0]                   m_axi_rresp_i,
  input  logic                         m_axi_rlast_i,
  input  logic                         m_axi_rvalid_i,
  output logic                         m_axi_rready_o,
  // AXI4-Stream ingress from the MAC; tuser is jice_sb_t on the first beat of a frame
  input  logic                         s_axis_tvalid_i,
  output logic                         s_axis_tready_o,
  input  logic [DataWidth-1:0]         s_axis_tdata_i,
  input  logic [DataBytes-1:0]         s_axis_tkeep_i,
  input  logic                         s_axis_tlast_i,
  input  logic [SidebandWidth-1:0]     s_axis_tuser_i,
  // AXI4-Stream egress to the MAC; tuser is jice_es_t on the last beat of a frame
  output logic                         m_axis_tvalid_o,
  input  logic                         m_axis_tready_i,
  output logic [DataWidth-1:0]         m_axis_tdata_o,
  output logic [DataBytes-1:0]         m_axis_tkeep_o,
  output logic                         m_axis_tlast_o,
  output logic [EgressStatusWidth-1:0] m_axis_tuser_o,
  // Key-load port from the HSM (core clock domain)
  input  logic                         kl_req_valid_i,
  output logic                         kl_req_ready_o,
  input  logic [2:0]                   kl_req_op_i,
  input  logic [7:0]                   kl_req_ctx_i,
  input  logic [1:0]                   kl_req_key_size_i,
  input  logic [255:0]                 kl_req_key_i,
  input  logic                         kl_req_xpn_i,
  input  logic [63:0]                  kl_req_sci_i,
  input  logic [31:0]                  kl_req_ssci_i,
  input  logic [95:0]                  kl_req_salt_i,
  input  logic [31:0]                  kl_req_replay_window_i,
  input  logic [63:0]                  kl_req_next_pn_i,
  input  logic [PolicyWidth-1:0]       kl_req_policy_i,
  output logic                         kl_rsp_valid_o,
  input  logic                         kl_rsp_ready_i,
  output logic [2:0]                   kl_rsp_op_o,
  output logic [7:0]                   kl_rsp_ctx_o,
  output logic [2:0]                   kl_rsp_status_o,
  // PN operations: the context's suite and PN state (65 bits: past the suite's last PN)
  output logic                         kl_rsp_xpn_o,
  output logic [64:0]                  kl_rsp_tx_next_pn_o,
  output logic [64:0]                  kl_rsp_rx_lowest_pn_o
);

  // The ports use no configuration-dependent type, so the shared stream types of this
  // configuration are declared here (in the body, where Verible can still parse the file)
  `JICE_CFG_TYPEDEFS(Cfg)

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg);

  // ---------------------------------------------------------------------------------------------
  // Configuration ranges (architecture specification, "Configuration parameters"). AesUnrolled
  // is one bit, so both values are legal; the units check the restrictions of their own.
  // ---------------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(CfgDataWidth_A, Cfg.DataWidth inside {64, 128},
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(CfgNumQueues_A, Cfg.NumQueues >= 1 && Cfg.NumQueues <= 8,
                      "Cfg.NumQueues must be 1..8")
  `JICE_STATIC_ASSERT(CfgNumContexts_A, Cfg.NumContexts >= 1 && Cfg.NumContexts <= 256,
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(CfgPrefetchDepth_A, Cfg.PrefetchDepth inside {1, 2, 4},
                      "Cfg.PrefetchDepth must be 1, 2 or 4")
  `JICE_STATIC_ASSERT(CfgMaxJobs_A, Cfg.MaxJobs inside {4, 8, 16, 32},
                      "Cfg.MaxJobs must be a power of two, 4..32")
  `JICE_STATIC_ASSERT(CfgMaxReadBursts_A, Cfg.MaxReadBursts >= 1 && Cfg.MaxReadBursts <= 16,
                      "Cfg.MaxReadBursts must be 1..16")
  `JICE_STATIC_ASSERT(CfgRobBeats_A, Cfg.RobBeats inside {16, 32, 64, 128, 256},
                      "Cfg.RobBeats must be a power of two, 16..256")
  `JICE_STATIC_ASSERT(CfgAesKeySizes_A, Cfg.AesKeySizes != 3'b000,
                      "Cfg.AesKeySizes must enable at least one key size")
  `JICE_STATIC_ASSERT(CfgGhashLanes_A, Cfg.GhashLanes >= 1 && Cfg.GhashLanes <= 8,
                      "Cfg.GhashLanes must be 1..8")
  `JICE_STATIC_ASSERT(CfgGhashMulStages_A,
                      Cfg.GhashMulStages >= 1 && Cfg.GhashMulStages <= Cfg.GhashLanes,
                      "Cfg.GhashMulStages must be 1..Cfg.GhashLanes")
  `JICE_STATIC_ASSERT(CfgInlFrameBytes_A, Cfg.InlFrameBytes >= 64 && Cfg.InlFrameBytes <= 16383,
                      "Cfg.InlFrameBytes must be 64..16383")
  // Read IDs are burst slots 0..MaxReadBursts-1
  `JICE_STATIC_ASSERT(CfgReadIds_A, Cfg.MaxReadBursts <= (1 << IdWidth),
                      "Cfg.MaxReadBursts must not exceed the 2^IdWidth AXI4 IDs")

  // Bus attributes of every AXI4 transaction: normal non-cacheable bufferable, no exclusive
  // access, no QoS; AxPROT is the Q_PROT register of the transaction's queue (reset value:
  // unprivileged non-secure data access)
  localparam logic [3:0] AxiCache = 4'b0011;

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------
  // Each domain's synchronizer takes both reset inputs: a reset of either domain resets both,
  // so the two sides of every crossing (jice_hs_cdc) and the APB and core copies of the
  // registers always reset together (integration specification, "Clocks and resets")
  logic core_rst_n;
  logic apb_rst_n;

  jice_rst_sync #(
    .NumResets(2)
  ) u_core_rst_sync (
    .clk_i    (clk_i),
    .rst_ni   ({rst_ni, apb_rst_ni}),
    .test_en_i(test_en_i),
    .rst_no   (core_rst_n)
  );

  jice_rst_sync #(
    .NumResets(2)
  ) u_apb_rst_sync (
    .clk_i    (apb_clk_i),
    .rst_ni   ({rst_ni, apb_rst_ni}),
    .test_en_i(test_en_i),
    .rst_no   (apb_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Internal streams
  // ---------------------------------------------------------------------------------------------
  // Register file <-> scheduler
  logic                global_enable;
  jice_qcfg_t          qcfg  [NumQueues];
  logic [IdxWidth-1:0] qprod [NumQueues];
  logic                qflush[NumQueues];
  logic [2:0]          qprot[NumQueues];   // AxPROT of each queue's reads and writes
  jice_qstat_t         qstat [NumQueues];

  // Completion events (write DMA -> scheduler, register file)
  logic                cpl_evt_valid;
  jice_cpl_evt_t       cpl_evt;
  logic                rec_req_valid;  // completion record write requested (write DMA)
  logic [jice_queue_width(Cfg)-1:0] rec_req_qid;

  // AXI4 responses that no burst was waiting for (DMA engines -> register file BUS_STALE)
  logic                rd_stale;
  logic                wr_stale;

  // Read requests (scheduler, formatter -> arbiter -> read DMA)
  localparam int unsigned RdReqSched = 0;
  localparam int unsigned RdReqFmt = 1;
  logic [1:0]          rdq_valid;
  logic [1:0]          rdq_ready;
  jice_rd_req_t        rdq      [2];
  logic [1:0]          rdq_last;
  logic                rd_req_valid;
  logic                rd_req_ready;
  jice_rd_req_t        rd_req;
  logic                rdma_req_valid;
  logic                rdma_req_ready;
  jice_rd_req_t        rdma_req;

  // Read data (read DMA -> scheduler or formatter)
  logic                rd_data_valid;
  logic                rd_data_ready;
  jice_rd_data_t       rd_data;
  logic                rd_data_to_sched;
  logic                sched_rd_data_ready;
  logic                fmt_rd_data_ready;

  // Scheduler -> formatter, write DMA
  logic                job_valid;
  logic                job_ready;
  jice_job_t           job;
  logic                rseg_valid;
  logic                rseg_ready;
  jice_seg_t           rseg;
  logic                wjob_valid;
  logic                wjob_ready;
  jice_wjob_t          wjob;
  logic                wseg_valid;
  logic                wseg_ready;
  jice_seg_t           wseg;

  // Formatter <-> context store
  logic                   ctx_req_valid;
  logic                   ctx_req_ready;
  logic [CtxIdxWidth-1:0] ctx_req;
  logic                   ctx_rsp_valid;
  logic                   ctx_rsp_ready;
  jice_ctx_t              ctx_rsp;
  jice_policy_t           ctx_rsp_policy;
  logic [CtxIdxWidth-1:0] ctx_busy_query;
  logic                   ctx_busy_all;
  logic [Cfg.MaxJobs-1:0] ctx_busy_tags;

  // Formatter -> crypto core
  logic                item_valid;
  logic                item_ready;
  jice_item_t          item;
  jice_aes_op_t        aes_op;
  logic                hpow_valid;
  logic                hpow_ready;
  logic [jice_job_tag_width(Cfg)-1:0] hpow_job;
  jice_hpow_t          hpow;
  logic                iv_hash_valid;
  logic                iv_hash_ready;
  jice_ghlend_t        iv_hash;
  logic                iv_hash_res_valid;
  logic [127:0]        iv_hash_res;

  // Context store (H-power unit) <-> crypto core
  logic                hkey_aes_valid;
  logic                hkey_aes_ready;
  jice_aeslend_t       hkey_aes;
  logic                hkey_aes_res_valid;
  logic [127:0]        hkey_aes_res;
  logic                hkey_aes_soon;
  logic                hkey_mul_valid;
  logic                hkey_mul_ready;
  jice_ghlend_t        hkey_mul;
  logic                hkey_mul_res_valid;
  logic [127:0]        hkey_mul_res;

  // Crypto core -> write DMA
  logic                oblk_valid;
  logic                oblk_ready;
  jice_oblk_t          oblk;
  logic                jres_valid;
  logic                jres_ready;
  jice_jres_t          jres;

  // AXI4 channels
  logic                ar_valid;
  logic                ar_ready;
  jice_axi_ax_t        ar;
  logic                r_valid;
  logic                r_ready;
  jice_axi_r_t         r;
  logic                aw_valid;
  logic                aw_ready;
  jice_axi_ax_t        aw;
  logic                w_valid;
  logic                w_ready;
  jice_axi_w_t         w;
  logic                b_valid;
  logic                b_ready;
  jice_axi_b_t         b;

  // Key-load port
  jice_kl_req_t        kl_req;
  jice_kl_rsp_t        kl_rsp;
  logic                kl_busy;
  // End of every install and zeroize (context store -> every unit holding key or H bits)
  logic                key_purge;
  // ECC events of the context store (-> register file CTX_ECC_CORR, IRQ_STATUS.CTX_ECC)
  logic [1:0]          ctx_ecc_corr;
  logic                ctx_ecc_uncorr;
  jice_ctx_ecc_err_t   ctx_ecc_err;  // where the uncorrectable word was found (CTX_ECC_ERR)

  // Idle flags
  logic                sched_idle;
  logic                rdma_idle;
  logic                fmt_idle;
  logic                core_idle;
  logic                wdma_idle;
  logic                engine_idle;
  logic                inl_idle;

  assign engine_idle = sched_idle && rdma_idle && fmt_idle && core_idle && wdma_idle && inl_idle;

  // Inline port <-> context store: frame start (context, SCI, PN, start errors) and frame end
  // (replay check of a validated frame)
  logic                inl_start_req_valid;
  logic                inl_start_req_ready;
  jice_inl_start_req_t inl_start_req;
  logic                inl_start_rsp_valid;
  logic                inl_start_rsp_ready;
  jice_inl_start_rsp_t inl_start_rsp;
  jice_ctx_t           inl_start_rsp_ctx;
  logic                inl_start_hold;  // the store takes no frame start in the next cycle
  logic                inl_gap_req;  // the core asks for a free AES input cycle before a frame
  logic                inl_end_req_valid;
  logic                inl_end_req_ready;
  jice_inl_end_req_t   inl_end_req;
  logic                inl_end_rsp_valid;
  logic                inl_end_rsp_ready;
  jice_inl_end_rsp_t   inl_end_rsp;

  // Inline port <-> crypto core
  logic                inl_item_valid;
  logic                inl_item_ready;
  jice_item_t          inl_item;
  logic                inl_item_j0;
  logic [       127:0] inl_icv;
  jice_aes_op_t        inl_aes_op;
  logic                inl_hpow_valid;
  logic                inl_hpow_ready;
  jice_hpow_t          inl_hpow;
  logic                inl_oblk_valid;
  logic                inl_oblk_ready;
  jice_oblk_t          inl_oblk;
  logic                inl_res_valid;
  logic                inl_res_ready;
  jice_jres_t          inl_res;
  logic                inl_busy;

  // Context store and inline port <-> register file
  logic [31:0]         inl_pn_thresh;
  logic [63:0]         inl_xpn_thresh;
  logic [7:0]          la_share;  // INL_LA_SHARE.N: look-aside minimum share of the core
  logic                inl_pn_event_valid;
  logic                inl_pn_event_ready;
  logic [CtxWidth-1:0] inl_pn_event_ctx;
  logic [CtxIdxWidth-1:0] ctx_pn_event_ctx;
  logic [31:0]         inl_cnt_protected;
  logic [31:0]         inl_cnt_validated;
  logic [31:0]         inl_cnt_icv_fail;
  logic [31:0]         inl_cnt_replay_fail;
  logic [31:0]         inl_cnt_err;

  // ---------------------------------------------------------------------------------------------
  // Register file (APB clock domain, crossing inside)
  // ---------------------------------------------------------------------------------------------
  jice_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .apb_clk_i      (apb_clk_i),
    .apb_rst_ni     (apb_rst_n),
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .irq_o          (irq_o),
    .global_enable_o(global_enable),
    .qcfg_o         (qcfg),
    .qprod_o        (qprod),
    .qflush_o       (qflush),
    .qprot_o        (qprot),
    .qstat_i        (qstat),
    .cpl_evt_valid_i(cpl_evt_valid),
    .cpl_evt_i      (cpl_evt),
    .core_idle_i          (engine_idle),
    .kl_busy_i            (kl_busy),
    .inl_pn_thresh_o      (inl_pn_thresh),
    .inl_xpn_thresh_o     (inl_xpn_thresh),
    .la_share_o           (la_share),
    .inl_pn_event_valid_i (inl_pn_event_valid),
    .inl_pn_event_ready_o (inl_pn_event_ready),
    .inl_pn_event_ctx_i   (inl_pn_event_ctx),
    .inl_cnt_protected_i  (inl_cnt_protected),
    .inl_cnt_validated_i  (inl_cnt_validated),
    .inl_cnt_icv_fail_i   (inl_cnt_icv_fail),
    .inl_cnt_replay_fail_i(inl_cnt_replay_fail),
    .inl_cnt_err_i        (inl_cnt_err),
    .rd_stale_i           (rd_stale),
    .wr_stale_i           (wr_stale),
    .ctx_ecc_corr_i       (ctx_ecc_corr),
    .ctx_ecc_uncorr_i     (ctx_ecc_uncorr),
    .ctx_ecc_err_i        (ctx_ecc_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue scheduler
  // ---------------------------------------------------------------------------------------------
  jice_sched #(
    .Cfg(Cfg)
  ) u_sched (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .test_en_i      (test_en_i),
    .global_enable_i(global_enable),
    .qcfg_i         (qcfg),
    .qprod_i        (qprod),
    .qflush_i       (qflush),
    .qstat_o        (qstat),
    .rd_req_valid_o (rdq_valid[RdReqSched]),
    .rd_req_ready_i (rdq_ready[RdReqSched]),
    .rd_req_o       (rdq[RdReqSched]),
    .rd_data_valid_i(rd_data_valid && rd_data_to_sched),
    .rd_data_ready_o(sched_rd_data_ready),
    .rd_data_i      (rd_data),
    .job_valid_o    (job_valid),
    .job_ready_i    (job_ready),
    .job_o          (job),
    .rseg_valid_o   (rseg_valid),
    .rseg_ready_i   (rseg_ready),
    .rseg_o         (rseg),
    .wjob_valid_o   (wjob_valid),
    .wjob_ready_i   (wjob_ready),
    .wjob_o         (wjob),
    .wseg_valid_o   (wseg_valid),
    .wseg_ready_i   (wseg_ready),
    .wseg_o         (wseg),
    .cpl_evt_valid_i(cpl_evt_valid),
    .cpl_evt_i      (cpl_evt),
    .rec_req_valid_i(rec_req_valid),
    .rec_req_qid_i  (rec_req_qid),
    .idle_o         (sched_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Read request arbitration: a stream's segments stay together (Lock until last)
  // ---------------------------------------------------------------------------------------------
  assign rdq_last[RdReqSched] = rdq[RdReqSched].last;
  assign rdq_last[RdReqFmt]   = rdq[RdReqFmt].last;

  jice_rr_arb #(
    .N   (2),
    .T   (jice_rd_req_t),
    .Lock(1'b1)
  ) u_rd_req_arb (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
    .in_valid_i (rdq_valid),
    .in_ready_o (rdq_ready),
    .in_data_i  (rdq),
    .in_last_i  (rdq_last),
    .out_valid_o(rd_req_valid),
    .out_ready_i(rd_req_ready),
    .out_data_o (rd_req),
    /* verilator lint_off PINCONNECTEMPTY */  // the grant index is not needed
    .out_idx_o  ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Cuts the arbiter's combinational path from the requesters to the read DMA (entries on clk_i
  // with enables)
  jice_spill_reg #(
    .T(jice_rd_req_t),
    .ClockGate(1'b0)
  ) u_rd_req_spill (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (rd_req_valid),
    .in_ready_o (rd_req_ready),
    .in_data_i  (rd_req),
    .out_valid_o(rdma_req_valid),
    .out_ready_i(rdma_req_ready),
    .out_data_o (rdma_req)
  );

  // ---------------------------------------------------------------------------------------------
  // Read DMA
  // ---------------------------------------------------------------------------------------------
  jice_rdma #(
    .Cfg(Cfg)
  ) u_rdma (
    .clk_i       (clk_i),
    .rst_ni      (core_rst_n),
    .test_en_i   (test_en_i),
    .req_valid_i (rdma_req_valid),
    .req_ready_o (rdma_req_ready),
    .req_i       (rdma_req),
    .qprot_i     (qprot),
    .data_valid_o(rd_data_valid),
    .data_ready_i(rd_data_ready),
    .data_o      (rd_data),
    .ar_valid_o  (ar_valid),
    .ar_ready_i  (ar_ready),
    .ar_o        (ar),
    .r_valid_i   (r_valid),
    .r_ready_o   (r_ready),
    .r_i         (r),
    .stale_rsp_o (rd_stale),
    .idle_o      (rdma_idle)
  );

  // Read data in request order: descriptor and list words to the scheduler, the rest to the
  // formatter. The stream head waits for its own consumer only.
  assign rd_data_to_sched = (rd_data.client == RD_DESC) || (rd_data.client == RD_LIST);
  assign rd_data_ready    = rd_data_to_sched ? sched_rd_data_ready : fmt_rd_data_ready;

  // ---------------------------------------------------------------------------------------------
  // Job formatter
  // ---------------------------------------------------------------------------------------------
  jice_fmt #(
    .Cfg(Cfg)
  ) u_fmt (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .test_en_i       (test_en_i),
    .key_purge_i     (key_purge),
    .job_valid_i     (job_valid),
    .job_ready_o     (job_ready),
    .job_i           (job),
    .rseg_valid_i    (rseg_valid),
    .rseg_ready_o    (rseg_ready),
    .rseg_i          (rseg),
    .rd_req_valid_o  (rdq_valid[RdReqFmt]),
    .rd_req_ready_i  (rdq_ready[RdReqFmt]),
    .rd_req_o        (rdq[RdReqFmt]),
    .rd_data_valid_i (rd_data_valid && !rd_data_to_sched),
    .rd_data_ready_o (fmt_rd_data_ready),
    .rd_data_i       (rd_data),
    .ctx_req_valid_o (ctx_req_valid),
    .ctx_req_ready_i (ctx_req_ready),
    .ctx_req_o       (ctx_req),
    .ctx_rsp_valid_i (ctx_rsp_valid),
    .ctx_rsp_ready_o (ctx_rsp_ready),
    .ctx_rsp_i       (ctx_rsp),
    .ctx_rsp_policy_i(ctx_rsp_policy),
    .ctx_busy_query_i(ctx_busy_query),
    .ctx_busy_all_i  (ctx_busy_all),
    .ctx_busy_tags_o (ctx_busy_tags),
    .item_valid_o    (item_valid),
    .item_ready_i    (item_ready),
    .item_o          (item),
    .aes_op_o        (aes_op),
    .hpow_valid_o    (hpow_valid),
    .hpow_ready_i    (hpow_ready),
    .hpow_job_o      (hpow_job),
    .hpow_o          (hpow),
    .iv_hash_valid_o     (iv_hash_valid),
    .iv_hash_ready_i     (iv_hash_ready),
    .iv_hash_o           (iv_hash),
    .iv_hash_res_valid_i (iv_hash_res_valid),
    .iv_hash_res_i       (iv_hash_res),
    .jres_done_i     (jres_valid && jres_ready),
    .jres_job_i      (jres.job),
    .idle_o          (fmt_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Context store, key-load port and H-power unit
  // ---------------------------------------------------------------------------------------------
  assign kl_req.op       = jice_kl_op_e'(kl_req_op_i);
  assign kl_req.ctx      = kl_req_ctx_i;
  assign kl_req.key_size = jice_key_size_e'(kl_req_key_size_i);
  assign kl_req.key           = kl_req_key_i;
  assign kl_req.xpn           = kl_req_xpn_i;
  assign kl_req.sci           = kl_req_sci_i;
  assign kl_req.ssci          = kl_req_ssci_i;
  assign kl_req.salt          = kl_req_salt_i;
  assign kl_req.replay_window = kl_req_replay_window_i;
  assign kl_req.next_pn       = kl_req_next_pn_i;
  assign kl_req.policy        = jice_policy_t'(kl_req_policy_i);

  assign kl_rsp_op_o           = kl_rsp.op;
  assign kl_rsp_ctx_o          = kl_rsp.ctx;
  assign kl_rsp_status_o       = kl_rsp.status;
  assign kl_rsp_xpn_o          = kl_rsp.xpn;
  assign kl_rsp_tx_next_pn_o   = kl_rsp.tx_next_pn;
  assign kl_rsp_rx_lowest_pn_o = kl_rsp.rx_lowest_pn;
  assign inl_pn_event_ctx      = CtxWidth'(ctx_pn_event_ctx);

  jice_ctx #(
    .Cfg(Cfg)
  ) u_ctx (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .test_en_i         (test_en_i),
    .kl_req_valid_i    (kl_req_valid_i),
    .kl_req_ready_o    (kl_req_ready_o),
    .kl_req_i          (kl_req),
    .kl_rsp_valid_o    (kl_rsp_valid_o),
    .kl_rsp_ready_i    (kl_rsp_ready_i),
    .kl_rsp_o          (kl_rsp),
    .ctx_req_valid_i   (ctx_req_valid),
    .ctx_req_ready_o   (ctx_req_ready),
    .ctx_req_i         (ctx_req),
    .ctx_rsp_valid_o   (ctx_rsp_valid),
    .ctx_rsp_ready_i   (ctx_rsp_ready),
    .ctx_rsp_o         (ctx_rsp),
    .ctx_rsp_policy_o  (ctx_rsp_policy),
    .ctx_busy_query_o  (ctx_busy_query),
    .ctx_busy_all_o    (ctx_busy_all),
    .ctx_busy_tags_i   (ctx_busy_tags),
    // inline port: frame start, frame end, frame results that left the crypto core
    .inl_start_req_valid_i(inl_start_req_valid),
    .inl_start_req_ready_o(inl_start_req_ready),
    .inl_start_req_i      (inl_start_req),
    .inl_start_rsp_valid_o(inl_start_rsp_valid),
    .inl_start_rsp_ready_i(inl_start_rsp_ready),
    .inl_start_rsp_o      (inl_start_rsp),
    .inl_start_rsp_ctx_o  (inl_start_rsp_ctx),
    .inl_start_hold_o     (inl_start_hold),
    .inl_end_req_valid_i  (inl_end_req_valid),
    .inl_end_req_ready_o  (inl_end_req_ready),
    .inl_end_req_i        (inl_end_req),
    .inl_end_rsp_valid_o  (inl_end_rsp_valid),
    .inl_end_rsp_ready_i  (inl_end_rsp_ready),
    .inl_end_rsp_o        (inl_end_rsp),
    .inl_res_done_i       (inl_res_valid && inl_res_ready),
    .hkey_aes_valid_o    (hkey_aes_valid),
    .hkey_aes_ready_i    (hkey_aes_ready),
    .hkey_aes_o          (hkey_aes),
    .hkey_aes_res_valid_i(hkey_aes_res_valid),
    .hkey_aes_res_i      (hkey_aes_res),
    .hkey_aes_soon_o     (hkey_aes_soon),
    .hkey_mul_valid_o    (hkey_mul_valid),
    .hkey_mul_ready_i    (hkey_mul_ready),
    .hkey_mul_o          (hkey_mul),
    .hkey_mul_res_valid_i(hkey_mul_res_valid),
    .hkey_mul_res_i      (hkey_mul_res),
    .kl_busy_o         (kl_busy),
    .pn_thresh_i       (inl_pn_thresh),
    .xpn_thresh_i      (inl_xpn_thresh),
    .pn_event_valid_o  (inl_pn_event_valid),
    .pn_event_ready_i  (inl_pn_event_ready),
    .pn_event_ctx_o    (ctx_pn_event_ctx),
    .key_purge_o       (key_purge),
    .ecc_corr_o        (ctx_ecc_corr),
    .ecc_uncorr_o      (ctx_ecc_uncorr),
    .ecc_err_o         (ctx_ecc_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Crypto core: AES pipeline, GHASH, tag unit
  // ---------------------------------------------------------------------------------------------
  jice_gcm_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .test_en_i         (test_en_i),
    .key_purge_i       (key_purge),
    .item_valid_i      (item_valid),
    .item_ready_o      (item_ready),
    .item_i            (item),
    .aes_op_i          (aes_op),
    .hpow_valid_i      (hpow_valid),
    .hpow_ready_o      (hpow_ready),
    .hpow_job_i        (hpow_job),
    .hpow_i            (hpow),
    .iv_hash_valid_i       (iv_hash_valid),
    .iv_hash_ready_o       (iv_hash_ready),
    .iv_hash_i             (iv_hash),
    .iv_hash_res_valid_o   (iv_hash_res_valid),
    .iv_hash_res_o         (iv_hash_res),
    .hkey_aes_valid_i    (hkey_aes_valid),
    .hkey_aes_ready_o    (hkey_aes_ready),
    .hkey_aes_i          (hkey_aes),
    .hkey_aes_res_valid_o(hkey_aes_res_valid),
    .hkey_aes_res_o      (hkey_aes_res),
    .hkey_aes_soon_i     (hkey_aes_soon),
    .hkey_mul_valid_i    (hkey_mul_valid),
    .hkey_mul_ready_o    (hkey_mul_ready),
    .hkey_mul_i          (hkey_mul),
    .hkey_mul_res_valid_o(hkey_mul_res_valid),
    .hkey_mul_res_o      (hkey_mul_res),
    .oblk_valid_o      (oblk_valid),
    .oblk_ready_i      (oblk_ready),
    .oblk_o            (oblk),
    .jres_valid_o      (jres_valid),
    .jres_ready_i      (jres_ready),
    .jres_o            (jres),
    // inline stream: items ahead of the look-aside items, H powers, text blocks, results
    .inl_item_valid_i  (inl_item_valid),
    .inl_item_ready_o  (inl_item_ready),
    .inl_item_i        (inl_item),
    .inl_item_j0_i     (inl_item_j0),
    .inl_icv_i         (inl_icv),
    .inl_aes_op_i      (inl_aes_op),
    .inl_hpow_valid_i  (inl_hpow_valid),
    .inl_hpow_ready_o  (inl_hpow_ready),
    .inl_hpow_i        (inl_hpow),
    .inl_oblk_valid_o  (inl_oblk_valid),
    .inl_oblk_ready_i  (inl_oblk_ready),
    .inl_oblk_o        (inl_oblk),
    .inl_res_valid_o   (inl_res_valid),
    .inl_res_ready_i   (inl_res_ready),
    .inl_res_o         (inl_res),
    .inl_busy_i        (inl_busy),
    .inl_gap_req_o     (inl_gap_req),
    .la_share_i        (la_share),
    .idle_o            (core_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Write DMA
  // ---------------------------------------------------------------------------------------------
  jice_wdma #(
    .Cfg(Cfg)
  ) u_wdma (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .test_en_i      (test_en_i),
    .wjob_valid_i   (wjob_valid),
    .wjob_ready_o   (wjob_ready),
    .wjob_i         (wjob),
    .qprot_i        (qprot),
    .seg_valid_i    (wseg_valid),
    .seg_ready_o    (wseg_ready),
    .seg_i          (wseg),
    .oblk_valid_i   (oblk_valid),
    .oblk_ready_o   (oblk_ready),
    .oblk_i         (oblk),
    .jres_valid_i   (jres_valid),
    .jres_ready_o   (jres_ready),
    .jres_i         (jres),
    .cpl_evt_valid_o(cpl_evt_valid),
    .cpl_evt_o      (cpl_evt),
    .rec_req_valid_o(rec_req_valid),
    .rec_req_qid_o  (rec_req_qid),
    .aw_valid_o     (aw_valid),
    .aw_ready_i     (aw_ready),
    .aw_o           (aw),
    .w_valid_o      (w_valid),
    .w_ready_i      (w_ready),
    .w_o            (w),
    .b_valid_i      (b_valid),
    .b_ready_o      (b_ready),
    .b_i            (b),
    .stale_rsp_o    (wr_stale),
    .idle_o         (wdma_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI4 master port
  // ---------------------------------------------------------------------------------------------
  assign m_axi_awid_o    = aw.id;
  assign m_axi_awaddr_o  = aw.addr;
  assign m_axi_awlen_o   = aw.len;
  assign m_axi_awsize_o  = aw.size;
  assign m_axi_awburst_o = aw.burst;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AxiCache;
  assign m_axi_awprot_o  = aw.prot;
  assign m_axi_awqos_o   = 4'd0;
  assign m_axi_awvalid_o = aw_valid;
  assign aw_ready        = m_axi_awready_i;

  assign m_axi_wdata_o   = w.data;
  assign m_axi_wstrb_o   = w.strb;
  assign m_axi_wlast_o   = w.last;
  assign m_axi_wvalid_o  = w_valid;
  assign w_ready         = m_axi_wready_i;

  assign b.id            = m_axi_bid_i;
  assign b.resp          = m_axi_bresp_i;
  assign b_valid         = m_axi_bvalid_i;
  assign m_axi_bready_o  = b_ready;

  assign m_axi_arid_o    = ar.id;
  assign m_axi_araddr_o  = ar.addr;
  assign m_axi_arlen_o   = ar.len;
  assign m_axi_arsize_o  = ar.size;
  assign m_axi_arburst_o = ar.burst;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = AxiCache;
  assign m_axi_arprot_o  = ar.prot;
  assign m_axi_arqos_o   = 4'd0;
  assign m_axi_arvalid_o = ar_valid;
  assign ar_ready        = m_axi_arready_i;

  assign r.id            = m_axi_rid_i;
  assign r.data          = m_axi_rdata_i;
  assign r.resp          = m_axi_rresp_i;
  assign r.last          = m_axi_rlast_i;
  assign r_valid         = m_axi_rvalid_i;
  assign m_axi_rready_o  = r_ready;

  // ---------------------------------------------------------------------------------------------
  // Inline stream port
  // ---------------------------------------------------------------------------------------------
  jice_sb_t inl_sideband;
  jice_es_t inl_egress_status;

  assign inl_sideband   = jice_sb_t'(s_axis_tuser_i);
  assign m_axis_tuser_o = inl_egress_status;

  jice_inl #(
    .Cfg(Cfg)
  ) u_inl (
    .clk_i                (clk_i),
    .rst_ni               (core_rst_n),
    .test_en_i            (test_en_i),
    .key_purge_i          (key_purge),
    .s_axis_tvalid_i      (s_axis_tvalid_i),
    .s_axis_tready_o      (s_axis_tready_o),
    .s_axis_tdata_i       (s_axis_tdata_i),
    .s_axis_tkeep_i       (s_axis_tkeep_i),
    .s_axis_tlast_i       (s_axis_tlast_i),
    .s_axis_tuser_i       (inl_sideband),
    .m_axis_tvalid_o      (m_axis_tvalid_o),
    .m_axis_tready_i      (m_axis_tready_i),
    .m_axis_tdata_o       (m_axis_tdata_o),
    .m_axis_tkeep_o       (m_axis_tkeep_o),
    .m_axis_tlast_o       (m_axis_tlast_o),
    .m_axis_tuser_o       (inl_egress_status),
    .ctx_start_req_valid_o(inl_start_req_valid),
    .ctx_start_req_ready_i(inl_start_req_ready),
    .ctx_start_req_o      (inl_start_req),
    .ctx_start_rsp_valid_i(inl_start_rsp_valid),
    .ctx_start_rsp_ready_o(inl_start_rsp_ready),
    .ctx_start_rsp_i      (inl_start_rsp),
    .ctx_start_rsp_ctx_i  (inl_start_rsp_ctx),
    .ctx_start_hold_i     (inl_start_hold),
    .ctx_end_req_valid_o  (inl_end_req_valid),
    .ctx_end_req_ready_i  (inl_end_req_ready),
    .ctx_end_req_o        (inl_end_req),
    .ctx_end_rsp_valid_i  (inl_end_rsp_valid),
    .ctx_end_rsp_ready_o  (inl_end_rsp_ready),
    .ctx_end_rsp_i        (inl_end_rsp),
    .inl_item_valid_o     (inl_item_valid),
    .inl_item_ready_i     (inl_item_ready),
    .inl_item_o           (inl_item),
    .inl_item_j0_o        (inl_item_j0),
    .inl_icv_o            (inl_icv),
    .inl_aes_op_o         (inl_aes_op),
    .inl_hpow_valid_o     (inl_hpow_valid),
    .inl_hpow_ready_i     (inl_hpow_ready),
    .inl_hpow_o           (inl_hpow),
    .inl_oblk_valid_i     (inl_oblk_valid),
    .inl_oblk_ready_o     (inl_oblk_ready),
    .inl_oblk_i           (inl_oblk),
    .inl_res_valid_i      (inl_res_valid),
    .inl_res_ready_o      (inl_res_ready),
    .inl_res_i            (inl_res),
    .inl_busy_o           (inl_busy),
    .inl_gap_req_i        (inl_gap_req),
    .cnt_protected_o      (inl_cnt_protected),
    .cnt_validated_o      (inl_cnt_validated),
    .cnt_icv_fail_o       (inl_cnt_icv_fail),
    .cnt_replay_fail_o    (inl_cnt_replay_fail),
    .cnt_err_o            (inl_cnt_err),
    .idle_o               (inl_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(
    RdDataRouted_A,
    rd_data_valid |-> (rd_data.client inside {RD_DESC, RD_LIST, RD_IV, RD_AAD, RD_TEXT, RD_TAG}),
    clk_i, core_rst_n)

endmodule : jice_top
