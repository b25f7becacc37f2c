// Testbench environment of jice_top: agents (APB4 master, AXI4 slave memory, key-load driver,
// inline stream idle agent), the software driver, the scoreboard against the reference model
// jice_ref_pkg, and the coverage. Plain classes, one per included file.
package jice_env_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ref_pkg::*;

  // Bus error phase of a job (where the injected SLVERR or DECERR lands)
  typedef enum int unsigned {
    ERR_NONE   = 0,
    ERR_DESC   = 1,  // descriptor fetch
    ERR_LIST   = 2,  // gather or scatter list read
    ERR_IV     = 3,  // IV read (IV longer than the inline field)
    ERR_AAD    = 4,  // AAD read
    ERR_TEXT   = 5,  // text read
    ERR_TAG_RD = 6,  // expected tag read (decryption)
    ERR_OUT_WR = 7,  // output write
    ERR_TAG_WR = 8,  // tag write (encryption, GMAC)
    ERR_CPL_WR = 9   // completion record write
  } jice_err_phase_e;

  // Key state of one context: what a job on it computes with
  typedef struct {
    bit             installed;
    jice_key_size_e key_size;
    bit [255:0]     key;
  } jice_key_state_t;

  `include "jice_env_report.svh"
  `include "jice_axi_wr_rec.svh"
  `include "jice_axi_mem.svh"
  `include "jice_axi_slave.svh"
  `include "jice_apb_master.svh"
  `include "jice_kl_driver.svh"
  `include "jice_axis_idle_agent.svh"
  `include "jice_mem_alloc.svh"
  `include "jice_job.svh"
  `include "jice_coverage.svh"
  `include "jice_scoreboard.svh"
  `include "jice_sw.svh"
  `include "jice_env.svh"

endpackage : jice_env_pkg
