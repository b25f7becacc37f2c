// Configuration package: zonal-gateway.
//
// Compiled in place of jice_cfg_bc_pkg.sv (both declare package jice_cfg_pkg); the file list of
// the configuration picks one. Every width and count that shapes a shared type lives here, so that
// the types of jice_pkg follow the configuration. Legal ranges are in the architecture
// specification, section "Configuration parameters", and are checked at elaboration in the units.
// The file name names the configuration; both files declare jice_cfg_pkg.
/* verilator lint_off DECLFILENAME */
package jice_cfg_pkg;
  /* verilator lint_on DECLFILENAME */

  localparam string ConfigName = "zonal-gateway";

  // Bus and stream widths
  localparam int unsigned DataWidth = 128;  // AXI4 data and AXI4-Stream tdata bits (128 or 64)
  localparam int unsigned AddrWidth = 48;  // AXI4 address bits
  localparam int unsigned IdWidth = 4;  // AXI4 ID bits

  // Look-aside resources
  localparam int unsigned NumQueues = 8;  // descriptor rings
  localparam int unsigned NumContexts = 256;  // key contexts
  localparam int unsigned PrefetchDepth = 4;  // descriptors prefetched per queue
  localparam int unsigned MaxJobs = 32;  // job tags in flight between formatter and write DMA

  // Read DMA
  localparam int unsigned MaxReadBursts = 16;  // outstanding read bursts
  localparam int unsigned RobBeats = 128;  // reorder buffer depth in data beats

  // Crypto core
  localparam bit AesUnrolled = 1'b1;  // 1: unrolled pipeline, 0: iterative round
  localparam bit [2:0] AesKeySizes = 3'b111;  // supported sizes {256, 192, 128}
  localparam int unsigned GhashLanes = 4;  // q
  localparam int unsigned GhashMulStages = 4;  // L, multiplier pipeline stages (L <= q)

endpackage : jice_cfg_pkg
