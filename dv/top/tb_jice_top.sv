// Top-level testbench of jice_top.
//
// Core clock 500 MHz (2 ns), APB clock 100 MHz (10 ns), unrelated phases. The environment
// (jice_env_pkg) drives every port through its interfaces; the AXI4 protocol checker and the
// stream checker of the inline port watch the buses. The inline probe reads the crypto core's
// look-aside and inline item handshakes inside jice_top (hierarchical names) for the inline
// cover points and the performance test. Plusargs: +test=NAME picks the test,
// +seed=N seeds the random generators, +max_cycles=N overrides the watchdog of the test,
// +verbose prints every APB access and job. The test passes with "TEST PASSED"; a check
// failure, a watchdog expiry or a missing test ends with "TEST FAILED" and a nonzero exit code.
// The design under test is jice_top with TbCfg of jice_tb_cfg_pkg (the test's CONFIG); the
// build fails when TbCfg differs from the specification's values that the environment uses, or
// when an RTL encoding or width of the ports differs from the specification (jice_ref_spec_check).
// With JICE_TB_COVERAGE (the builds of make coverage) the coverage data of a failed test is
// written before its $fatal (dv/top/jice_cov_dpi.cpp).
`include "jice_assert.svh"
module tb_jice_top;

  import jice_tb_cfg_pkg::*;
  import jice_env_spec_pkg::SidebandWidth;
  import jice_env_spec_pkg::EgressStatusWidth;
  import jice_env_pkg::*;
  import jice_top_test_pkg::*;

`ifdef JICE_TB_COVERAGE
  // Coverage builds: the data of a failed test is written before its $fatal (jice_cov_dpi.cpp)
  import "DPI-C" function void jice_cov_write();
  `define JICE_TB_COV_WRITE jice_cov_write();
`else
  `define JICE_TB_COV_WRITE
`endif

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "TbCfg differs from the Spec* values of jice_tb_cfg_pkg")

  // The RTL packages' port encodings and widths against the specification's
  jice_ref_spec_check u_spec_check ();

  logic clk;
  logic apb_clk;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    apb_clk = 1'b0;
    #3ns;
    forever #5ns apb_clk = ~apb_clk;
  end

  jice_rst_if rst_if (
    .clk    (clk),
    .apb_clk(apb_clk)
  );

  // The engine is in reset while either reset input is low (integration specification, "Clocks
  // and resets"): the agents and checkers of the core-domain ports follow that reset
  logic eng_rst_n;
  assign eng_rst_n = rst_if.rst_n && rst_if.apb_rst_n;

  jice_apb_if apb_if (
    .clk  (apb_clk),
    .rst_n(rst_if.apb_rst_n)
  );

  jice_axi_if axi_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  jice_kl_if kl_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  jice_axis_src_if #(
    .DataWidth(SpecDataWidth),
    .UserWidth(SidebandWidth)
  ) ingress_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  jice_axis_snk_if #(
    .DataWidth(SpecDataWidth),
    .UserWidth(EgressStatusWidth)
  ) egress_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  jice_inl_probe_if probe_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  jice_cov_probe_if cov_probe_if (
    .clk  (clk),
    .rst_n(eng_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------------
  jice_top #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_if.rst_n),
    .apb_clk_i        (apb_clk),
    .apb_rst_ni       (rst_if.apb_rst_n),
    .test_en_i        (rst_if.test_en),
    .psel_i           (apb_if.psel),
    .penable_i        (apb_if.penable),
    .pwrite_i         (apb_if.pwrite),
    .paddr_i          (apb_if.paddr),
    .pwdata_i         (apb_if.pwdata),
    .pstrb_i          (apb_if.pstrb),
    .pprot_i          (apb_if.pprot),
    .prdata_o         (apb_if.prdata),
    .pready_o         (apb_if.pready),
    .pslverr_o        (apb_if.pslverr),
    .irq_o            (apb_if.irq),
    .m_axi_awid_o     (axi_if.awid),
    .m_axi_awaddr_o   (axi_if.awaddr),
    .m_axi_awlen_o    (axi_if.awlen),
    .m_axi_awsize_o   (axi_if.awsize),
    .m_axi_awburst_o  (axi_if.awburst),
    .m_axi_awlock_o   (axi_if.awlock),
    .m_axi_awcache_o  (axi_if.awcache),
    .m_axi_awprot_o   (axi_if.awprot),
    .m_axi_awqos_o    (axi_if.awqos),
    .m_axi_awvalid_o  (axi_if.awvalid),
    .m_axi_awready_i  (axi_if.awready),
    .m_axi_wdata_o    (axi_if.wdata),
    .m_axi_wstrb_o    (axi_if.wstrb),
    .m_axi_wlast_o    (axi_if.wlast),
    .m_axi_wvalid_o   (axi_if.wvalid),
    .m_axi_wready_i   (axi_if.wready),
    .m_axi_bid_i      (axi_if.bid),
    .m_axi_bresp_i    (axi_if.bresp),
    .m_axi_bvalid_i   (axi_if.bvalid),
    .m_axi_bready_o   (axi_if.bready),
    .m_axi_arid_o     (axi_if.arid),
    .m_axi_araddr_o   (axi_if.araddr),
    .m_axi_arlen_o    (axi_if.arlen),
    .m_axi_arsize_o   (axi_if.arsize),
    .m_axi_arburst_o  (axi_if.arburst),
    .m_axi_arlock_o   (axi_if.arlock),
    .m_axi_arcache_o  (axi_if.arcache),
    .m_axi_arprot_o   (axi_if.arprot),
    .m_axi_arqos_o    (axi_if.arqos),
    .m_axi_arvalid_o  (axi_if.arvalid),
    .m_axi_arready_i  (axi_if.arready),
    .m_axi_rid_i      (axi_if.rid),
    .m_axi_rdata_i    (axi_if.rdata),
    .m_axi_rresp_i    (axi_if.rresp),
    .m_axi_rlast_i    (axi_if.rlast),
    .m_axi_rvalid_i   (axi_if.rvalid),
    .m_axi_rready_o   (axi_if.rready),
    .s_axis_tvalid_i  (ingress_if.tvalid),
    .s_axis_tready_o  (ingress_if.tready),
    .s_axis_tdata_i   (ingress_if.tdata),
    .s_axis_tkeep_i   (ingress_if.tkeep),
    .s_axis_tlast_i   (ingress_if.tlast),
    .s_axis_tuser_i   (ingress_if.tuser),
    .m_axis_tvalid_o  (egress_if.tvalid),
    .m_axis_tready_i  (egress_if.tready),
    .m_axis_tdata_o   (egress_if.tdata),
    .m_axis_tkeep_o   (egress_if.tkeep),
    .m_axis_tlast_o   (egress_if.tlast),
    .m_axis_tuser_o   (egress_if.tuser),
    .kl_req_valid_i   (kl_if.req_valid),
    .kl_req_ready_o   (kl_if.req_ready),
    .kl_req_op_i      (kl_if.req_op),
    .kl_req_ctx_i     (kl_if.req_ctx),
    .kl_req_key_size_i(kl_if.req_key_size),
    .kl_req_key_i     (kl_if.req_key),
    .kl_req_xpn_i     (kl_if.req_xpn),
    .kl_req_sci_i     (kl_if.req_sci),
    .kl_req_ssci_i    (kl_if.req_ssci),
    .kl_req_salt_i    (kl_if.req_salt),
    .kl_req_replay_window_i(kl_if.req_replay_window),
    .kl_req_next_pn_i (kl_if.req_next_pn),
    .kl_req_policy_i  (kl_if.req_policy),
    .kl_rsp_valid_o   (kl_if.rsp_valid),
    .kl_rsp_ready_i   (kl_if.rsp_ready),
    .kl_rsp_op_o      (kl_if.rsp_op),
    .kl_rsp_ctx_o     (kl_if.rsp_ctx),
    .kl_rsp_status_o  (kl_if.rsp_status),
    .kl_rsp_xpn_o     (kl_if.rsp_xpn),
    .kl_rsp_tx_next_pn_o(kl_if.rsp_tx_next_pn),
    .kl_rsp_rx_lowest_pn_o(kl_if.rsp_rx_lowest_pn)
  );

  // ---------------------------------------------------------------------------------------------
  // Bus checkers
  // ---------------------------------------------------------------------------------------------
  jice_axi_checker u_axi_checker (
    .clk_i    (clk),
    .rst_ni   (eng_rst_n),
    .awid_i   (axi_if.awid),
    .awaddr_i (axi_if.awaddr),
    .awlen_i  (axi_if.awlen),
    .awsize_i (axi_if.awsize),
    .awburst_i(axi_if.awburst),
    .awlock_i (axi_if.awlock),
    .awcache_i(axi_if.awcache),
    .awprot_i (axi_if.awprot),
    .awqos_i  (axi_if.awqos),
    .awvalid_i(axi_if.awvalid),
    .awready_i(axi_if.awready),
    .wdata_i  (axi_if.wdata),
    .wstrb_i  (axi_if.wstrb),
    .wlast_i  (axi_if.wlast),
    .wvalid_i (axi_if.wvalid),
    .wready_i (axi_if.wready),
    .bid_i    (axi_if.bid),
    .bresp_i  (axi_if.bresp),
    .bvalid_i (axi_if.bvalid),
    .bready_i (axi_if.bready),
    .arid_i   (axi_if.arid),
    .araddr_i (axi_if.araddr),
    .arlen_i  (axi_if.arlen),
    .arsize_i (axi_if.arsize),
    .arburst_i(axi_if.arburst),
    .arlock_i (axi_if.arlock),
    .arcache_i(axi_if.arcache),
    .arprot_i (axi_if.arprot),
    .arqos_i  (axi_if.arqos),
    .arvalid_i(axi_if.arvalid),
    .arready_i(axi_if.arready),
    .rid_i    (axi_if.rid),
    .rdata_i  (axi_if.rdata),
    .rresp_i  (axi_if.rresp),
    .rlast_i  (axi_if.rlast),
    .rvalid_i (axi_if.rvalid),
    .rready_i (axi_if.rready)
  );

  jice_axis_checker #(
    .DataWidth(SpecDataWidth),
    .SbWidth  (SidebandWidth),
    .EsWidth  (EgressStatusWidth)
  ) u_axis_checker (
    .clk_i     (clk),
    .rst_ni    (eng_rst_n),
    .s_tvalid_i(ingress_if.tvalid),
    .s_tready_i(ingress_if.tready),
    .s_tdata_i (ingress_if.tdata),
    .s_tkeep_i (ingress_if.tkeep),
    .s_tlast_i (ingress_if.tlast),
    .s_tuser_i (ingress_if.tuser),
    .m_tvalid_i(egress_if.tvalid),
    .m_tready_i(egress_if.tready),
    .m_tdata_i (egress_if.tdata),
    .m_tkeep_i (egress_if.tkeep),
    .m_tlast_i (egress_if.tlast),
    .m_tuser_i (egress_if.tuser)
  );

  // Crypto core inputs inside the design: look-aside items from the formatter, inline items
  // from the inline port
  assign probe_if.la_take     = u_dut.item_valid && u_dut.item_ready;
  assign probe_if.la_job_last = u_dut.item.job_last;
  assign probe_if.inl_take    = u_dut.inl_item_valid && u_dut.inl_item_ready;
  // (the item kinds are an encoding between two units inside the design, not of the ports)
  assign probe_if.inl_j0      = u_dut.inl_item_j0;  // the slot carries the frame's J0

  // Design events of the test plan's corner cases (jice_event_coverage): the look-aside items
  // at the crypto core's input, the GHASH unit's look-aside stream and lent IV-hash slots, the
  // context store's H-power unit and the reads of the context it serves
  assign cov_probe_if.item_take        = u_dut.item_valid && u_dut.item_ready;
  assign cov_probe_if.item_j0          = u_dut.item.kind == jice_pkg::ITEM_J0;
  assign cov_probe_if.item_aad         = u_dut.item.kind == jice_pkg::ITEM_AAD;
  assign cov_probe_if.item_text        = u_dut.item.kind == jice_pkg::ITEM_TEXT;
  assign cov_probe_if.item_len         = u_dut.item.kind == jice_pkg::ITEM_LEN;
  assign cov_probe_if.item_tag         = u_dut.item.kind == jice_pkg::ITEM_TAG;
  assign cov_probe_if.item_end         = u_dut.item.kind == jice_pkg::ITEM_END;
  assign cov_probe_if.item_cmac        = u_dut.item.kind == jice_pkg::ITEM_CMAC;
  assign cov_probe_if.item_nbytes      = 5'(u_dut.item.nbytes);
  assign cov_probe_if.item_hash_first  = u_dut.item.hash_first;
  assign cov_probe_if.item_job_last    = u_dut.item.job_last;
  assign cov_probe_if.item_status      = 8'(u_dut.item.status);
  assign cov_probe_if.item_ctr_low     = u_dut.aes_op.ctr[31:0];
  assign cov_probe_if.gh_la_first_take =
      u_dut.u_core.u_ghash.blk_valid_i[jice_ghash_pkg::StreamLookaside] &&
      u_dut.u_core.u_ghash.blk_ready_o[jice_ghash_pkg::StreamLookaside] &&
      u_dut.u_core.u_ghash.blk_i[jice_ghash_pkg::StreamLookaside].first;
  assign cov_probe_if.gh_la_hash_out   =
      u_dut.u_core.u_ghash.hash_valid_o[jice_ghash_pkg::StreamLookaside];
  assign cov_probe_if.gh_la_issue_wait =
      u_dut.u_core.u_ghash.issue_valid[jice_ghash_pkg::StreamLookaside];
  assign cov_probe_if.gh_la_blk_wait   =
      u_dut.u_core.u_ghash.blk_valid_i[jice_ghash_pkg::StreamLookaside] &&
      !u_dut.u_core.u_ghash.blk_ready_o[jice_ghash_pkg::StreamLookaside];
  assign cov_probe_if.gh_iv_take       = u_dut.u_core.u_ghash.iv_take;
  assign cov_probe_if.hpow_start       = u_dut.u_ctx.u_hpow.start_i;
  assign cov_probe_if.hpow_done        = u_dut.u_ctx.u_hpow.done_o;
  assign cov_probe_if.op_ctx           = 8'(u_dut.u_ctx.ctx_busy_query_o);
  assign cov_probe_if.op_ctx_jobs      = |u_dut.u_ctx.ctx_busy_tags_i;
  assign cov_probe_if.ctx_req_valid    = u_dut.u_ctx.ctx_req_valid_i;
  assign cov_probe_if.ctx_req_ctx      = 8'(u_dut.u_ctx.ctx_req_i);
  assign cov_probe_if.kl_req_wait      = kl_if.req_valid && !kl_if.req_ready;

  // ---------------------------------------------------------------------------------------------
  // Test selection, watchdog and verdict
  // ---------------------------------------------------------------------------------------------
  longint unsigned max_cycles;

  initial begin
    automatic string         test_name = "top_smoke";
    automatic int unsigned   seed = 1;
    automatic jice_env       env;
    automatic jice_test_base test;
    // Power-on reset as a falling edge before the first clock edge: a reset driven low at time 0
    // onto a random initial 0 makes no edge, so the reset synchronizers (and the registers
    // below them) would keep their random state up to their first clock edge, which hardware
    // held in reset from power-on does not do.
    rst_if.rst_n     = 1'b1;
    rst_if.apb_rst_n = 1'b1;
    rst_if.test_en   = 1'b0;
    max_cycles       = 0;
    #100ps;
    rst_if.rst_n     = 1'b0;
    rst_if.apb_rst_n = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    if ($test$plusargs("verbose")) jice_env_report::verbose = 1'b1;
    void'($urandom(seed));
    env  = new(rst_if, apb_if, axi_if, kl_if, ingress_if, egress_if, probe_if, cov_probe_if);
    test = create_test(test_name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", test_name);
      $fatal(1, "unknown test");
    end
    max_cycles = test.max_cycles;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("[%0t] running %s with seed %0d (configuration %s)", $time, test_name, seed,
             ConfigName);
    test.run();
    env.report();
    if (jice_env_report::errors != 0) begin
      $display("TEST FAILED: %s with %0d errors", test_name, jice_env_report::errors);
      `JICE_TB_COV_WRITE
      $fatal(1, "test failed");
    end
    $display("[%0t] %s done after %0d core cycles", $time, test_name, axi_if.cycle);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (max_cycles != 0 && axi_if.cycle > max_cycles) begin
      $display("TEST FAILED: watchdog, %0d core cycles", max_cycles);
      `JICE_TB_COV_WRITE
      $fatal(1, "watchdog");
    end
  end

endmodule : tb_jice_top
