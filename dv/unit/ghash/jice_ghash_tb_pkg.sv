// Classes of the jice_ghash unit testbench.
package jice_ghash_tb_pkg;

  import jice_pkg::*;
  import jice_ref_pkg::*;

  `include "jice_ghash_tb_hash.svh"

endpackage : jice_ghash_tb_pkg
