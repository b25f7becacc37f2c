// Classes and types of the jice_ghash unit testbench. Widths come from the specification's
// configuration values of the test (jice_tb_cfg_pkg), not from the RTL.
package jice_ghash_tb_pkg;

  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  // H powers of one data hash: [i] = H^(i+1), block order
  typedef logic [SpecGhashLanes-1:0][127:0] jice_ghash_tb_hpow_t;

  `include "jice_ghash_tb_hash.svh"

endpackage : jice_ghash_tb_pkg
