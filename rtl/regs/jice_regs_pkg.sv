// Register file definitions: APB offsets and field positions of the register map, and the
// messages that cross between the APB and core clock domains through jice_hs_cdc.
//
// The register map source rtl/regs/jice_regs.rdl is the reference for every offset and field;
// the register test (dv/top/top_regs) checks this RTL against the map generated from it. The
// crossing messages whose widths follow the configuration are declared in each module from its
// Cfg by jice_regs_types.svh.
package jice_regs_pkg;

  import jice_pkg::*;

  localparam int unsigned ApbAddrWidth = 12;

  // ---------------------------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegErrInfo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegErrIdx = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCoal = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegInlPnThresh = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegInlPnCtx = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegInlXpnThreshLo = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegInlXpnThreshHi = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegInlProtected = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegInlValidated = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegInlIcvFail = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegInlReplayFail = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegInlErr = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegBusStale = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegCtxEccCorr = 12'h078;

  localparam logic [31:0] IdValue = 32'h4A49_4345;  // "JICE"
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // CONFIG fields
  localparam int unsigned CfgQueuesLsb = 0;  // [3:0]
  localparam int unsigned CfgCtxLsb = 4;  // [11:4] NumContexts - 1
  localparam int unsigned CfgLanesLsb = 12;  // [15:12]
  localparam int unsigned CfgData128Bit = 16;
  localparam int unsigned CfgUnrolledBit = 17;
  localparam int unsigned CfgKeySizesLsb = 18;  // [20:18]

  // STATUS fields
  localparam int unsigned StatusIdleBit = 0;
  localparam int unsigned StatusKlBusyBit = 1;

  // IRQ_STATUS and IRQ_ENABLE fields
  localparam int unsigned IrqCplLsb = 0;  // [7:0], one bit per queue
  localparam int unsigned IrqErrBit = 8;
  localparam int unsigned IrqAuthBit = 9;
  localparam int unsigned IrqInlPnBit = 10;
  localparam int unsigned IrqStaleBit = 11;
  localparam int unsigned IrqCtxEccBit = 12;
  localparam int unsigned IrqBits = 13;
  localparam int unsigned IrqCplBits = 8;

  // ERR_INFO fields
  localparam int unsigned ErrInfoStatusLsb = 0;  // [7:0]
  localparam int unsigned ErrInfoDetailLsb = 8;  // [15:8]
  localparam int unsigned ErrInfoQueueLsb = 16;  // [23:16]
  localparam int unsigned ErrInfoValidBit = 31;

  // INL_PN_THRESH reset value and INL_PN_CTX fields
  localparam logic [31:0] PnThreshReset = 32'hC000_0000;
  // INL_XPN_THRESH_LO and _HI reset values (0xC000_0000_0000_0000)
  localparam logic [31:0] XpnThreshLoReset = 32'h0000_0000;
  localparam logic [31:0] XpnThreshHiReset = 32'hC000_0000;
  localparam int unsigned PnCtxCtxLsb = 0;  // [7:0]
  localparam int unsigned PnCtxValidBit = 31;

  // ---------------------------------------------------------------------------------------------
  // Queue registers: queue n at QueueBase + n * 2^QueueStrideLog2
  // ---------------------------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] QueueBase = 12'h100;
  localparam int unsigned QueueStrideLog2 = 6;
  localparam int unsigned QueueOffsWidth = QueueStrideLog2;

  localparam logic [QueueOffsWidth-1:0] RegQCtrl = 6'h00;
  localparam logic [QueueOffsWidth-1:0] RegQStatus = 6'h04;
  localparam logic [QueueOffsWidth-1:0] RegQRingSize = 6'h08;
  localparam logic [QueueOffsWidth-1:0] RegQDbaseLo = 6'h10;
  localparam logic [QueueOffsWidth-1:0] RegQDbaseHi = 6'h14;
  localparam logic [QueueOffsWidth-1:0] RegQCbaseLo = 6'h18;
  localparam logic [QueueOffsWidth-1:0] RegQCbaseHi = 6'h1C;
  localparam logic [QueueOffsWidth-1:0] RegQProd = 6'h20;
  localparam logic [QueueOffsWidth-1:0] RegQCons = 6'h24;
  localparam logic [QueueOffsWidth-1:0] RegQCpl = 6'h28;
  localparam logic [QueueOffsWidth-1:0] RegQCoal = 6'h2C;

  // Q_CTRL fields
  localparam int unsigned QCtrlEnableBit = 0;
  localparam int unsigned QCtrlFlushBit = 1;
  localparam int unsigned QCtrlWeightLsb = 8;  // [11:8]

  // Q_COAL fields
  localparam int unsigned CoalCountLsb = 0;  // [7:0]
  localparam int unsigned CoalCountWidth = 8;
  localparam int unsigned CoalTimeoutLsb = 8;  // [31:8], core cycles
  localparam int unsigned CoalTimeoutWidth = 24;

  // Q_STATUS fields
  localparam int unsigned QStatusBusyBit = 0;
  localparam int unsigned QStatusFlushedBit = 1;

  // Ring base alignment: descriptor ring 64 bytes, completion ring 16 bytes
  localparam logic [31:0] DbaseLoMask = 32'hFFFF_FFC0;
  localparam logic [31:0] CbaseLoMask = 32'hFFFF_FFF0;
  // Bits of the _HI registers that exist: base bits [AddrWidth-1:32]
  localparam logic [31:0] BaseHiMask = (AddrWidth > 32) ?
      32'((64'd1 << (AddrWidth - 32)) - 64'd1) : 32'd0;
  localparam logic [3:0] RingSizeReset = 4'(MinRingLog2);

  // ---------------------------------------------------------------------------------------------
  // Crossing messages
  // ---------------------------------------------------------------------------------------------
  // Operation of a request from the APB domain to the core-domain register block. Writes carry
  // the register value already masked to its fields; reads return the value in the response.
  typedef enum logic [4:0] {
    CDC_CTRL_WR       = 5'd0,   // data[0]: global enable
    CDC_QCTRL_WR      = 5'd1,   // data[0] enable, data[1] flush pulse, data[11:8] weight
    CDC_RSIZE_WR      = 5'd2,
    CDC_DBASE_LO_WR   = 5'd3,
    CDC_DBASE_HI_WR   = 5'd4,
    CDC_CBASE_LO_WR   = 5'd5,
    CDC_CBASE_HI_WR   = 5'd6,
    CDC_PROD_WR       = 5'd7,
    CDC_QCOAL_WR      = 5'd8,   // data[7:0] count, data[31:8] time-out
    CDC_PN_THRESH_WR  = 5'd9,
    CDC_IRQ_W1C       = 5'd10,  // IRQ_STATUS bits written 1: the CPL bits restart coalescing
    CDC_STATUS_RD     = 5'd11,
    CDC_QSTATUS_RD    = 5'd12,
    CDC_QCONS_RD      = 5'd13,
    CDC_QCPL_RD       = 5'd14,
    CDC_INL_PROT_RD   = 5'd15,
    CDC_INL_VAL_RD    = 5'd16,
    CDC_INL_ICV_RD    = 5'd17,
    CDC_INL_REPLAY_RD = 5'd18,
    CDC_INL_ERR_RD    = 5'd19,
    CDC_STALE_RD      = 5'd20,
    CDC_ECC_CORR_RD   = 5'd21,
    CDC_XPN_THRESH_LO_WR = 5'd22,
    CDC_XPN_THRESH_HI_WR = 5'd23
  } jice_regs_op_e;

  // Response of the core-domain register block: read data, zero for writes
  typedef logic [31:0] jice_regs_rsp_t;

endpackage : jice_regs_pkg
