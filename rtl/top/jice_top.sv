// Jerez-ICE top level: multi-context AES-GCM and GMAC engine.
//
// Look-aside path: register file (APB clock domain) -> scheduler -> read DMA -> formatter ->
// crypto core (AES, GHASH, tag unit) -> write DMA -> completion. Keys enter only through the
// key-load port into the context store. The inline stream port is not built yet: its ingress
// holds s_axis_tready_o low, its egress holds m_axis_tvalid_o low, and the scheduler's
// strict-priority inline request is tied off (see doc/known-issues.rst).
// Clocks: clk_i (core, 500 MHz target) for everything but the APB side of the register file,
// apb_clk_i (100 MHz target) for APB4 and irq_o. Resets are active low, asynchronous, and are
// released synchronously inside by jice_rst_sync. Configuration: jice_cfg_pkg of the file list.
module jice_top
  import jice_cfg_pkg::*;
  import jice_pkg::*;
(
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
  output logic [StrbWidth-1:0]         m_axi_wstrb_o,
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
  input  logic [StrbWidth-1:0]         s_axis_tkeep_i,
  input  logic                         s_axis_tlast_i,
  input  logic [SidebandWidth-1:0]     s_axis_tuser_i,
  // AXI4-Stream egress to the MAC; tuser is jice_es_t on the last beat of a frame
  output logic                         m_axis_tvalid_o,
  input  logic                         m_axis_tready_i,
  output logic [DataWidth-1:0]         m_axis_tdata_o,
  output logic [StrbWidth-1:0]         m_axis_tkeep_o,
  output logic                         m_axis_tlast_o,
  output logic [EgressStatusWidth-1:0] m_axis_tuser_o,
  // Key-load port from the HSM (core clock domain)
  input  logic                         kl_req_valid_i,
  output logic                         kl_req_ready_o,
  input  logic [1:0]                   kl_req_op_i,
  input  logic [7:0]                   kl_req_ctx_i,
  input  logic [1:0]                   kl_req_key_size_i,
  input  logic [255:0]                 kl_req_key_i,
  output logic                         kl_rsp_valid_o,
  input  logic                         kl_rsp_ready_i,
  output logic [1:0]                   kl_rsp_op_o,
  output logic [7:0]                   kl_rsp_ctx_o,
  output logic [1:0]                   kl_rsp_status_o
);

  `include "jice_assert.svh"

  // Bus attributes of every AXI4 transaction: normal non-cacheable bufferable, unprivileged
  // non-secure data access, no exclusive access, no QoS
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b010;

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------
  logic core_rst_n;
  logic apb_rst_n;

  jice_rst_sync u_core_rst_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (core_rst_n)
  );

  jice_rst_sync u_apb_rst_sync (
    .clk_i    (apb_clk_i),
    .rst_ni   (apb_rst_ni),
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
  jice_qstat_t         qstat [NumQueues];

  // Completion events (write DMA -> scheduler, register file)
  logic                cpl_evt_valid;
  jice_cpl_evt_t       cpl_evt;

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
  logic [CtxIdxWidth-1:0] ctx_busy_query;
  logic                   ctx_busy;

  // Formatter -> crypto core
  logic                item_valid;
  logic                item_ready;
  jice_item_t          item;
  jice_aes_op_t        aes_op;
  logic                hpow_valid;
  logic                hpow_ready;
  jice_hpow_t          hpow;
  logic                ivh_valid;
  logic                ivh_ready;
  jice_ghlend_t        ivh;
  logic                ivh_res_valid;
  logic [127:0]        ivh_res;

  // Context store (H-power unit) <-> crypto core
  logic                hk_aes_valid;
  logic                hk_aes_ready;
  jice_aeslend_t       hk_aes;
  logic                hk_aes_res_valid;
  logic [127:0]        hk_aes_res;
  logic                hk_mul_valid;
  logic                hk_mul_ready;
  jice_ghlend_t        hk_mul;
  logic                hk_mul_res_valid;
  logic [127:0]        hk_mul_res;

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

  // Idle flags
  logic                sched_idle;
  logic                rdma_idle;
  logic                fmt_idle;
  logic                core_idle;
  logic                wdma_idle;
  logic                engine_idle;

  assign engine_idle = sched_idle && rdma_idle && fmt_idle && core_idle && wdma_idle;

  // ---------------------------------------------------------------------------------------------
  // Register file (APB clock domain, crossing inside)
  // ---------------------------------------------------------------------------------------------
  jice_regs u_regs (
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
    .qstat_i        (qstat),
    .cpl_evt_valid_i(cpl_evt_valid),
    .cpl_evt_i      (cpl_evt),
    .core_idle_i    (engine_idle),
    .kl_busy_i      (kl_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue scheduler
  // ---------------------------------------------------------------------------------------------
  jice_sched u_sched (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .global_enable_i(global_enable),
    .qcfg_i         (qcfg),
    .qprod_i        (qprod),
    .qflush_i       (qflush),
    .qstat_o        (qstat),
    .inl_req_i      (1'b0),
    /* verilator lint_off PINCONNECTEMPTY */  // the inline port is not built
    .inl_gnt_o      (),
    /* verilator lint_on PINCONNECTEMPTY */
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

  // Cuts the arbiter's combinational path from the requesters to the read DMA
  jice_spill_reg #(
    .T(jice_rd_req_t)
  ) u_rd_req_spill (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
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
  jice_rdma u_rdma (
    .clk_i       (clk_i),
    .rst_ni      (core_rst_n),
    .req_valid_i (rdma_req_valid),
    .req_ready_o (rdma_req_ready),
    .req_i       (rdma_req),
    .data_valid_o(rd_data_valid),
    .data_ready_i(rd_data_ready),
    .data_o      (rd_data),
    .ar_valid_o  (ar_valid),
    .ar_ready_i  (ar_ready),
    .ar_o        (ar),
    .r_valid_i   (r_valid),
    .r_ready_o   (r_ready),
    .r_i         (r),
    .idle_o      (rdma_idle)
  );

  // Read data in request order: descriptor and list words to the scheduler, the rest to the
  // formatter. The stream head waits for its own consumer only.
  assign rd_data_to_sched = (rd_data.client == RD_DESC) || (rd_data.client == RD_LIST);
  assign rd_data_ready    = rd_data_to_sched ? sched_rd_data_ready : fmt_rd_data_ready;

  // ---------------------------------------------------------------------------------------------
  // Job formatter
  // ---------------------------------------------------------------------------------------------
  jice_fmt u_fmt (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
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
    .ctx_busy_query_i(ctx_busy_query),
    .ctx_busy_o      (ctx_busy),
    .item_valid_o    (item_valid),
    .item_ready_i    (item_ready),
    .item_o          (item),
    .aes_op_o        (aes_op),
    .hpow_valid_o    (hpow_valid),
    .hpow_ready_i    (hpow_ready),
    .hpow_o          (hpow),
    .ivh_valid_o     (ivh_valid),
    .ivh_ready_i     (ivh_ready),
    .ivh_o           (ivh),
    .ivh_res_valid_i (ivh_res_valid),
    .ivh_res_i       (ivh_res),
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
  assign kl_req.key      = kl_req_key_i;

  assign kl_rsp_op_o     = kl_rsp.op;
  assign kl_rsp_ctx_o    = kl_rsp.ctx;
  assign kl_rsp_status_o = kl_rsp.status;

  jice_ctx u_ctx (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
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
    .ctx_busy_query_o  (ctx_busy_query),
    .ctx_busy_i        (ctx_busy),
    .hk_aes_valid_o    (hk_aes_valid),
    .hk_aes_ready_i    (hk_aes_ready),
    .hk_aes_o          (hk_aes),
    .hk_aes_res_valid_i(hk_aes_res_valid),
    .hk_aes_res_i      (hk_aes_res),
    .hk_mul_valid_o    (hk_mul_valid),
    .hk_mul_ready_i    (hk_mul_ready),
    .hk_mul_o          (hk_mul),
    .hk_mul_res_valid_i(hk_mul_res_valid),
    .hk_mul_res_i      (hk_mul_res),
    .kl_busy_o         (kl_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Crypto core: AES pipeline, GHASH, tag unit
  // ---------------------------------------------------------------------------------------------
  jice_gcm_core u_core (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .test_en_i         (test_en_i),
    .item_valid_i      (item_valid),
    .item_ready_o      (item_ready),
    .item_i            (item),
    .aes_op_i          (aes_op),
    .hpow_valid_i      (hpow_valid),
    .hpow_ready_o      (hpow_ready),
    .hpow_i            (hpow),
    .ivh_valid_i       (ivh_valid),
    .ivh_ready_o       (ivh_ready),
    .ivh_i             (ivh),
    .ivh_res_valid_o   (ivh_res_valid),
    .ivh_res_o         (ivh_res),
    .hk_aes_valid_i    (hk_aes_valid),
    .hk_aes_ready_o    (hk_aes_ready),
    .hk_aes_i          (hk_aes),
    .hk_aes_res_valid_o(hk_aes_res_valid),
    .hk_aes_res_o      (hk_aes_res),
    .hk_mul_valid_i    (hk_mul_valid),
    .hk_mul_ready_o    (hk_mul_ready),
    .hk_mul_i          (hk_mul),
    .hk_mul_res_valid_o(hk_mul_res_valid),
    .hk_mul_res_o      (hk_mul_res),
    .oblk_valid_o      (oblk_valid),
    .oblk_ready_i      (oblk_ready),
    .oblk_o            (oblk),
    .jres_valid_o      (jres_valid),
    .jres_ready_i      (jres_ready),
    .jres_o            (jres),
    .idle_o            (core_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Write DMA
  // ---------------------------------------------------------------------------------------------
  jice_wdma u_wdma (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .wjob_valid_i   (wjob_valid),
    .wjob_ready_o   (wjob_ready),
    .wjob_i         (wjob),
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
    .aw_valid_o     (aw_valid),
    .aw_ready_i     (aw_ready),
    .aw_o           (aw),
    .w_valid_o      (w_valid),
    .w_ready_i      (w_ready),
    .w_o            (w),
    .b_valid_i      (b_valid),
    .b_ready_o      (b_ready),
    .b_i            (b),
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
  assign m_axi_awprot_o  = AxiProt;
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
  assign m_axi_arprot_o  = AxiProt;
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
  // Inline stream port: not built. Ingress never accepts a beat; egress never presents one.
  // ---------------------------------------------------------------------------------------------
  assign s_axis_tready_o = 1'b0;
  assign m_axis_tvalid_o = 1'b0;
  assign m_axis_tdata_o  = '0;
  assign m_axis_tkeep_o  = '0;
  assign m_axis_tlast_o  = 1'b0;
  assign m_axis_tuser_o  = '0;

  logic unused_inline;
  assign unused_inline = ^{s_axis_tvalid_i, s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i,
                           s_axis_tuser_i, m_axis_tready_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(
    RdDataRouted_A,
    rd_data_valid |-> (rd_data.client inside {RD_DESC, RD_LIST, RD_IV, RD_AAD, RD_TEXT, RD_TAG}),
    clk_i, core_rst_n)

endmodule : jice_top
