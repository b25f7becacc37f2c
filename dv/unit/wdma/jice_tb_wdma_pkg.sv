// Classes of the jice_wdma unit test: job model, scoreboard and the test.
// Testbench arithmetic on 64-bit addresses and cycle counts takes 32-bit lengths, offsets and
// counters; their zero extension is intended.
/* verilator lint_off WIDTHEXPAND */
// Members of the shared classes are read by some tests and not by others, and lint does not follow
// reads through parameterized classes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package jice_tb_wdma_pkg;

  // port types of the design; the codes and widths are the specification's (jice_tb_dma_cfg_pkg)
  import jice_pkg::jice_seg_t;
  import jice_pkg::jice_oblk_t;
  import jice_pkg::jice_status_e;
  import jice_pkg::jice_mal_e;
  import jice_tb_cfg_pkg::*;
  import jice_tb_dma_cfg_pkg::*;
  import jice_tb_dma_pkg::*;

  `include "jice_tb_wjob.svh"
  `include "jice_tb_wdma_sb.svh"
  `include "jice_tb_wdma_test.svh"

endpackage : jice_tb_wdma_pkg
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
