// Ports of jice_inl as seen by its unit testbench: the AXI4-Stream ingress and egress, the
// context store interfaces, the crypto core interfaces, the register-file signals and idle. The
// test classes drive the inputs on the falling clock edge through a virtual interface.
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared. The stream's
// sideband and status are plain vectors of the specified widths; jice_ref_spec_check fails the
// build when the RTL's sideband, egress status, mode, key-size or status encodings differ from
// the specification's.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_inl_if (
  input logic clk_i
);

  // port types of the design
  import jice_pkg::jice_aes_op_t;
  import jice_pkg::jice_oblk_t;
  import jice_inl_pkg::jice_inl_start_req_t;
  import jice_inl_pkg::jice_inl_start_rsp_t;
  import jice_inl_pkg::jice_inl_end_req_t;
  import jice_inl_pkg::jice_inl_end_rsp_t;
  import jice_tb_inl_cfg_pkg::*;

  jice_ref_spec_check u_spec_check ();

  logic                       rst_ni;
  logic                       test_en;
  // key purge pulse of the context store, and read-only probes of the port's key, H and SCI
  // registers (doc/inline.rst, "Key material"): key_q, hpow_q, ctr_q, the key and counter
  // fields of both item register entries
  logic                       key_purge;
  logic [255:0]               probe_key;
  jice_hpow_t                 probe_hpow;
  logic [255:0]               probe_item_a_key;
  logic [255:0]               probe_item_b_key;
  logic [127:0]               probe_ctr;  // counter register: SCI || PN || counter
  logic                       probe_started;  // the frame emitting items has started to leave
  logic [127:0]               probe_item_a_ctr;
  logic [127:0]               probe_item_b_ctr;
  // AXI4-Stream ingress and egress
  logic                       s_tvalid;
  logic                       s_tready;
  logic [DataWidth-1:0]       s_tdata;
  logic [DataBytes-1:0]       s_tkeep;
  logic                       s_tlast;
  logic [SidebandBits-1:0]    s_tuser;
  logic                       m_tvalid;
  logic                       m_tready;
  logic [DataWidth-1:0]       m_tdata;
  logic [DataBytes-1:0]       m_tkeep;
  logic                       m_tlast;
  logic [EgressStatusBits-1:0] m_tuser;
  // context store
  logic                       start_req_valid;
  logic                       start_req_ready;
  logic                       start_hold;  // no start taken in the next cycle
  logic                       gap_req;  // the core asks for a cycle without a slot
  jice_inl_start_req_t        start_req;
  logic                       start_rsp_valid;
  logic                       start_rsp_ready;
  jice_inl_start_rsp_t        start_rsp;
  jice_ctx_t                  start_rsp_ctx;
  logic                       end_req_valid;
  logic                       end_req_ready;
  jice_inl_end_req_t          end_req;
  logic                       end_rsp_valid;
  logic                       end_rsp_ready;
  jice_inl_end_rsp_t          end_rsp;
  // crypto core
  logic                       item_valid;
  logic                       item_ready;
  jice_item_t                 item;
  logic                       item_j0;
  logic [127:0]               icv;
  jice_aes_op_t               aes_op;
  logic                       hpow_valid;
  logic                       hpow_ready;
  jice_hpow_t                 hpow;
  logic                       oblk_valid;
  logic                       oblk_ready;
  jice_oblk_t                 oblk;
  logic                       res_valid;
  logic                       res_ready;
  jice_jres_t                 res;
  logic                       busy;
  // register file
  logic [31:0]                cnt_protected;
  logic [31:0]                cnt_validated;
  logic [31:0]                cnt_icv_fail;
  logic [31:0]                cnt_replay_fail;
  logic [31:0]                cnt_err;
  logic                       idle;

endinterface : jice_tb_inl_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
