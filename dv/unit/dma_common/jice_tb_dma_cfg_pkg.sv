// Configuration of the DMA unit testbenches. The stream types of the design's ports are declared
// from the configuration the testbench instantiates (TbCfg of jice_tb_cfg_pkg, the test's
// CONFIG), so that the interfaces carry the design's layouts. The sizes that the test classes,
// the checkers and the slaves use are derived from the specification's configuration table (the
// Spec* values of jice_tb_cfg_pkg), not from RTL packages; the testbench tops fail the build when
// the two differ. The codes, widths and protocol constants that the classes drive and expect
// (completion status and detail codes, field widths, AXI4 encodings and limits) are typed in here
// from the specification; jice_tb_dma_spec_check (in the port interfaces) fails the build,
// naming the field, when the RTL package's value differs.
`include "jice_cfg_types.svh"
// Each test uses a subset of the types and sizes
/* verilator lint_off UNUSEDPARAM */
package jice_tb_dma_cfg_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;

  // Widths of the architecture specification ("Configuration parameters", "Interfaces between
  // units") and of the programming model (descriptor and completion fields), declared before the
  // port types, which take them (equal to the RTL's, or the build fails)
  localparam int unsigned AddrWidth = SpecAddrWidth;  // AXI4 address and pointer bits
  localparam int unsigned IdWidth = SpecIdWidth;  // AXI4 ID bits
  localparam int unsigned LenWidth = 16;  // AAD, text and segment bytes
  localparam int unsigned IdxWidth = 16;  // descriptor index (completion IDX)
  localparam int unsigned UserWidth = 8;  // user field of a read request
  localparam int unsigned BlockBytes = 16;  // one AES block
  localparam int unsigned BlkCntWidth = 5;  // bytes of one output block, 1..16
  localparam int unsigned CplBytes = 16;  // completion record
  localparam int unsigned MaxListEntries = 8;  // entries of a gather or scatter list

  // Completion status and ST_MALFORMED detail codes (programming model, "Status codes")
  typedef enum bit [7:0] {
    ST_OK          = 8'h00,
    ST_AUTH_FAIL   = 8'h01,
    ST_RD_ERR      = 8'h02,
    ST_WR_ERR      = 8'h03,
    ST_MALFORMED   = 8'h04,
    ST_NO_KEY      = 8'h05,
    ST_DESC_RD_ERR = 8'h06,
    ST_POLICY      = 8'h07,
    ST_CTX_ERR     = 8'h08
  } status_e;

  typedef enum bit [7:0] {
    MAL_NONE      = 8'h00,
    MAL_RESERVED  = 8'h01,
    MAL_IV_LEN    = 8'h02,
    MAL_TAG_LEN   = 8'h03,
    MAL_CTX       = 8'h04,
    MAL_GMAC_TEXT = 8'h05,
    MAL_ADDR      = 8'h06,
    MAL_LIST      = 8'h07,
    MAL_CMAC_AAD  = 8'h08,
    MAL_CMAC_IV   = 8'h09,
    MAL_MAC_LEN   = 8'h0A,
    MAL_CMAC_GMAC = 8'h0B
  } detail_e;

  // Tag lengths of a GCM job (4, 8, 12..16) and MAC lengths of a CMAC job (programming model,
  // "AES-CMAC jobs"): the write DMA writes 1..16 tag bytes
  localparam int unsigned MacMinBytes = 1;
  localparam int unsigned MacMaxBytes = 16;

  // AXI4 encodings and limits (AMBA AXI4; bursts of up to 16 beats, no 4 KiB crossing)
  localparam bit [1:0] AxiBurstIncr = 2'b01;
  localparam bit [1:0] AxiRespOkay = 2'b00;
  localparam bit [1:0] AxiRespExOkay = 2'b01;
  localparam bit [1:0] AxiRespSlv = 2'b10;
  localparam bit [1:0] AxiRespDec = 2'b11;
  localparam int unsigned AxiMaxBurstBeats = 16;
  localparam int unsigned AxiPageBytes = 4096;

  `JICE_CFG_TYPEDEFS(TbCfg)

  // Bus and stream word bits and bytes, write strobe bits
  localparam int unsigned DataWidth = SpecDataWidth;
  localparam int unsigned DataBytes = SpecDataWidth / 8;
  localparam int unsigned StrbWidth = SpecDataWidth / 8;
  // Byte count of one stream word, 0..DataBytes
  localparam int unsigned BeatCntWidth = $clog2(DataBytes + 1);
  // Queue number and job tag fields
  localparam int unsigned QueueWidth = (SpecNumQueues > 1) ? $clog2(SpecNumQueues) : 1;
  localparam int unsigned JobTagWidth = (SpecMaxJobs > 1) ? $clog2(SpecMaxJobs) : 1;

endpackage : jice_tb_dma_cfg_pkg
/* verilator lint_on UNUSEDPARAM */
