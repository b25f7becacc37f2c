// Unit testbench of jice_wdma at the configuration of the test's CONFIG: the design takes TbCfg of
// jice_tb_cfg_pkg, the test classes the specification's values (SpecDataWidth, SpecMaxJobs,
// SpecNumQueues), and the build fails when the two differ. The test (jice_tb_wdma_test) feeds
// write jobs, output segments, output blocks and job results as four independent streams in job
// order and checks completion events; jice_tb_axi_wr_slave accepts AW and W with random
// backpressure, checks every write against the job buffers and the completion ordering, and
// answers with random latency and injected errors over a byte model of memory;
// jice_tb_axi_wr_checker checks the AXI4 write rules with concurrent assertions. Everything is
// driven on the falling clock edge. Plusargs: +seed=N and those of jice_tb_wdma_test.
`include "jice_assert.svh"
module tb_jice_wdma;

  import jice_tb_cfg_pkg::*;
  import jice_tb_wdma_pkg::*;

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "TbCfg differs from the Spec* values of jice_tb_cfg_pkg")

  logic clk_i;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  jice_tb_rst_if u_rst_if (.clk_i(clk_i));
  jice_tb_wdma_port_if u_port_if (.clk_i(clk_i));
  jice_tb_axi_wr_if u_axi_if (.clk_i(clk_i));

  jice_wdma #(
    .Cfg(TbCfg)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (u_rst_if.rst_ni),
    .test_en_i      (1'b0),
    .wjob_valid_i   (u_port_if.wjob_valid),
    .wjob_ready_o   (u_port_if.wjob_ready),
    .wjob_i         (u_port_if.wjob),
    // AWPROT per queue: the reset value of Q_PROT (per-queue values: top_secure)
    .qprot_i        ('{default: 3'b010}),
    .seg_valid_i    (u_port_if.seg_valid),
    .seg_ready_o    (u_port_if.seg_ready),
    .seg_i          (u_port_if.seg),
    .oblk_valid_i   (u_port_if.oblk_valid),
    .oblk_ready_o   (u_port_if.oblk_ready),
    .oblk_i         (u_port_if.oblk),
    .jres_valid_i   (u_port_if.jres_valid),
    .jres_ready_o   (u_port_if.jres_ready),
    .jres_i         (u_port_if.jres),
    .cpl_evt_valid_o(u_port_if.cpl_evt_valid),
    .cpl_evt_o      (u_port_if.cpl_evt),
    .rec_req_valid_o(),                       // counted by the scheduler (top-level tests)
    .rec_req_qid_o  (),
    .aw_valid_o     (u_axi_if.aw_valid),
    .aw_ready_i     (u_axi_if.aw_ready),
    .aw_o           (u_axi_if.aw),
    .w_valid_o      (u_axi_if.w_valid),
    .w_ready_i      (u_axi_if.w_ready),
    .w_o            (u_axi_if.w),
    .b_valid_i      (u_axi_if.b_valid),
    .b_ready_o      (u_axi_if.b_ready),
    .b_i            (u_axi_if.b),
    .stale_rsp_o    (u_port_if.stale),
    .idle_o         (u_port_if.idle)
  );

  jice_tb_axi_wr_checker u_axi_checker (
    .clk_i     (clk_i),
    .rst_ni    (u_rst_if.rst_ni),
    .aw_valid_i(u_axi_if.aw_valid),
    .aw_ready_i(u_axi_if.aw_ready),
    .aw_i      (u_axi_if.aw),
    .w_valid_i (u_axi_if.w_valid),
    .w_ready_i (u_axi_if.w_ready),
    .w_i       (u_axi_if.w),
    .b_valid_i (u_axi_if.b_valid),
    .b_ready_i (u_axi_if.b_ready),
    .b_i       (u_axi_if.b)
  );

  // With JICE_ASAP7_CELLS every jice_clk_gate is the platform's ICG cell (model in dv/tech/asap7).
  // The count of the write DMA specification (section "Timing (500 MHz)", clock gates, sizes of
  // section "Parameters and sizes"): 19 gates of the fixed banks, two per job table slot, one per
  // job result FIFO entry, and those of the segment FIFO, the burst buffer, the completion-field
  // RAM and the B-record FIFO, which depend on their sizes and mapping.
`ifdef JICE_ASAP7_CELLS
`ifdef JICE_ASAP7_MACROS
  localparam int unsigned SpecMacroMinBits = 4097;  // arrays over 4,096 bits go to the macros
`else
  localparam int unsigned SpecMacroMinBits = 32'hffff_ffff;
`endif
  localparam int unsigned SpecWdmaJobs = 2 * SpecMaxJobs;
  localparam int unsigned SpecSegFifoDepth = SpecMaxJobs;
  localparam int unsigned SpecSegBits = 64;
  localparam int unsigned SpecMaxWriteBursts = 2 * SpecMaxJobs;
  localparam int unsigned SpecJresDepth = (SpecMaxJobs < 16) ? SpecMaxJobs : 16;
  localparam int unsigned SpecBufBeats = 32;
  localparam int unsigned SpecBufBits = SpecDataWidth + SpecDataWidth / 8 + 1;
  localparam int unsigned SpecCplFieldBits = 97 + $clog2(SpecNumQueues);
  localparam int unsigned SpecBrecBits = 9;

  // A RAM wrapper of rows of 8 bits or more: one gate for the hold register of a macro grid,
  // else one per row and one for the read register
  function automatic int unsigned ram_gates(int unsigned depth, int unsigned width);
    return (depth * width >= SpecMacroMinBits) ? 1 : depth + 1;
  endfunction

  // A FIFO of entries of 8 bits or more: one gate per entry up to 16 entries, else the RAM
  // wrapper and three output entries
  function automatic int unsigned fifo_gates(int unsigned depth, int unsigned width);
    return (depth <= 16) ? depth : ram_gates(depth, width) + 3;
  endfunction

  localparam int unsigned SpecSegGates = fifo_gates(SpecSegFifoDepth, SpecSegBits);
  localparam int unsigned SpecBufGates = ram_gates(SpecBufBeats, SpecBufBits);
  localparam int unsigned SpecCplGates = ram_gates(SpecWdmaJobs, SpecCplFieldBits);
  localparam int unsigned SpecBrecGates = fifo_gates(SpecMaxWriteBursts, SpecBrecBits);
  localparam int unsigned SpecIcgCount = 19 + 2 * SpecWdmaJobs + SpecJresDepth + SpecSegGates +
      SpecBufGates + SpecCplGates + SpecBrecGates;

  initial begin
    #1;
    jice_tb_dma_pkg::jice_tb_icg_check::exact($sformatf("%m.u_dut"), SpecIcgCount);
  end
`endif

  jice_tb_wdma_test test;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_jice_wdma: seed %0d", seed);
    test = new(u_rst_if, u_port_if, u_axi_if);
    test.run();
    $finish;
  end

endmodule : tb_jice_wdma
