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

  import jice_pkg::*;
  import jice_inl_pkg::*;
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
