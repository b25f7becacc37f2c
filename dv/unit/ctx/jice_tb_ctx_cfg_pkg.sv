// Configuration of the context store unit testbench. The port types of the design are declared
// from the configuration the testbench instantiates (TbCfg of jice_tb_cfg_pkg, the test's
// CONFIG); the sizes the test classes check against are the specification's (Spec* values and
// doc/ctx.rst: key word layout, latencies), and so are the key-load port's encodings and the
// usage policy (jice_ref_spec of the reference model), never taken from the RTL packages. The
// RTL's encodings are compared with them at elaboration (jice_ref_spec_check in the interface).
`include "jice_cfg_types.svh"
// Each class uses a subset of the types and sizes
/* verilator lint_off UNUSEDPARAM */
package jice_tb_ctx_cfg_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::jice_ref_spec;

  `JICE_CFG_TYPEDEFS(TbCfg)

  // Key-load port of the programming model ("Key-load port"): operations, key sizes, response
  // codes, the usage policy and the request the test builds; the agent puts it on the design's
  // port field by field
  typedef jice_ref_spec::kl_op_e kl_op_e;
  typedef jice_ref_spec::key_size_e key_size_e;
  typedef jice_ref_spec::kl_status_e kl_status_e;
  typedef jice_ref_spec::policy_t policy_t;

  localparam kl_op_e KL_INSTALL = jice_ref_spec::KL_INSTALL;
  localparam kl_op_e KL_ZERO_ONE = jice_ref_spec::KL_ZERO_ONE;
  localparam kl_op_e KL_ZERO_ALL = jice_ref_spec::KL_ZERO_ALL;
  localparam kl_op_e KL_SET_TX_PN = jice_ref_spec::KL_SET_TX_PN;
  localparam kl_op_e KL_SET_RX_PN = jice_ref_spec::KL_SET_RX_PN;
  localparam kl_op_e KL_READ_PN = jice_ref_spec::KL_READ_PN;
  localparam key_size_e KEY_128 = jice_ref_spec::KEY_128;
  localparam key_size_e KEY_192 = jice_ref_spec::KEY_192;
  localparam key_size_e KEY_256 = jice_ref_spec::KEY_256;
  localparam kl_status_e KLR_OK = jice_ref_spec::KLR_OK;
  localparam kl_status_e KLR_BAD_CTX = jice_ref_spec::KLR_BAD_CTX;
  localparam kl_status_e KLR_BAD_SIZE = jice_ref_spec::KLR_BAD_SIZE;
  localparam kl_status_e KLR_BAD_OP = jice_ref_spec::KLR_BAD_OP;
  localparam kl_status_e KLR_BAD_PN = jice_ref_spec::KLR_BAD_PN;
  localparam kl_status_e KLR_BAD_WINDOW = jice_ref_spec::KLR_BAD_WINDOW;
  localparam kl_status_e KLR_ECC_ERR = jice_ref_spec::KLR_ECC_ERR;
  localparam int unsigned KlOpBits = jice_ref_spec::KlOpBits;
  localparam int unsigned KlStatusBits = jice_ref_spec::KlStatusBits;

  typedef struct packed {
    kl_op_e                                   op;
    bit [jice_ref_spec::CtxBits-1:0]          ctx;
    key_size_e                                key_size;
    bit [jice_ref_spec::KeyBits-1:0]          key;
    bit                                       xpn;
    bit [jice_ref_spec::SciBits-1:0]          sci;
    bit [jice_ref_spec::SsciBits-1:0]         ssci;
    bit [jice_ref_spec::SaltBits-1:0]         salt;
    bit [jice_ref_spec::ReplayWindowBits-1:0] replay_window;
    bit [jice_ref_spec::NextPnBits-1:0]       next_pn;
    policy_t                                  policy;
  } kl_req_t;

  localparam int unsigned NumContexts = SpecNumContexts;
  localparam int unsigned GhashLanes = SpecGhashLanes;
  localparam int unsigned MaxJobs = SpecMaxJobs;
  localparam bit [2:0] KeySizes = SpecAesKeySizes;
  localparam int unsigned CtxIdxWidth = (SpecNumContexts > 1) ? $clog2(SpecNumContexts) : 1;
  // Key word (doc/ctx.rst, "Context word layout" and "ECC"): key, q H powers, 114 control bits,
  // then 8 check bits per code word of 64 data bits, rounded up to whole 256-bit columns
  localparam int unsigned WordUsedBits = 256 + 128 * SpecGhashLanes + 114;
  localparam int unsigned EccCheckBits = 8;
  localparam int unsigned KeyEccWords = (WordUsedBits + 63) / 64;
  localparam int unsigned KeyEccLsb = WordUsedBits;
  localparam int unsigned WordWidth =
      ((WordUsedBits + EccCheckBits * KeyEccWords + 255) / 256) * 256;
  localparam int unsigned CtrlLsb = 256 + 128 * SpecGhashLanes;
  // PN word: 163 data bits in three code words (63:0, 127:64, 162:128), check bits from 163
  localparam int unsigned PnDataBits = 163;
  localparam int unsigned PnEccWords = 3;
  localparam int unsigned PnRamWidth = PnDataBits + EccCheckBits * PnEccWords;
  // Storage of the ASAP7 mapping (doc/ctx.rst, "ECC", test backdoor): the macro index S in the
  // wrapper's candidate list and the macro width; the PN RAM of body-controller stays in flops
  localparam bit IsZonalGateway = (SpecNumContexts == 256);
  localparam bit PnInMacro = (SpecNumContexts * PnRamWidth > 4096);
  localparam int unsigned KeyMacroSel = IsZonalGateway ? 0 : 1;
  localparam int unsigned KeyMacroWidth = 256;
  localparam int unsigned KeyMacroCols = WordWidth / KeyMacroWidth;
  // PN RAM: zonal-gateway three fakeram_256x64 columns (S = 4), mid one fakeram7_64x256 (S = 1)
  localparam int unsigned PnMacroSel = IsZonalGateway ? 4 : 1;
  localparam int unsigned PnMacroWidth = IsZonalGateway ? 64 : 256;
  localparam int unsigned PnMacroCols = (PnRamWidth + PnMacroWidth - 1) / PnMacroWidth;
  // Rounds of independent products of the H-power computation: ceil(log2 q)
  localparam int unsigned HpowRounds = (SpecGhashLanes > 1) ? $clog2(SpecGhashLanes) : 0;
  // PN state (doc/inline.rst, doc/ctx.rst): 65-bit PNs; past the suite's last PN (2^32 - 1 or
  // 2^64 - 1) the transmit PN is exhausted; XPN replay windows up to 2^30; the thresholds' reset
  // values (INL_PN_THRESH, INL_XPN_THRESH)
  localparam bit [64:0] PnEnd32 = 65'h0_0000_0001_0000_0000;
  localparam bit [64:0] PnEnd64 = 65'h1_0000_0000_0000_0000;
  localparam bit [31:0] XpnMaxWindow = 32'h4000_0000;
  localparam bit [31:0] SpecPnThreshReset = 32'hC000_0000;
  localparam bit [63:0] SpecXpnThreshReset = 64'hC000_0000_0000_0000;
  // Frame end of a validated frame (doc/ctx.rst, "Inline frame start and frame end"): taken at
  // most InlEndWaitMax cycles after the port first offers it, answered EndRspCycles cycles after
  // it is taken; the store takes at most one per EndRspCycles + 1 cycles and none while its end
  // response is not taken
  localparam int unsigned InlEndWaitMax = 4;
  localparam int unsigned EndRspCycles = 2;

  // Address fold of the check bits (doc/ctx.rst, "ECC"): code word w of context c is stored
  // with its seven Hamming check bits XOR F = (c >> (w mod 2)) XOR w, its parity bit XOR the
  // parity of F; the PN word's code words have the word index 64 + i
  localparam int unsigned EccPnWordBase = 64;

  function automatic bit [EccCheckBits-1:0] ecc_fold(int unsigned w, int unsigned c);
    bit [6:0] f;
    f = 7'((c >> (w % 2)) & 'h7f) ^ 7'(w);
    return {^f, f};
  endfunction

  // The key RAM word of context c after a zeroize: zero data, check bits the address fold
  function automatic bit [WordWidth-1:0] zero_key_word(int unsigned c);
    bit [WordWidth-1:0] w;
    w = '0;
    for (int unsigned i = 0; i < KeyEccWords; i++)
    w[KeyEccLsb+EccCheckBits*i+:EccCheckBits] = ecc_fold(i, c);
    return w;
  endfunction

  // The RAM output holds the zero word of some context (the purge read or a requester's read
  // after a sweep)
  function automatic bit is_zero_key_word(bit [WordWidth-1:0] w);
    for (int unsigned c = 0; c < NumContexts; c++) if (w == zero_key_word(c)) return 1'b1;
    return 1'b0;
  endfunction

endpackage : jice_tb_ctx_cfg_pkg
/* verilator lint_on UNUSEDPARAM */
