// Testbench configuration: a mid-range configuration that is not shipped (128-bit, iterative
// AES-128 only, q = 2, L = 1, 64 contexts, four queues), to show that the parameters work
// beyond the two shipped values.
//
// Compiled in place of the other jice_tb_cfg_*_pkg.sv files (each declares jice_tb_cfg_pkg); the
// test's CONFIG picks one. TbCfg is the configuration the testbench instantiates. The Spec*
// constants are typed in from the configuration table of the architecture specification, not
// taken from the RTL packages: the reference model, the checkers and the agents use them;
// TbCfgMatchesSpec_A (tb_jice_top) fails the build when the RTL configuration value differs.
/* verilator lint_off DECLFILENAME */
package jice_tb_cfg_pkg;
  /* verilator lint_on DECLFILENAME */

  import jice_cfg_pkg::*;

  localparam string ConfigName = "mid-range test configuration (not shipped)";
  localparam jice_cfg_t TbCfg = '{
    DataWidth: 128,
    NumQueues: 4,
    NumContexts: 64,
    PrefetchDepth: 2,
    MaxJobs: 16,
    MaxReadBursts: 8,
    RobBeats: 64,
    AesUnrolled: 1'b0,
    AesKeySizes: 3'b001,
    GhashLanes: 2,
    GhashMulStages: 1,
    InlFrameBytes: 2000,
    SecureRegs: 1'b0
  };

  localparam int unsigned SpecDataWidth = 128;
  localparam int unsigned SpecNumQueues = 4;
  localparam int unsigned SpecNumContexts = 64;
  localparam int unsigned SpecPrefetchDepth = 2;
  localparam int unsigned SpecMaxJobs = 16;
  localparam int unsigned SpecMaxReadBursts = 8;
  localparam int unsigned SpecRobBeats = 64;
  localparam bit SpecAesUnrolled = 1'b0;
  localparam bit [2:0] SpecAesKeySizes = 3'b001;
  localparam int unsigned SpecGhashLanes = 2;
  localparam int unsigned SpecGhashMulStages = 1;
  localparam int unsigned SpecInlFrameBytes = 2000;
  localparam bit SpecSecureRegs = 1'b0;  // the SecureRegs = 0 build (PPROT not checked)
  // Widths that the architecture specification fixes for every configuration (section
  // "Configuration parameters"): AXI4 address and descriptor pointer bits, AXI4 ID bits;
  // jice_ref_spec_check and the unit testbenches' checks compare them with jice_pkg
  localparam int unsigned SpecAddrWidth = 48;
  localparam int unsigned SpecIdWidth = 4;

  // 1 when the RTL's configuration value matches the specification's table
  localparam bit TbCfgMatchesSpec = (TbCfg.DataWidth == SpecDataWidth) &&
      (TbCfg.NumQueues == SpecNumQueues) && (TbCfg.NumContexts == SpecNumContexts) &&
      (TbCfg.PrefetchDepth == SpecPrefetchDepth) && (TbCfg.MaxJobs == SpecMaxJobs) &&
      (TbCfg.MaxReadBursts == SpecMaxReadBursts) && (TbCfg.RobBeats == SpecRobBeats) &&
      (TbCfg.AesUnrolled == SpecAesUnrolled) && (TbCfg.AesKeySizes == SpecAesKeySizes) &&
      (TbCfg.GhashLanes == SpecGhashLanes) && (TbCfg.GhashMulStages == SpecGhashMulStages) &&
      (TbCfg.InlFrameBytes == SpecInlFrameBytes) && (TbCfg.SecureRegs == SpecSecureRegs);

endpackage : jice_tb_cfg_pkg
