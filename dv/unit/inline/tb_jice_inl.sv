// Unit testbench of jice_inl at the configuration of the test's CONFIG: the design takes TbCfg
// of jice_tb_cfg_pkg, the test classes the specification's values, and the build fails when the
// two differ. The test (jice_tb_inl_test) sends frames through the port with stand-ins of the
// context store and the crypto core written from their interface contracts, and checks every
// egress frame against the model of the frame transform (jice_tb_inl_model), with the design's
// concurrent assertions on. Everything is driven on the falling clock edge. Plusargs: +seed=N
// and those of jice_tb_inl_test.
`include "jice_assert.svh"
module tb_jice_inl;

  import jice_tb_cfg_pkg::*;
  import jice_tb_inl_pkg::*;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "TbCfg differs from the Spec* values of jice_tb_cfg_pkg")

  logic clk_i;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  jice_tb_inl_if u_if (.clk_i(clk_i));

  jice_inl #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i                (clk_i),
    .rst_ni               (u_if.rst_ni),
    .test_en_i            (u_if.test_en),
    .key_purge_i          (u_if.key_purge),
    .s_axis_tvalid_i      (u_if.s_tvalid),
    .s_axis_tready_o      (u_if.s_tready),
    .s_axis_tdata_i       (u_if.s_tdata),
    .s_axis_tkeep_i       (u_if.s_tkeep),
    .s_axis_tlast_i       (u_if.s_tlast),
    .s_axis_tuser_i       (u_if.s_tuser),
    .m_axis_tvalid_o      (u_if.m_tvalid),
    .m_axis_tready_i      (u_if.m_tready),
    .m_axis_tdata_o       (u_if.m_tdata),
    .m_axis_tkeep_o       (u_if.m_tkeep),
    .m_axis_tlast_o       (u_if.m_tlast),
    .m_axis_tuser_o       (u_if.m_tuser),
    .ctx_start_req_valid_o(u_if.start_req_valid),
    .ctx_start_req_ready_i(u_if.start_req_ready),
    .ctx_start_req_o      (u_if.start_req),
    .ctx_start_rsp_valid_i(u_if.start_rsp_valid),
    .ctx_start_rsp_ready_o(u_if.start_rsp_ready),
    .ctx_start_rsp_i      (u_if.start_rsp),
    .ctx_start_rsp_ctx_i  (u_if.start_rsp_ctx),
    .ctx_start_hold_i     (u_if.start_hold),
    .ctx_end_req_valid_o  (u_if.end_req_valid),
    .ctx_end_req_ready_i  (u_if.end_req_ready),
    .ctx_end_req_o        (u_if.end_req),
    .ctx_end_rsp_valid_i  (u_if.end_rsp_valid),
    .ctx_end_rsp_ready_o  (u_if.end_rsp_ready),
    .ctx_end_rsp_i        (u_if.end_rsp),
    .inl_item_valid_o     (u_if.item_valid),
    .inl_item_ready_i     (u_if.item_ready),
    .inl_item_o           (u_if.item),
    .inl_item_j0_o        (u_if.item_j0),
    .inl_icv_o            (u_if.icv),
    .inl_aes_op_o         (u_if.aes_op),
    .inl_hpow_valid_o     (u_if.hpow_valid),
    .inl_hpow_ready_i     (u_if.hpow_ready),
    .inl_hpow_o           (u_if.hpow),
    .inl_oblk_valid_i     (u_if.oblk_valid),
    .inl_oblk_ready_o     (u_if.oblk_ready),
    .inl_oblk_i           (u_if.oblk),
    .inl_res_valid_i      (u_if.res_valid),
    .inl_res_ready_o      (u_if.res_ready),
    .inl_res_i            (u_if.res),
    .inl_busy_o           (u_if.busy),
    .inl_gap_req_i        (u_if.gap_req),
    .cnt_protected_o      (u_if.cnt_protected),
    .cnt_validated_o      (u_if.cnt_validated),
    .cnt_icv_fail_o       (u_if.cnt_icv_fail),
    .cnt_replay_fail_o    (u_if.cnt_replay_fail),
    .cnt_err_o      (u_if.cnt_err),
    .idle_o               (u_if.idle)
  );

  // Read-only probes of the key material (hierarchical references)
  assign u_if.test_en          = 1'b0;
  assign u_if.probe_key        = u_dut.u_asm.key_q;
  assign u_if.probe_hpow       = u_dut.u_asm.hpow_q;
  assign u_if.probe_item_a_key = u_dut.u_asm.u_out.a_data_q.aes_op.key;
  assign u_if.probe_item_b_key = u_dut.u_asm.u_out.b_data_q.aes_op.key;
  assign u_if.probe_ctr        = u_dut.u_asm.ctr_q;
  assign u_if.probe_started    = u_dut.phase_started;
  assign u_if.probe_item_a_ctr = u_dut.u_asm.u_out.a_data_q.aes_op.ctr;
  assign u_if.probe_item_b_ctr = u_dut.u_asm.u_out.b_data_q.aes_op.ctr;

  // With JICE_ASAP7_CELLS every jice_clk_gate is the platform's ICG cell (model in dv/tech/asap7).
  // The count of the inline port specification (its clock-gate table and the Size table): 28
  // gates of the fixed banks, one more for the drain beat at 64 bits, one per tail FIFO entry
  // (MaxFrames), and those of the beat and text buffers (RAM FIFOs of BufDepth entries: the RAM
  // wrapper's, one for the hold register of a macro grid or one per row and one for the read
  // register, and three for the output stage).
`ifdef JICE_ASAP7_CELLS
`ifdef JICE_ASAP7_MACROS
  localparam int unsigned SpecMacroMinBits = 4097;  // arrays over 4,096 bits go to the macros
`else
  localparam int unsigned SpecMacroMinBits = 32'hffff_ffff;
