// Unit testbench of jice_ctx at the configuration of the test's CONFIG: the design takes TbCfg
// of jice_tb_cfg_pkg, the test classes the specification's values, and the build fails when the
// two differ. The test (jice_tb_ctx_test) runs key-load operations with stand-ins of the
// formatter, the inline port and the crypto core's lent slots, written from their interface
// contracts in doc/ctx.rst and doc/inline.rst, with the design's concurrent assertions on.
// The probes read the holding registers that a zeroize must clear; the flip blocks are the ECC
// test backdoor of doc/ctx.rst ("ECC"): they invert one stored bit of a key or PN word in the
// storage array of the RAM mapping built (flops, or the ASAP7 macro models with
// JICE_ASAP7_MACROS). Plusargs: +seed=N and those of jice_tb_ctx_test; +max_cycles=N ends the
// test as failed.
`include "jice_assert.svh"
module tb_jice_ctx;

  import jice_tb_cfg_pkg::*;
  import jice_tb_ctx_pkg::*;
  import jice_tb_ctx_cfg_pkg::*;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "TbCfg differs from the Spec* values of jice_tb_cfg_pkg")

  logic clk_i;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  jice_tb_ctx_if u_if (.clk_i(clk_i));

  jice_ctx #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i                (clk_i),
    .rst_ni               (u_if.rst_ni),
    .test_en_i            (1'b0),
    .kl_req_valid_i       (u_if.kl_req_valid),
    .kl_req_ready_o       (u_if.kl_req_ready),
    .kl_req_i             (u_if.kl_req),
    .kl_rsp_valid_o       (u_if.kl_rsp_valid),
    .kl_rsp_ready_i       (u_if.kl_rsp_ready),
    .kl_rsp_o             (u_if.kl_rsp),
    .ctx_req_valid_i      (u_if.ctx_req_valid),
    .ctx_req_ready_o      (u_if.ctx_req_ready),
    .ctx_req_i            (u_if.ctx_req),
    .ctx_rsp_valid_o      (u_if.ctx_rsp_valid),
    .ctx_rsp_ready_i      (u_if.ctx_rsp_ready),
    .ctx_rsp_o            (u_if.ctx_rsp),
    .ctx_rsp_policy_o     (u_if.ctx_rsp_policy),
    .ctx_busy_query_o     (u_if.busy_query),
    .ctx_busy_all_o       (u_if.busy_all),
    .ctx_busy_tags_i      (u_if.busy_tags),
    .inl_start_req_valid_i(u_if.start_req_valid),
    .inl_start_req_ready_o(u_if.start_req_ready),
    .inl_start_req_i      (u_if.start_req),
    .inl_start_rsp_valid_o(u_if.start_rsp_valid),
    .inl_start_rsp_ready_i(u_if.start_rsp_ready),
    .inl_start_rsp_o      (u_if.start_rsp),
    .inl_start_rsp_ctx_o  (u_if.start_rsp_ctx),
    .inl_start_hold_o     (u_if.start_hold),
    .inl_end_req_valid_i  (u_if.end_req_valid),
    .inl_end_req_ready_o  (u_if.end_req_ready),
    .inl_end_req_i        (u_if.end_req),
    .inl_end_rsp_valid_o  (u_if.end_rsp_valid),
    .inl_end_rsp_ready_i  (u_if.end_rsp_ready),
    .inl_end_rsp_o        (u_if.end_rsp),
    .inl_res_done_i       (u_if.res_done),
    .hkey_aes_valid_o       (u_if.aes_valid),
    .hkey_aes_ready_i       (u_if.aes_ready),
    .hkey_aes_o             (u_if.aes),
    .hkey_aes_res_valid_i   (u_if.aes_res_valid),
    .hkey_aes_res_i         (u_if.aes_res),
    .hkey_aes_soon_o        (u_if.aes_soon),
    .hkey_mul_valid_o       (u_if.mul_valid),
    .hkey_mul_ready_i       (u_if.mul_ready),
    .hkey_mul_o             (u_if.mul),
    .hkey_mul_res_valid_i   (u_if.mul_res_valid),
    .hkey_mul_res_i         (u_if.mul_res),
    .kl_busy_o            (u_if.kl_busy),
    .pn_thresh_i          (u_if.pn_thresh),
    .xpn_thresh_i         (u_if.xpn_thresh),
    .pn_event_valid_o     (u_if.pn_event_valid),
    .pn_event_ready_i     (u_if.pn_event_ready),
    .pn_event_ctx_o       (u_if.pn_event_ctx),
    .key_purge_o          (u_if.key_purge),
    .ecc_corr_o           (u_if.ecc_corr),
    .ecc_uncorr_o         (u_if.ecc_uncorr),
    .ecc_err_o            (u_if.ecc_err)
  );

  // The announcement that wakes the crypto core's clock gate ("Cycles from request to
  // response"): each lent AES request rises in the cycle after an announcement, never without one
  `JICE_ASSERT(AesSoonThenRequest_A, u_if.aes_soon |=> u_if.aes_valid && !$past(u_if.aes_valid),
               clk_i, u_if.rst_ni)
  `JICE_ASSERT(AesRequestAnnounced_A, u_if.aes_valid && !$past(u_if.aes_valid) |-> $past
                                      (u_if.aes_soon), clk_i, u_if.rst_ni)

  // Holding registers that a zeroize must leave without key or H bits
  assign u_if.probe_ram_out     = u_dut.u_ram.ram_rdata;
  assign u_if.probe_rsp_valid   = u_dut.u_ram.rsp_valid_q;
  assign u_if.probe_rsp         = u_dut.u_ram.rsp_q;
  assign u_if.probe_skid_valid  = u_dut.u_ram.skid_valid_q;
  assign u_if.probe_skid        = u_dut.u_ram.skid_q;
  assign u_if.probe_scrub_valid = u_dut.u_ram.scrub_valid_q;
  assign u_if.probe_scrub       = u_dut.u_ram.scrub_data_q;
  assign u_if.probe_scrub_drop  = u_dut.u_ram.scrub_drop;
  assign u_if.probe_start_valid = u_dut.u_pn.start_rsp_valid_q;
  assign u_if.probe_start_ctx   = u_dut.u_pn.start_ctx_q;
  assign u_if.probe_key         = u_dut.key_q;
  assign u_if.probe_hpow        = u_dut.u_hpow.hpow_q;

  // Address fault: the test hook of doc/ctx.rst ("ECC"). While u_if.af_on, the address input of
  // the RAM wrapper is forced to row af_to in every read of row af_from (a read-address decoder
  // fault); the store decodes the word with the address fold of the row it asked for
  logic [CtxIdxWidth-1:0] key_fault_addr;
  logic [CtxIdxWidth-1:0] pn_fault_addr;

  assign key_fault_addr = (!u_dut.u_ram.ram_we && (32'(u_dut.u_ram.ram_addr) == u_if.af_from)) ?
                          CtxIdxWidth'(u_if.af_to) : u_dut.u_ram.ram_addr;
  assign pn_fault_addr  = (!u_dut.u_pn.pn_we && (32'(u_dut.u_pn.pn_addr) == u_if.af_from)) ?
                          CtxIdxWidth'(u_if.af_to) : u_dut.u_pn.pn_addr;

  always @(u_if.af_on or u_if.af_ram) begin
    if (u_if.af_on && (u_if.af_ram == 0)) force u_dut.u_ram.u_ram.addr_i = key_fault_addr;
    else release u_dut.u_ram.u_ram.addr_i;
    if (u_if.af_on && (u_if.af_ram == 1)) force u_dut.u_pn.u_pn_ram.addr_i = pn_fault_addr;
    else release u_dut.u_pn.u_pn_ram.addr_i;
  end

  // ECC backdoor: u_if.flip(ram, ctx, bit) inverts the bit in the storage array. Each block
  // below waits for the flip event and inverts bit IDX of word u_if.flip_ctx of storage array MEM
  // when SEL holds (the blocks' conditions are disjoint: one block flips each request)
  `define JICE_TB_CTX_FLIP(MEM, SEL, IDX) \
  always @(u_if.flip_ev) begin \
    if (SEL) begin \
      MEM[u_if.flip_ctx][IDX] = !MEM[u_if.flip_ctx][IDX]; \
    end \
  end
  // Flop mapping: each row of the RAM wrapper RAM is a clock-gated bank of its own (g_row[r])
  `define JICE_TB_CTX_ROW_FLIP(RAM, SEL, IDX) \
  for (genvar r = 0; r < jice_tb_ctx_cfg_pkg::NumContexts; r++) begin : g_row_flip \
    always @(u_if.flip_ev) begin \
      if ((SEL) && (u_if.flip_ctx == r)) begin \
        RAM.g_flops.g_row[r].u_row.bank_q[IDX] = !RAM.g_flops.g_row[r].u_row.bank_q[IDX]; \
      end \
    end \
  end

`ifdef JICE_ASAP7_MACROS
  // Key RAM: column k of a grid of macros of kind M (g_m0 or g_m1) holds bits k * KeyMacroWidth
  // and up; PN RAM: column k of a row of macros of kind M (g_m4 or g_m1)
  `define JICE_TB_CTX_KEY_FLIP(M) \
  `JICE_TB_CTX_FLIP(u_dut.u_ram.u_ram.g_macro.u_macro.g_row[0].g_col[k].M.u_ram.u_model.mem_q, \
                    (u_if.flip_ram == 0) && (u_if.flip_bit / KeyMacroWidth == k), \
                    u_if.flip_bit % KeyMacroWidth)
  `define JICE_TB_CTX_PN_FLIP(M) \
  `JICE_TB_CTX_FLIP(u_dut.u_pn.u_pn_ram.g_macro.u_macro.g_row[0].g_col[k].M.u_ram.u_model.mem_q, \
                    (u_if.flip_ram == 1) && (u_if.flip_bit / PnMacroWidth == k), \
                    u_if.flip_bit % PnMacroWidth)

  for (genvar k = 0; k < KeyMacroCols; k++) begin : g_key_flip
    if (KeyMacroSel == 0) begin : g_m0
      `JICE_TB_CTX_KEY_FLIP(g_m0)
    end else begin : g_m1
      `JICE_TB_CTX_KEY_FLIP(g_m1)
    end
  end
  if (!PnInMacro) begin : g_pn_flip_flops
    `JICE_TB_CTX_ROW_FLIP(u_dut.u_pn.u_pn_ram, u_if.flip_ram == 1, u_if.flip_bit)
  end else begin : g_pn_flip_macro
    for (genvar k = 0; k < PnMacroCols; k++) begin : g_col
      if (PnMacroSel == 4) begin : g_m4
        `JICE_TB_CTX_PN_FLIP(g_m4)
      end else begin : g_m1
        `JICE_TB_CTX_PN_FLIP(g_m1)
      end
    end
  end
  `undef JICE_TB_CTX_KEY_FLIP
  `undef JICE_TB_CTX_PN_FLIP
`else
  if (1) begin : g_key_flip_flops
    `JICE_TB_CTX_ROW_FLIP(u_dut.u_ram.u_ram, u_if.flip_ram == 0, u_if.flip_bit)
  end
  if (1) begin : g_pn_flip_flops
    `JICE_TB_CTX_ROW_FLIP(u_dut.u_pn.u_pn_ram, u_if.flip_ram != 0, u_if.flip_bit)
  end
