// Classes of the jice_wdma unit test: job model, scoreboard and the test.
// Testbench arithmetic on 64-bit addresses and cycle counts takes 32-bit lengths, offsets and
// counters; their zero extension is intended.
/* verilator lint_off WIDTHEXPAND */
// Members of the shared classes are read by some tests and not by others, and lint does not follow
// reads through parameterized classes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package jice_tb_wdma_pkg;

  import jice_pkg::*;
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
