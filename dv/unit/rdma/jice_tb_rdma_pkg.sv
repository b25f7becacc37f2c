// Classes of the jice_rdma unit test: stream model, word sink and checker, and the test.
// Testbench arithmetic on 64-bit addresses and cycle counts takes 32-bit lengths, offsets and
// counters; their zero extension is intended.
/* verilator lint_off WIDTHEXPAND */
// Members of the shared classes are read by some tests and not by others, and lint does not follow
// reads through parameterized classes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package jice_tb_rdma_pkg;

  // port types of the design; the widths and codes are the specification's (jice_tb_dma_cfg_pkg)
  import jice_pkg::jice_rd_req_t;
  import jice_pkg::jice_rd_client_e;
  import jice_tb_cfg_pkg::*;
  import jice_tb_dma_cfg_pkg::*;
  import jice_tb_dma_pkg::*;

  `include "jice_tb_rd_stream.svh"
  `include "jice_tb_rd_sink.svh"
  `include "jice_tb_rdma_test.svh"

endpackage : jice_tb_rdma_pkg
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