`endif
  `undef JICE_TB_CTX_FLIP
  `undef JICE_TB_CTX_ROW_FLIP

  // Technology mappings built (the models of dv/tech/asap7 are in the build with
  // JICE_ASAP7_MACROS): the key RAM, and the PN RAM where it is over 4,096 bits, must be on the
  // macro models, and with JICE_ASAP7_CELLS the clock gates on the ICG cell model; a build that
  // fell back to flops or latches fails here
`ifdef JICE_ASAP7_MACROS
  localparam int unsigned ExpMacros = KeyMacroCols + (PnInMacro ? PnMacroCols : 0);

  string       dut_scope;
  int unsigned n_macros;
  int unsigned n_icg;

  initial dut_scope = $sformatf("%m.u_dut");

  initial begin
    #1;
    n_icg    = jice_asap7_model_pkg::count_instances("ICGx1_ASAP7_75t_R", dut_scope);
    n_macros = jice_asap7_model_pkg::count_instances("", dut_scope) - n_icg;
    if (n_macros != ExpMacros) begin
      jice_tb_report::fail(
        $sformatf("mapping: %0d RAM macro models below u_dut, expected %0d", n_macros, ExpMacros));
    end
`ifdef JICE_ASAP7_CELLS
    if (n_icg == 0) jice_tb_report::fail("JICE_ASAP7_CELLS: no ICG cell model below u_dut");
`else
    if (n_icg != 0) jice_tb_report::fail("ICG cell models without JICE_ASAP7_CELLS");
`endif
    $display("INFO: mapping: %0d RAM macro models, %0d ICG cell models below u_dut", n_macros,
             n_icg);
  end
`endif

  jice_tb_ctx_test test;

  initial begin
    int unsigned seed;
    longint      max_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    void'($urandom(seed));
    $display("jice_ctx: config %s, %0d contexts, q %0d, %0d job tags, seed %0d", ConfigName,
             jice_tb_ctx_cfg_pkg::NumContexts, jice_tb_ctx_cfg_pkg::GhashLanes,
             jice_tb_ctx_cfg_pkg::MaxJobs, seed);
    u_if.rst_ni = 1'b0;
    test = new(u_if);
    fork
      test.tick();
      begin
        test.run();
        jice_tb_report::final_report("jice_ctx");
        $finish;
      end
      begin
        while (test.cycle < max_cycles) @(posedge clk_i);
        jice_tb_report::fail($sformatf("watchdog: %0d cycles", max_cycles));
        jice_tb_report::final_report("jice_ctx");
        $finish;
      end
    join_none
  end

endmodule : tb_jice_ctx
