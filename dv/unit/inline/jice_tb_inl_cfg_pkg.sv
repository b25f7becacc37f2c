// Configuration of the inline port unit testbench. The port types of the design are declared
// from the configuration the testbench instantiates (TbCfg of jice_tb_cfg_pkg, the test's
// CONFIG); the records exchanged with the context store and the core come from jice_inl_pkg and
// jice_pkg, as the port's interface. Every size and limit that the test classes check against
// is typed in from the specification (doc/inline.rst, doc/architecture.rst, doc/budget.rst) or
// derived from the Spec* values, and every encoding they drive or expect (sideband word, egress
// status, modes, key sizes, usage policy, the status of a frame result) is the specification's
// (jice_ref_spec of the reference model), never taken from the RTL packages; the interface's
// jice_ref_spec_check fails the build when an RTL encoding differs.
`include "jice_cfg_types.svh"
// Each class uses a subset of the types and sizes
/* verilator lint_off UNUSEDPARAM */
package jice_tb_inl_cfg_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::jice_ref_spec;

  `JICE_CFG_TYPEDEFS(TbCfg)

  // Encodings of the specification (jice_ref_spec): the sideband word and the egress status
  // the test builds and expects, the modes, key sizes, usage policy and the frame result status
  typedef jice_ref_spec::sideband_t sb_t;
  typedef jice_ref_spec::egress_status_t es_t;
  typedef jice_ref_spec::egress_word_t es_word_t;
  typedef jice_ref_spec::key_size_e key_size_e;
  typedef jice_ref_spec::policy_t policy_t;
  typedef enum bit [1:0] {
    INL_INTEGRITY = jice_ref_spec::InlModeIntegrity,
    INL_CONF      = jice_ref_spec::InlModeConf,
    INL_CONF_OFS  = jice_ref_spec::InlModeConfOfs
  } inl_mode_e;

  localparam key_size_e KEY_128 = jice_ref_spec::KEY_128;
  localparam key_size_e KEY_192 = jice_ref_spec::KEY_192;
  localparam key_size_e KEY_256 = jice_ref_spec::KEY_256;
  localparam int unsigned KeySizeBits = jice_ref_spec::KeySizeBits;
  localparam int unsigned SidebandBits = jice_ref_spec::SidebandBits;
  localparam int unsigned EgressStatusBits = jice_ref_spec::EgressStatusBits;
  localparam int unsigned CtxBits = jice_ref_spec::CtxBits;
  localparam int unsigned StatusBits = $bits(jice_ref_spec::status_e);
  localparam bit [StatusBits-1:0] StOk = jice_ref_spec::ST_OK;
  localparam bit [StatusBits-1:0] StAuthFail = jice_ref_spec::ST_AUTH_FAIL;

  // Stream word
  localparam int unsigned DataWidth = SpecDataWidth;
  localparam int unsigned DataBytes = SpecDataWidth / 8;
  localparam int unsigned GhashLanes = SpecGhashLanes;
  localparam int unsigned GhashMulStages = SpecGhashMulStages;

  // Frame format and limits (doc/inline.rst, sections "Frame format", "GCM mapping", "Errors")
  localparam int unsigned SpecAadLenMin = 20;
  localparam int unsigned SpecAadLenMax = 64;
  localparam int unsigned SpecConfOffsetMax = 127;
  localparam int unsigned SpecFrameMaxBytes = 16383;
  localparam int unsigned SpecIcvBytes = 16;
  localparam int unsigned SpecPnOffset = 16;
  localparam bit [31:0] SpecPnThreshReset = 32'hC000_0000;
  // Inline latency target at zonal-gateway (requirements): first ingress beat -> first egress
  // beat of a protected frame with AES-256, and the ICV after the last payload beat
  localparam int unsigned SpecFirstBeatTarget = 72;
  localparam int unsigned SpecIcvTarget = 16;

  // Crypto core stand-in: AES latency (the AES-256 pipeline of doc/budget.rst at zonal-gateway;
  // the testbench lengthens it at body-controller), output block LA + 1 after its item, frame
  // result LA + q + L + 1 after the LEN item (doc/inline.rst, "Latency and priority")
  localparam int unsigned SpecAes256Latency = 56;
  // Context store (doc/ctx.rst, "Inline frame start and frame end"): a frame start is answered
  // 2 cycles after it is taken; a frame end is taken at most EndWaitMax cycles after the port
  // first offers it and answered exactly 2 cycles after it is taken
  localparam int unsigned SpecStartRspCycles = 2;
  localparam int unsigned SpecEndWaitMax = 4;
  localparam int unsigned SpecEndRspCycles = 2;

endpackage : jice_tb_inl_cfg_pkg
/* verilator lint_on UNUSEDPARAM */
