// Classes and types of the jice_gcm_core unit testbench. The port types of the design are
// declared from the configuration the testbench instantiates (TbCfg); sizes and latencies that
// the test checks come from the specification's values (jice_tb_cfg_pkg), not from the RTL.
`include "jice_cfg_types.svh"
// Testbench arithmetic on byte counts mixes 32- and 64-bit values; the extension is intended.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package jice_core_tb_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  `JICE_CFG_TYPEDEFS(TbCfg)

  `include "jice_core_tb_job.svh"

endpackage : jice_core_tb_pkg
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
