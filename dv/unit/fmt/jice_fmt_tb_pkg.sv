// Classes of the jice_fmt unit testbench: the job and its expected items, written from the
// programming model ("Descriptor", "AES-CMAC jobs", "Status codes", "Key-load port") and the
// formatter specification ("Item contract", "Item sequences"), not from the RTL.
package jice_fmt_tb_pkg;

  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::*;

  `include "jice_fmt_tb_job.svh"

endpackage : jice_fmt_tb_pkg
