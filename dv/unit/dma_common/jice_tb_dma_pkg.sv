// Shared testbench classes of the read and write DMA unit tests: report and cycle count,
// byte-addressed memory, address allocator, valid/ready stream source, AXI4 read slave, AXI4
// write slave and the ICG model check of the ASAP7 cell mapping (with JICE_ASAP7_CELLS).
// Plain classes, one per included file; every component has drive() for the falling clock edge
// and sample() for the transfers of the following rising edge.
// Testbench arithmetic on 64-bit addresses and cycle counts takes 32-bit lengths, offsets and
// counters; their zero extension is intended.
/* verilator lint_off WIDTHEXPAND */
// Members of the shared classes are read by some tests and not by others, and lint does not follow
// reads through parameterized classes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package jice_tb_dma_pkg;

  import jice_tb_cfg_pkg::*;
  import jice_tb_dma_cfg_pkg::*;

  // 1 with probability pct percent
  function automatic bit jice_tb_chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  `include "jice_tb_report.svh"
  `include "jice_tb_byte_mem.svh"
  `include "jice_tb_addr_alloc.svh"
  `include "jice_tb_hs_src.svh"
  `include "jice_tb_axi_rd_slave.svh"
  `include "jice_tb_axi_wr_slave.svh"
`ifdef JICE_ASAP7_CELLS
  `include "jice_tb_icg_check.svh"
`endif

endpackage : jice_tb_dma_pkg
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
