// Unit testbench of jice_rdma at the configuration of the test's CONFIG: the design takes TbCfg of
// jice_tb_cfg_pkg, the test classes the specification's values (SpecDataWidth, SpecMaxReadBursts,
// SpecRobBeats), and the build fails when the two differ. The test (jice_tb_rdma_test) drives
// read segments and consumes words; jice_tb_axi_rd_slave answers AR with random latency,
// out-of-order and interleaved beats, stalls and injected error responses over a byte model of
// memory; jice_tb_axi_rd_checker checks the AXI4 read rules with concurrent assertions.
// Everything is driven on the falling clock edge. Plusargs: +seed=N and those of
// jice_tb_rdma_test.
`include "jice_assert.svh"
module tb_jice_rdma;

  import jice_tb_cfg_pkg::*;
  import jice_tb_rdma_pkg::*;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "TbCfg differs from the Spec* values of jice_tb_cfg_pkg")

  logic clk_i;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  jice_tb_rst_if u_rst_if (.clk_i(clk_i));
  jice_tb_rdma_port_if u_port_if (.clk_i(clk_i));
  jice_tb_axi_rd_if u_axi_if (.clk_i(clk_i));

  jice_rdma #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (u_rst_if.rst_ni),
    .test_en_i   (1'b0),
    .req_valid_i (u_port_if.req_valid),
    .req_ready_o (u_port_if.req_ready),
    .req_i       (u_port_if.req),
    // ARPROT per queue: the reset value of Q_PROT (the per-queue values are checked by
    // top_secure, which maps every AR to the queue that owns its address)
    .qprot_i     ('{default: 3'b010}),
    .data_valid_o(u_port_if.data_valid),
    .data_ready_i(u_port_if.data_ready),
    .data_o      (u_port_if.data),
    .ar_valid_o  (u_axi_if.ar_valid),
    .ar_ready_i  (u_axi_if.ar_ready),
    .ar_o        (u_axi_if.ar),
    .r_valid_i   (u_axi_if.r_valid),
    .r_ready_o   (u_axi_if.r_ready),
    .r_i         (u_axi_if.r),
    .stale_rsp_o (u_port_if.stale),
    .idle_o      (u_port_if.idle)
  );

  jice_tb_axi_rd_checker #(
    .MaxIds(SpecMaxReadBursts)
  ) u_axi_checker (
    .clk_i     (clk_i),
    .rst_ni    (u_rst_if.rst_ni),
    .ar_valid_i(u_axi_if.ar_valid),
    .ar_ready_i(u_axi_if.ar_ready),
    .ar_i      (u_axi_if.ar),
    .r_valid_i (u_axi_if.r_valid),
    .r_ready_i (u_axi_if.r_ready),
    .r_i       (u_axi_if.r)
  );

  // With JICE_ASAP7_CELLS every jice_clk_gate is the platform's ICG cell (model in dv/tech/asap7).
  // The count of the read DMA specification (section "Timing (500 MHz)", clock gates): 14 gates
  // of the fixed banks, one per burst slot (2 x MaxBursts), and the reorder buffer's: one for the
  // hold register of its macro grid (over 4,096 bits with JICE_ASAP7_MACROS), else one per row
  // and one for the read register; its error-flag RAM (1 bit a row) has none.
`ifdef JICE_ASAP7_CELLS
  localparam int unsigned SpecMinRobBeats = 2 ** $clog2(SpecMaxReadBursts * 16);
  localparam int unsigned SpecRobDepth =
      (SpecRobBeats > SpecMinRobBeats) ? SpecRobBeats : SpecMinRobBeats;
`ifdef JICE_ASAP7_MACROS
  localparam bit SpecRobInMacros = (SpecRobDepth * SpecDataWidth > 4096);
`else
  localparam bit SpecRobInMacros = 1'b0;
`endif
  localparam int unsigned SpecRobGates = SpecRobInMacros ? 1 : SpecRobDepth + 1;
  localparam int unsigned SpecIcgCount = 14 + 2 * SpecMaxReadBursts + SpecRobGates;

  initial begin
    #1;
    jice_tb_dma_pkg::jice_tb_icg_check::exact($sformatf("%m.u_dut"), SpecIcgCount);
  end
`endif

  jice_tb_rdma_test test;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_jice_rdma: seed %0d", seed);
    test = new(u_rst_if, u_port_if, u_axi_if);
    test.run();
    $finish;
  end

endmodule : tb_jice_rdma
