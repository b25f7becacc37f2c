// Testbench environment of jice_top: agents (APB4 master, AXI4 slave memory, key-load driver,
// inline stream source and sink), the software driver, the look-aside and inline scoreboards
// against the reference model jice_ref_pkg, and the coverage. Plain classes, one per included
// file. The configuration comes from jice_tb_cfg_pkg: the Spec* values of the specification's
// configuration table. Field positions, masks, limits, status codes, the key-load port's widths
// and encodings (the usage-policy layout too), the stream sideband and status widths and the
// AXI4 widths and encodings come from the specification (jice_env_spec_pkg); no RTL package is
// imported.
package jice_env_pkg;

  import jice_tb_cfg_pkg::*;
  import jice_env_spec_pkg::*;
  import jice_ref_pkg::*;

  // AXI4 write strobe bits of the configuration's bus
  localparam int unsigned StrbWidth = SpecDataWidth / 8;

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
    bit                       installed;
    jice_key_size_e           key_size;
    bit [255:0]               key;
    jice_ref_spec::mode_use_t modes;  // GCM, CMAC or both (POLICY bits 14:13)
  } jice_key_state_t;

  // Security-association fields of a key install (key-load port): cipher suite (XPN with SSCI
  // and salt, else the SCI), replay window, initial PN (transmit next PN, and the receive state
  // of a last valid frame PN - 1; 0 counts as 1) and the usage policy
  typedef struct {
    bit           xpn;
    bit [63:0]    sci;
    bit [31:0]    ssci;
    bit [95:0]    salt;
    bit [31:0]    replay_window;
    bit [63:0]    next_pn;
    jice_policy_t policy;
    jice_ref_spec::mode_use_t modes;  // GCM, CMAC or both (POLICY bits 14:13)
  } jice_sa_t;

  // Policy allowing everything: every queue, every path, both directions, GCM and CMAC
  function automatic jice_policy_t jice_policy_all();
    jice_policy_t p;
    p                 = '0;
    p.queues          = '1;
    p.allow_inline    = 1'b1;
    p.allow_lookaside = 1'b1;
    p.allow_decrypt   = 1'b1;
    p.allow_encrypt   = 1'b1;
    p.allow_cmac      = 1'b1;
    return p;
  endfunction

  function automatic jice_sa_t jice_sa_default();
    jice_sa_t sa;
    sa.xpn           = 1'b0;
    sa.sci           = '0;
    sa.ssci          = '0;
    sa.salt          = '0;
    sa.replay_window = '0;
    sa.next_pn       = '0;
    sa.policy        = jice_policy_all();
    sa.modes         = jice_ref_spec::UseBoth;
    return sa;
  endfunction

  // The policy bits the inline port uses, in the inline model's form
  function automatic jice_ref_inline::policy_t jice_sa_inline_policy(jice_policy_t p);
    jice_ref_inline::policy_t m;
    m.allow_inline   = p.allow_inline;
    m.allow_protect  = p.allow_encrypt;
    m.allow_validate = p.allow_decrypt;
    return m;
  endfunction

  `include "jice_env_report.svh"
  `include "jice_axi_wr_rec.svh"
  `include "jice_axi_mem.svh"
  `include "jice_axi_slave.svh"
  `include "jice_apb_master.svh"
  `include "jice_kl_driver.svh"
  `include "jice_inl_frame.svh"
  `include "jice_inl_vector.svh"
  `include "jice_inl_coverage.svh"
  `include "jice_inl_scoreboard.svh"
  `include "jice_axis_src_agent.svh"
  `include "jice_axis_snk_agent.svh"
  `include "jice_mem_alloc.svh"
  `include "jice_job.svh"
  `include "jice_coverage.svh"
  `include "jice_event_coverage.svh"
  `include "jice_scoreboard.svh"
  `include "jice_sw.svh"
  `include "jice_env.svh"

endpackage : jice_env_pkg
