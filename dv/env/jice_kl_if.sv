// Key-load port of jice_top (core clock domain): request from the HSM side, response back. An
// install also carries the cipher suite (XPN with SSCI and salt, else the SCI), the replay window,
// the initial PN and the usage policy; the PN operations answer with the context's PN state.
//
// The signals are plain vectors of the widths of the programming model ("Key-load port";
// jice_env_spec_pkg), not the RTL's types: the encodings the testbench drives and expects are the
// specification's, and jice_ref_spec_check fails the build when the RTL's differ.
// The testbench drives the request and the response ready through the clocking block cb, which
// also samples a cycle count (the cycle of the edge before the sample). The
// properties check the valid/ready contract on both directions: a request or response that is
// offered stays offered, with a stable payload, until it is taken.
interface jice_kl_if (
  input logic clk,
  input logic rst_n
);

  `include "jice_assert.svh"

  import jice_env_spec_pkg::*;

  logic                        req_valid;
  logic                        req_ready;
  logic [        KlOpBits-1:0] req_op;
  logic [       KlCtxBits-1:0] req_ctx;
  logic [     KeySizeBits-1:0] req_key_size;
  logic [         KeyBits-1:0] req_key;
  logic                        req_xpn;
  logic [         SciBits-1:0] req_sci;
  logic [        SsciBits-1:0] req_ssci;
  logic [        SaltBits-1:0] req_salt;
  logic [ReplayWindowBits-1:0] req_replay_window;
  logic [      NextPnBits-1:0] req_next_pn;
  logic [     PolicyWidth-1:0] req_policy;
  logic                        rsp_valid;
  logic                        rsp_ready;
  logic [        KlOpBits-1:0] rsp_op;
  logic [       KlCtxBits-1:0] rsp_ctx;
  logic [    KlStatusBits-1:0] rsp_status;
  logic                        rsp_xpn;
  logic [     PnStateBits-1:0] rsp_tx_next_pn;
  logic [     PnStateBits-1:0] rsp_rx_lowest_pn;
  // core clock cycles since time 0 (the same count as the AXI4 interface's), for time stamps
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output req_valid, req_op, req_ctx, req_key_size, req_key, req_xpn, req_sci, req_ssci;
    output req_salt, req_replay_window, req_next_pn, req_policy, rsp_ready;
    input req_ready, rsp_valid, rsp_op, rsp_ctx, rsp_status, rsp_xpn, rsp_tx_next_pn;
    input rsp_rx_lowest_pn, rst_n, cycle;
  endclocking

  // the request's payload, one vector for the stability checks
  logic [$bits(
{req_op, req_ctx, req_key_size, req_key, req_xpn, req_sci, req_ssci, req_salt,
                req_replay_window, req_next_pn, req_policy}
)-1:0] req_payload;

  assign req_payload = {
    req_op,
    req_ctx,
    req_key_size,
    req_key,
    req_xpn,
    req_sci,
    req_ssci,
    req_salt,
    req_replay_window,
    req_next_pn,
    req_policy
  };

  `JICE_ASSERT(KlReqStable_A, req_valid && !req_ready |=> req_valid && $stable(req_payload), clk,
               rst_n)
  `JICE_ASSERT(KlRspStable_A,
               rsp_valid && !rsp_ready |=> rsp_valid && $stable
               ({rsp_op, rsp_ctx, rsp_status, rsp_xpn, rsp_tx_next_pn, rsp_rx_lowest_pn}), clk,
               rst_n)

endinterface : jice_kl_if
