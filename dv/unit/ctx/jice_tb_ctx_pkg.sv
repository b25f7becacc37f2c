// Classes of the context store unit testbench: the version model, the stand-ins of the
// formatter, the inline port and the lent slots, the key-load agent and the test.
package jice_tb_ctx_pkg;

  import jice_pkg::*;
  import jice_inl_pkg::*;
  import jice_ref_pkg::*;
  import jice_tb_ctx_cfg_pkg::*;

  `include "jice_tb_report.svh"
  `include "jice_tb_ctx_version.svh"
  `include "jice_tb_ctx_model.svh"
  `include "jice_tb_ctx_slots.svh"
  `include "jice_tb_ctx_fmt.svh"
  `include "jice_tb_ctx_inl.svh"
  `include "jice_tb_ctx_kl.svh"
  `include "jice_tb_ctx_test.svh"

endpackage : jice_tb_ctx_pkg
