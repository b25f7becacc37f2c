// Ports of jice_ctx as seen by its unit testbench, and probes of the holding registers that a
// zeroize must clear (connected by the testbench top from the design hierarchy). The test
// classes drive the inputs on the falling clock edge and sample on the rising edge.
// The classes drive and read the signals through a virtual interface, which lint does not
// follow; the design ports are checked where they are declared. The signals have the design's
// port types; jice_ref_spec_check fails the build when an RTL encoding that the test drives or
// expects (key sizes, key-load operations and responses, the usage policy) differs from the
// specification's.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_ctx_if (
  input logic clk_i
);

  // port types of the design
  import jice_pkg::jice_kl_req_t;
  import jice_pkg::jice_kl_rsp_t;
  import jice_pkg::jice_policy_t;
  import jice_pkg::jice_aeslend_t;
  import jice_pkg::jice_ghlend_t;
  import jice_pkg::jice_ctx_ecc_err_t;
  import jice_inl_pkg::jice_inl_start_req_t;
  import jice_inl_pkg::jice_inl_start_rsp_t;
  import jice_inl_pkg::jice_inl_end_req_t;
  import jice_inl_pkg::jice_inl_end_rsp_t;
  import jice_tb_ctx_cfg_pkg::*;

  jice_ref_spec_check u_spec_check ();

  logic                   rst_ni;
  // key-load port
  logic                   kl_req_valid;
  logic                   kl_req_ready;
  jice_kl_req_t           kl_req;
  logic                   kl_rsp_valid;
  logic                   kl_rsp_ready;
  jice_kl_rsp_t           kl_rsp;
  logic                   kl_busy;
  // PN thresholds and threshold events
  logic [31:0]            pn_thresh;
  logic [63:0]            xpn_thresh;
  logic                   pn_event_valid;
  logic                   pn_event_ready;
  logic [CtxIdxWidth-1:0] pn_event_ctx;
  // formatter reads and the job-tag vector
  logic                   ctx_req_valid;
  logic                   ctx_req_ready;
  logic [CtxIdxWidth-1:0] ctx_req;
  logic                   ctx_rsp_valid;
  logic                   ctx_rsp_ready;
  jice_ctx_t              ctx_rsp;
  jice_policy_t           ctx_rsp_policy;
  logic [CtxIdxWidth-1:0] busy_query;
  logic                   busy_all;
  logic [MaxJobs-1:0]     busy_tags;
  // inline port
  logic                   start_req_valid;
  logic                   start_req_ready;
  jice_inl_start_req_t    start_req;
  logic                   start_rsp_valid;
  logic                   start_rsp_ready;
  jice_inl_start_rsp_t    start_rsp;
  jice_ctx_t              start_rsp_ctx;
  logic                   start_hold;  // the store takes no frame start in the next cycle
  logic                   end_req_valid;
  logic                   end_req_ready;
  jice_inl_end_req_t      end_req;
  logic                   end_rsp_valid;
  logic                   end_rsp_ready;
  jice_inl_end_rsp_t      end_rsp;
  logic                   res_done;
  // lent slots
  logic                   aes_valid;
  logic                   aes_ready;
  jice_aeslend_t          aes;
  logic                   aes_res_valid;
  logic [127:0]           aes_res;
  logic                   aes_soon;            // the lent AES request follows next cycle
  logic                   mul_valid;
  logic                   mul_ready;
  jice_ghlend_t           mul;
  logic                   mul_res_valid;
  logic [127:0]           mul_res;
  // key purge pulse and ECC events
  logic                   key_purge;
  logic [1:0]             ecc_corr;
  logic                   ecc_uncorr;
  jice_ctx_ecc_err_t      ecc_err;  // with ecc_uncorr: word, code word and context
  // ECC backdoor: the testbench top inverts bit flip_bit of context flip_ctx's word in the key
  // RAM (flip_ram 0) or the PN RAM (1) on flip_ev
  event                   flip_ev;
  int unsigned            flip_ram;
  int unsigned            flip_ctx;
  int unsigned            flip_bit;
  // Address fault (test hook of the testbench top): while af_on, every read of row af_from of
  // the key RAM (af_ram 0) or the PN RAM (1) selects row af_to; writes keep their address
  logic                   af_on;
  int unsigned            af_ram;
  int unsigned            af_from;
  int unsigned            af_to;
  // probes of the holding registers (read only)
  logic [WordWidth-1:0]   probe_ram_out;       // key RAM output
  logic                   probe_rsp_valid;     // formatter response register
  jice_ctx_t              probe_rsp;
  logic                   probe_skid_valid;    // formatter skid register
  jice_ctx_t              probe_skid;
  logic                   probe_scrub_valid;   // ECC write-back register (key word data bits)
  logic [WordUsedBits-1:0] probe_scrub;
  logic                   probe_scrub_drop;    // a pending write-back dropped in this cycle
  logic                   probe_start_valid;   // inline start response register
  jice_ctx_t              probe_start_ctx;
  logic [255:0]           probe_key;           // install working key
  jice_hpow_t             probe_hpow;          // H-power working registers

  // Invert one stored bit, between clock edges
  task automatic flip(int unsigned ram, int unsigned ctx, int unsigned bit_idx);
    @(negedge clk_i);
    flip_ram = ram;
    flip_ctx = ctx;
    flip_bit = bit_idx;
    ->flip_ev;
    #1;
  endtask

endinterface : jice_tb_ctx_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
