// Configuration of the DMA unit testbenches. The stream types of the design's ports are declared
// from the configuration the testbench instantiates (TbCfg of jice_tb_cfg_pkg, the test's
// CONFIG), so that the interfaces carry the design's layouts. The sizes that the test classes,
// the checkers and the slaves use are derived from the specification's configuration table (the
// Spec* values of jice_tb_cfg_pkg), not from RTL packages; the testbench tops fail the build when
// the two differ.
`include "jice_cfg_types.svh"
// Each test uses a subset of the types and sizes
/* verilator lint_off UNUSEDPARAM */
package jice_tb_dma_cfg_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;

  `JICE_CFG_TYPEDEFS(TbCfg)

  // Bus and stream word bits and bytes, write strobe bits
  localparam int unsigned DataWidth = SpecDataWidth;
  localparam int unsigned DataBytes = SpecDataWidth / 8;
  localparam int unsigned StrbWidth = SpecDataWidth / 8;
  // Byte count of one stream word, 0..DataBytes
  localparam int unsigned BeatCntWidth = $clog2(DataBytes + 1);
  // Queue number and job tag fields
  localparam int unsigned QueueWidth = (SpecNumQueues > 1) ? $clog2(SpecNumQueues) : 1;
  localparam int unsigned JobTagWidth = (SpecMaxJobs > 1) ? $clog2(SpecMaxJobs) : 1;

endpackage : jice_tb_dma_cfg_pkg
/* verilator lint_on UNUSEDPARAM */
