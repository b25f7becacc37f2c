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

  // Status and detail codes and key sizes that the test drives and expects, typed from the
  // specification (jice_ref_spec) and cast to the port types; these names hide the RTL
  // package's. The build compares the RTL encodings with them (jice_ref_spec_check).
  localparam jice_status_e ST_OK = jice_status_e'(jice_ref_spec::ST_OK);
  localparam jice_status_e ST_AUTH_FAIL = jice_status_e'(jice_ref_spec::ST_AUTH_FAIL);
  localparam jice_status_e ST_RD_ERR = jice_status_e'(jice_ref_spec::ST_RD_ERR);
  localparam jice_status_e ST_MALFORMED = jice_status_e'(jice_ref_spec::ST_MALFORMED);
  localparam jice_status_e ST_NO_KEY = jice_status_e'(jice_ref_spec::ST_NO_KEY);
  localparam jice_status_e ST_DESC_RD_ERR = jice_status_e'(jice_ref_spec::ST_DESC_RD_ERR);
  localparam jice_mal_e MAL_NONE = jice_mal_e'(jice_ref_spec::MAL_NONE);
  localparam jice_mal_e MAL_TAG_LEN = jice_mal_e'(jice_ref_spec::MAL_TAG_LEN);
  localparam jice_mal_e MAL_LIST = jice_mal_e'(jice_ref_spec::MAL_LIST);
  localparam jice_key_size_e KEY_128 = jice_key_size_e'(jice_ref_spec::KEY_128);
  localparam jice_key_size_e KEY_192 = jice_key_size_e'(jice_ref_spec::KEY_192);
  localparam jice_key_size_e KEY_256 = jice_key_size_e'(jice_ref_spec::KEY_256);

  `include "jice_core_tb_job.svh"

endpackage : jice_core_tb_pkg
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
