// Classes of the jice_inl unit test: frame record, SA state, the expected frame transform, the
// context-store and crypto-core stand-ins, the stream source and sink, and the test.
// Testbench arithmetic on byte counts and cycle numbers mixes 32- and 64-bit values; their
// extension is intended.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Members of the classes are read by some phases and not by others
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package jice_tb_inl_pkg;

  // port types of the design and the item kinds of the core interface (an encoding between
  // two units, not of the engine's ports); every constant the test drives or expects is the
  // specification's (jice_tb_inl_cfg_pkg)
  import jice_pkg::jice_aes_op_t;
  import jice_pkg::jice_oblk_t;
  import jice_pkg::jice_status_e;
  import jice_pkg::jice_key_size_e;
  import jice_pkg::ITEM_J0;
  import jice_pkg::ITEM_AAD;
  import jice_pkg::ITEM_TEXT;
  import jice_pkg::ITEM_LEN;
  import jice_pkg::ITEM_TAG;
  import jice_inl_pkg::jice_inl_start_req_t;
  import jice_inl_pkg::jice_inl_start_rsp_t;
  import jice_inl_pkg::jice_inl_end_req_t;
  import jice_inl_pkg::jice_inl_end_rsp_t;
  import jice_tb_cfg_pkg::*;
  import jice_tb_inl_cfg_pkg::*;
  import jice_ref_pkg::*;

  `include "jice_tb_inl_util.svh"
  `include "jice_tb_inl_frame.svh"
  `include "jice_tb_inl_sa.svh"
  `include "jice_tb_inl_model.svh"
  `include "jice_tb_inl_ctx.svh"
  `include "jice_tb_inl_core.svh"
  `include "jice_tb_inl_src.svh"
  `include "jice_tb_inl_sink.svh"
  `include "jice_tb_inl_test.svh"

endpackage : jice_tb_inl_pkg
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
