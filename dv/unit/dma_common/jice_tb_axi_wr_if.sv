// AXI4 write address, write data and write response channels between a DMA master (the design)
// and the testbench slave jice_tb_axi_wr_slave. Payloads use the channel structs of jice_pkg and,
// for W, of the design's configuration (jice_tb_dma_cfg_pkg).
// The slave drives its outputs on the falling clock edge; every signal is stable at the rising
// edge.
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_axi_wr_if (
  input logic clk_i
);

  import jice_pkg::jice_axi_ax_t;  // port types
  import jice_pkg::jice_axi_b_t;
  import jice_tb_dma_cfg_pkg::*;

  // write address (master to slave)
  logic         aw_valid;
  logic         aw_ready;
  jice_axi_ax_t aw;
  // write data (master to slave)
  logic         w_valid;
  logic         w_ready;
  jice_axi_w_t  w;
  // write response (slave to master)
  logic         b_valid;
  logic         b_ready;
  jice_axi_b_t  b;

endinterface : jice_tb_axi_wr_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
