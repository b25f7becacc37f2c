// AXI4 read address and read data channels between a DMA master (the design) and the testbench
// slave jice_tb_axi_rd_slave. Payloads use the channel structs of jice_pkg and, for R, of the
// design's configuration (jice_tb_dma_cfg_pkg). The slave drives its
// outputs on the falling clock edge; every signal is stable at the rising edge.
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_axi_rd_if (
  input logic clk_i
);

  import jice_pkg::jice_axi_ax_t;  // port type
  import jice_tb_dma_cfg_pkg::*;

  // read address (master to slave)
  logic         ar_valid;
  logic         ar_ready;
  jice_axi_ax_t ar;
  // read data (slave to master)
  logic         r_valid;
  logic         r_ready;
  jice_axi_r_t  r;

endinterface : jice_tb_axi_rd_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