`endif
  localparam int unsigned SpecMaxFrames = (SpecDataWidth == 128) ? 16 : 8;
  // Egress buffer beats for InlFrameBytes = 2,000 (doc/inline.rst, the size table)
  localparam int unsigned SpecBufDepth = (SpecDataWidth == 128) ? 128 : 256;
  localparam int unsigned SpecBeatBits = (SpecDataWidth == 128) ? 136 : 71;
  localparam int unsigned SpecTextBits = 129;

  function automatic int unsigned buf_gates(int unsigned width);
    return ((SpecBufDepth * width >= SpecMacroMinBits) ? 1 : SpecBufDepth + 1) + 3;
  endfunction

  localparam int unsigned SpecBeatBufGates = buf_gates(SpecBeatBits);
  localparam int unsigned SpecTextBufGates = buf_gates(SpecTextBits);
  localparam int unsigned SpecDrainGates = (SpecDataWidth == 64) ? 1 : 0;
  localparam int unsigned SpecIcgCount = 29 + SpecDrainGates + SpecMaxFrames + SpecBeatBufGates +
      SpecTextBufGates;

  string       dut_scope;
  int unsigned n_icg;

  initial dut_scope = $sformatf("%m.u_dut");

  initial begin
    string msg;
    #1;
    n_icg = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    msg   = $sformatf("JICE_ASAP7_CELLS: %0d ICG cell models below u_dut", n_icg);
    if (n_icg != SpecIcgCount) begin
      jice_tb_inl_util::fail($sformatf("%s, the specification gives %0d", msg, SpecIcgCount));
    end else begin
      jice_tb_inl_util::info($sformatf("%s (%0d expected)", msg, SpecIcgCount));
    end
  end
`endif

  jice_tb_inl_test test;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_jice_inl: %s, seed %0d", ConfigName, seed);
    u_if.rst_ni = 1'b0;
    test = new(u_if);
    test.run();
    $finish;
  end

endmodule : tb_jice_inl
