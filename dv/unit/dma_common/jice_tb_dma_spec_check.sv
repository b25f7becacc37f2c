// Elaboration-time comparison of the RTL packages with the specification's constants that the
// DMA unit testbenches type in (jice_tb_dma_cfg_pkg): completion status and detail codes, field
// widths and the AXI4 encodings and limits they drive and expect. A difference fails the build
// with the field's name and both values. An interface without ports, instantiated by the port
// interfaces of the read and write DMA testbenches; it holds no signal.
`include "jice_tb_spec_check.svh"
interface jice_tb_dma_spec_check;

  import jice_tb_dma_cfg_pkg::*;

  // Widths
  `JICE_SPEC_VALUE(AddrWidth_A, "AddrWidth", jice_pkg::AddrWidth, AddrWidth)
  `JICE_SPEC_VALUE(IdWidth_A, "IdWidth", jice_pkg::IdWidth, IdWidth)
  `JICE_SPEC_VALUE(LenWidth_A, "LenWidth", jice_pkg::LenWidth, LenWidth)
  `JICE_SPEC_VALUE(IdxWidth_A, "IdxWidth", jice_pkg::IdxWidth, IdxWidth)
  `JICE_SPEC_VALUE(UserWidth_A, "read request UserWidth", jice_pkg::UserWidth, UserWidth)
  `JICE_SPEC_VALUE(BlockBytes_A, "BlockBytes", jice_pkg::BlockBytes, BlockBytes)
  `JICE_SPEC_VALUE(BlkCntWidth_A, "BlkCntWidth", jice_pkg::BlkCntWidth, BlkCntWidth)
  `JICE_SPEC_VALUE(CplBytes_A, "CplBytes", jice_pkg::CplBytes, CplBytes)
  `JICE_SPEC_VALUE(MaxListEntries_A, "MaxListEntries", jice_pkg::MaxListEntries, MaxListEntries)

  // Completion status and ST_MALFORMED detail codes
  `JICE_SPEC_VALUE(StatusWidth_A, "completion STATUS width", $bits(jice_pkg::jice_status_e),
                   $bits(status_e))
  `JICE_SPEC_VALUE(StOk_A, "ST_OK", jice_pkg::ST_OK, ST_OK)
  `JICE_SPEC_VALUE(StAuthFail_A, "ST_AUTH_FAIL", jice_pkg::ST_AUTH_FAIL, ST_AUTH_FAIL)
  `JICE_SPEC_VALUE(StRdErr_A, "ST_RD_ERR", jice_pkg::ST_RD_ERR, ST_RD_ERR)
  `JICE_SPEC_VALUE(StWrErr_A, "ST_WR_ERR", jice_pkg::ST_WR_ERR, ST_WR_ERR)
  `JICE_SPEC_VALUE(StMalformed_A, "ST_MALFORMED", jice_pkg::ST_MALFORMED, ST_MALFORMED)
  `JICE_SPEC_VALUE(StNoKey_A, "ST_NO_KEY", jice_pkg::ST_NO_KEY, ST_NO_KEY)
  `JICE_SPEC_VALUE(StDescRdErr_A, "ST_DESC_RD_ERR", jice_pkg::ST_DESC_RD_ERR, ST_DESC_RD_ERR)
  `JICE_SPEC_VALUE(StPolicy_A, "ST_POLICY", jice_pkg::ST_POLICY, ST_POLICY)
  `JICE_SPEC_VALUE(StCtxErr_A, "ST_CTX_ERR", jice_pkg::ST_CTX_ERR, ST_CTX_ERR)
  `JICE_SPEC_VALUE(DetailWidth_A, "completion DETAIL width", $bits(jice_pkg::jice_mal_e),
                   $bits(detail_e))
  `JICE_SPEC_VALUE(MalNone_A, "MAL_NONE", jice_pkg::MAL_NONE, MAL_NONE)
  `JICE_SPEC_VALUE(MalReserved_A, "MAL_RESERVED", jice_pkg::MAL_RESERVED, MAL_RESERVED)
  `JICE_SPEC_VALUE(MalIvLen_A, "MAL_IV_LEN", jice_pkg::MAL_IV_LEN, MAL_IV_LEN)
  `JICE_SPEC_VALUE(MalTagLen_A, "MAL_TAG_LEN", jice_pkg::MAL_TAG_LEN, MAL_TAG_LEN)
  `JICE_SPEC_VALUE(MalCtx_A, "MAL_CTX", jice_pkg::MAL_CTX, MAL_CTX)
  `JICE_SPEC_VALUE(MalGmacText_A, "MAL_GMAC_TEXT", jice_pkg::MAL_GMAC_TEXT, MAL_GMAC_TEXT)
  `JICE_SPEC_VALUE(MalAddr_A, "MAL_ADDR", jice_pkg::MAL_ADDR, MAL_ADDR)
  `JICE_SPEC_VALUE(MalList_A, "MAL_LIST", jice_pkg::MAL_LIST, MAL_LIST)
  `JICE_SPEC_VALUE(MalCmacAad_A, "MAL_CMAC_AAD", jice_pkg::MAL_CMAC_AAD, MAL_CMAC_AAD)
  `JICE_SPEC_VALUE(MalCmacIv_A, "MAL_CMAC_IV", jice_pkg::MAL_CMAC_IV, MAL_CMAC_IV)
  `JICE_SPEC_VALUE(MalMacLen_A, "MAL_MAC_LEN", jice_pkg::MAL_MAC_LEN, MAL_MAC_LEN)
  `JICE_SPEC_VALUE(MalCmacGmac_A, "MAL_CMAC_GMAC", jice_pkg::MAL_CMAC_GMAC, MAL_CMAC_GMAC)
  `JICE_SPEC_VALUE(MacMaxBytes_A, "CMAC MAC length limit", jice_pkg::MacMaxBytes, MacMaxBytes)

  // AXI4
  `JICE_SPEC_VALUE(AxiBurstIncr_A, "AxiBurstIncr", jice_pkg::AxiBurstIncr, AxiBurstIncr)
  `JICE_SPEC_VALUE(AxiRespOkay_A, "AxiRespOkay", jice_pkg::AxiRespOkay, AxiRespOkay)
  `JICE_SPEC_VALUE(AxiRespExOkay_A, "AxiRespExOk", jice_pkg::AxiRespExOk, AxiRespExOkay)
  `JICE_SPEC_VALUE(AxiRespSlv_A, "AxiRespSlv", jice_pkg::AxiRespSlv, AxiRespSlv)
  `JICE_SPEC_VALUE(AxiRespDec_A, "AxiRespDec", jice_pkg::AxiRespDec, AxiRespDec)
  `JICE_SPEC_VALUE(AxiMaxBurstBeats_A, "AxiMaxBurstBeats", jice_pkg::AxiMaxBurstBeats,
                   AxiMaxBurstBeats)
  `JICE_SPEC_VALUE(AxiPageBytes_A, "AxiPageBytes", jice_pkg::AxiPageBytes, AxiPageBytes)

endinterface : jice_tb_dma_spec_check
