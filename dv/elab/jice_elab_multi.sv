// Lint and elaboration wrapper: three engines of different configurations side by side in one
// compile (zonal-gateway, body-controller and a mid-range configuration that is not shipped),
// to show that the configuration is set by parameters alone.
//
// Not a product module. All engines share the wrapper's inputs (the data inputs of a 64-bit
// engine take the low half of the 128-bit wrapper inputs); their outputs are left open, as only
// the elaboration of each engine is checked (make lint, make elab). No latency, no handshakes.
module jice_elab_multi
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  // Mid-range configuration: 128-bit, iterative AES-128 only, q = 2, L = 1, 64 contexts,
  // four queues, prefetch 2, 16 job tags, 8 read bursts, no secure-only registers (PPROT not
  // checked: the SecureRegs = 0 build)
  localparam jice_cfg_t JiceCfgMid = '{
      DataWidth: 128,
      NumQueues: 4,
      NumContexts: 64,
      PrefetchDepth: 2,
      MaxJobs: 16,
      MaxReadBursts: 8,
      RobBeats: 64,
      AesUnrolled: 1'b0,
      AesKeySizes: 3'b001,
      GhashLanes: 2,
      GhashMulStages: 1,
      InlFrameBytes: 2000,
      SecureRegs: 1'b0
  },
  localparam int unsigned NumEngines = 3,
  localparam jice_cfg_t [NumEngines-1:0] EngineCfgs = {
    JiceCfgMid, JiceCfgBodyController, JiceCfgZonalGateway
  },
  localparam int unsigned MaxDataWidth = 128  // widest legal Cfg.DataWidth
) (
  // Core and APB clocks and resets, design for test
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         apb_clk_i,
  input logic                         apb_rst_ni,
  input logic                         test_en_i,
  // APB4 slave
  input logic                         psel_i,
  input logic                         penable_i,
  input logic                         pwrite_i,
  input logic [11:0]                  paddr_i,
  input logic [31:0]                  pwdata_i,
  input logic [3:0]                   pstrb_i,
  input logic [2:0]                   pprot_i,
  // AXI4 master: inputs of every channel
  input logic                         m_axi_awready_i,
  input logic                         m_axi_wready_i,
  input logic [IdWidth-1:0]           m_axi_bid_i,
  input logic [1:0]                   m_axi_bresp_i,
  input logic                         m_axi_bvalid_i,
  input logic                         m_axi_arready_i,
  input logic [IdWidth-1:0]           m_axi_rid_i,
  input logic [MaxDataWidth-1:0]      m_axi_rdata_i,
  input logic [1:0]                   m_axi_rresp_i,
  input logic                         m_axi_rlast_i,
  input logic                         m_axi_rvalid_i,
  // AXI4-Stream ingress, egress ready
  input logic                         s_axis_tvalid_i,
  input logic [MaxDataWidth-1:0]      s_axis_tdata_i,
  input logic [MaxDataWidth/8-1:0]    s_axis_tkeep_i,
  input logic                         s_axis_tlast_i,
  input logic [SidebandWidth-1:0]     s_axis_tuser_i,
  input logic                         m_axis_tready_i,
  // Key-load port
  input logic                         kl_req_valid_i,
  input logic [2:0]                   kl_req_op_i,
  input logic [7:0]                   kl_req_ctx_i,
  input logic [1:0]                   kl_req_key_size_i,
  input logic [255:0]                 kl_req_key_i,
  input logic                         kl_req_xpn_i,
  input logic [63:0]                  kl_req_sci_i,
  input logic [31:0]                  kl_req_ssci_i,
  input logic [95:0]                  kl_req_salt_i,
  input logic [31:0]                  kl_req_replay_window_i,
  input logic [63:0]                  kl_req_next_pn_i,
  input logic [PolicyWidth-1:0]       kl_req_policy_i,
  input logic                         kl_rsp_ready_i
);

  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine
    localparam jice_cfg_t EngineCfg = EngineCfgs[e];
    localparam int unsigned DataWidth = EngineCfg.DataWidth;

    // Only elaboration is checked: the outputs stay open
    /* verilator lint_off PINCONNECTEMPTY */
    jice_top #(
      .Cfg(EngineCfg)
    ) u_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_clk_i        (apb_clk_i),
      .apb_rst_ni       (apb_rst_ni),
      .test_en_i        (test_en_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (),
      .pready_o         (),
      .pslverr_o        (),
      .irq_o            (),
      .m_axi_awid_o     (),
      .m_axi_awaddr_o   (),
      .m_axi_awlen_o    (),
      .m_axi_awsize_o   (),
      .m_axi_awburst_o  (),
      .m_axi_awlock_o   (),
      .m_axi_awcache_o  (),
      .m_axi_awprot_o   (),
      .m_axi_awqos_o    (),
      .m_axi_awvalid_o  (),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (),
      .m_axi_wstrb_o    (),
      .m_axi_wlast_o    (),
      .m_axi_wvalid_o   (),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (),
      .m_axi_arid_o     (),
      .m_axi_araddr_o   (),
      .m_axi_arlen_o    (),
      .m_axi_arsize_o   (),
      .m_axi_arburst_o  (),
      .m_axi_arlock_o   (),
      .m_axi_arcache_o  (),
      .m_axi_arprot_o   (),
      .m_axi_arqos_o    (),
      .m_axi_arvalid_o  (),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i[DataWidth-1:0]),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (),
      .s_axis_tdata_i   (s_axis_tdata_i[DataWidth-1:0]),
      .s_axis_tkeep_i   (s_axis_tkeep_i[DataWidth/8-1:0]),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .m_axis_tvalid_o  (),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (),
      .m_axis_tkeep_o   (),
      .m_axis_tlast_o   (),
      .m_axis_tuser_o   (),
      .kl_req_valid_i   (kl_req_valid_i),
      .kl_req_ready_o   (),
      .kl_req_op_i      (kl_req_op_i),
      .kl_req_ctx_i     (kl_req_ctx_i),
      .kl_req_key_size_i(kl_req_key_size_i),
      .kl_req_key_i     (kl_req_key_i),
      .kl_req_xpn_i     (kl_req_xpn_i),
      .kl_req_sci_i     (kl_req_sci_i),
      .kl_req_ssci_i    (kl_req_ssci_i),
      .kl_req_salt_i    (kl_req_salt_i),
      .kl_req_replay_window_i(kl_req_replay_window_i),
      .kl_req_next_pn_i (kl_req_next_pn_i),
      .kl_req_policy_i  (kl_req_policy_i),
      .kl_rsp_valid_o   (),
      .kl_rsp_ready_i   (kl_rsp_ready_i),
      .kl_rsp_op_o      (),
      .kl_rsp_ctx_o     (),
      .kl_rsp_status_o  (),
      .kl_rsp_xpn_o     (),
      .kl_rsp_tx_next_pn_o(),
      .kl_rsp_rx_lowest_pn_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule : jice_elab_multi
