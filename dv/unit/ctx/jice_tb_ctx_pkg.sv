// Classes of the context store unit testbench: the version model, the stand-ins of the
// formatter, the inline port and the lent slots, the key-load agent and the test.
package jice_tb_ctx_pkg;

  // port types of the design only; every constant the test drives or expects is the
  // specification's (jice_tb_ctx_cfg_pkg, jice_ref_pkg)
  import jice_pkg::jice_kl_req_t;
  import jice_pkg::jice_kl_op_e;
  import jice_pkg::jice_key_size_e;
  import jice_inl_pkg::jice_inl_start_req_t;
  import jice_inl_pkg::jice_inl_start_rsp_t;
  import jice_inl_pkg::jice_inl_end_req_t;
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
