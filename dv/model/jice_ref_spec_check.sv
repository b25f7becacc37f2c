// Elaboration-time comparison of the RTL packages with the specification's constants
// (jice_ref_spec, the configuration package's Spec* widths): every encoding, width and field
// position that a testbench drives on or reads from the design's ports. A difference fails the
// build with the field's name and both values, so an error in an RTL encoding cannot reach
// design and check alike. The RTL values are read here and nowhere else in the model and the
// environment. An interface without ports, so that the testbench tops and the unit testbenches'
// interfaces can instantiate it; it holds no signal.
`include "jice_tb_spec_check.svh"
interface jice_ref_spec_check;

  import jice_tb_cfg_pkg::*;
  import jice_ref_pkg::jice_ref_spec;

  typedef jice_ref_spec::policy_t spec_policy_t;
  typedef jice_ref_spec::sideband_t spec_sb_t;

  // Widths that every configuration shares (architecture, "Configuration parameters")
  `JICE_SPEC_VALUE(AddrWidth_A, "AddrWidth", jice_pkg::AddrWidth, SpecAddrWidth)
  `JICE_SPEC_VALUE(IdWidth_A, "IdWidth", jice_pkg::IdWidth, SpecIdWidth)

  // Key-load port: field widths, operations, key sizes and response codes
  `JICE_SPEC_VALUE(KlOpWidth_A, "key-load OP width", $bits(jice_pkg::jice_kl_op_e),
                   jice_ref_spec::KlOpBits)
  `JICE_SPEC_VALUE(KlCtxWidth_A, "key-load CTX width", jice_pkg::CtxWidth, jice_ref_spec::CtxBits)
  `JICE_SPEC_VALUE(KeySizeWidth_A, "key-load KEY_SIZE width", $bits(jice_pkg::jice_key_size_e),
                   jice_ref_spec::KeySizeBits)
  `JICE_SPEC_VALUE(KeyWidth_A, "key-load KEY width", jice_pkg::KeyBits, jice_ref_spec::KeyBits)
  `JICE_SPEC_VALUE(KlStatusWidth_A, "key-load response status width",
                   $bits(jice_pkg::jice_kl_status_e), jice_ref_spec::KlStatusBits)
  `JICE_SPEC_VALUE(KlInstall_A, "KL_INSTALL", jice_pkg::KL_INSTALL, jice_ref_spec::KL_INSTALL)
  `JICE_SPEC_VALUE(KlZeroOne_A, "KL_ZERO_ONE", jice_pkg::KL_ZERO_ONE, jice_ref_spec::KL_ZERO_ONE)
  `JICE_SPEC_VALUE(KlZeroAll_A, "KL_ZERO_ALL", jice_pkg::KL_ZERO_ALL, jice_ref_spec::KL_ZERO_ALL)
  `JICE_SPEC_VALUE(Key128_A, "KEY_128", jice_pkg::KEY_128, jice_ref_spec::KEY_128)
  `JICE_SPEC_VALUE(Key192_A, "KEY_192", jice_pkg::KEY_192, jice_ref_spec::KEY_192)
  `JICE_SPEC_VALUE(Key256_A, "KEY_256", jice_pkg::KEY_256, jice_ref_spec::KEY_256)
  `JICE_SPEC_VALUE(KlrOk_A, "KLR_OK", jice_pkg::KLR_OK, jice_ref_spec::KLR_OK)
  `JICE_SPEC_VALUE(KlrBadCtx_A, "KLR_BAD_CTX", jice_pkg::KLR_BAD_CTX, jice_ref_spec::KLR_BAD_CTX)
  `JICE_SPEC_VALUE(KlrBadSize_A, "KLR_BAD_SIZE", jice_pkg::KLR_BAD_SIZE,
                   jice_ref_spec::KLR_BAD_SIZE)
  `JICE_SPEC_VALUE(KlrBadOp_A, "KLR_BAD_OP", jice_pkg::KLR_BAD_OP, jice_ref_spec::KLR_BAD_OP)

  // Usage policy: 15 bits, each field at the specification's position
  `JICE_SPEC_VALUE(PolicyWidth_A, "POLICY width", jice_pkg::PolicyWidth, jice_ref_spec::PolicyBits)
  `JICE_SPEC_FIELD(PolicyDenyGcm_A, "POLICY.deny_gcm", jice_pkg::jice_policy_t, spec_policy_t,
                   deny_gcm)
  `JICE_SPEC_FIELD(PolicyCmac_A, "POLICY.allow_cmac", jice_pkg::jice_policy_t, spec_policy_t,
                   allow_cmac)
  `JICE_SPEC_FIELD(PolicyQueues_A, "POLICY.queues", jice_pkg::jice_policy_t, spec_policy_t, queues)
  `JICE_SPEC_FIELD(PolicyGmacOnly_A, "POLICY.gmac_only", jice_pkg::jice_policy_t, spec_policy_t,
                   gmac_only)
  `JICE_SPEC_FIELD(PolicyInline_A, "POLICY.allow_inline", jice_pkg::jice_policy_t, spec_policy_t,
                   allow_inline)
  `JICE_SPEC_FIELD(PolicyLookaside_A, "POLICY.allow_lookaside", jice_pkg::jice_policy_t,
                   spec_policy_t, allow_lookaside)
  `JICE_SPEC_FIELD(PolicyDecrypt_A, "POLICY.allow_decrypt", jice_pkg::jice_policy_t, spec_policy_t,
                   allow_decrypt)
  `JICE_SPEC_FIELD(PolicyEncrypt_A, "POLICY.allow_encrypt", jice_pkg::jice_policy_t, spec_policy_t,
                   allow_encrypt)

  // Completion record layout
  `JICE_SPEC_VALUE(CplStatusLsb_A, "completion STATUS position", jice_pkg::CplStatusLsb,
                   jice_ref_spec::CplStatusLsb)
  `JICE_SPEC_VALUE(CplDetailLsb_A, "completion DETAIL position", jice_pkg::CplDetailLsb,
                   jice_ref_spec::CplDetailLsb)
  `JICE_SPEC_VALUE(CplQueueLsb_A, "completion QUEUE position", jice_pkg::CplQueueLsb,
                   jice_ref_spec::CplQueueLsb)
  `JICE_SPEC_VALUE(CplPhaseBit_A, "completion PHASE position", jice_pkg::CplPhaseBit,
                   jice_ref_spec::CplPhaseBit)
  `JICE_SPEC_VALUE(CplIdxLsb_A, "completion IDX position", jice_pkg::CplIdxLsb,
                   jice_ref_spec::CplIdxLsb)

  // Completion status and ST_MALFORMED detail codes
  `JICE_SPEC_VALUE(StatusWidth_A, "completion STATUS width", $bits(jice_pkg::jice_status_e),
                   $bits(jice_ref_spec::status_e))
  `JICE_SPEC_VALUE(StOk_A, "ST_OK", jice_pkg::ST_OK, jice_ref_spec::ST_OK)
  `JICE_SPEC_VALUE(StAuthFail_A, "ST_AUTH_FAIL", jice_pkg::ST_AUTH_FAIL,
                   jice_ref_spec::ST_AUTH_FAIL)
  `JICE_SPEC_VALUE(StRdErr_A, "ST_RD_ERR", jice_pkg::ST_RD_ERR, jice_ref_spec::ST_RD_ERR)
  `JICE_SPEC_VALUE(StWrErr_A, "ST_WR_ERR", jice_pkg::ST_WR_ERR, jice_ref_spec::ST_WR_ERR)
  `JICE_SPEC_VALUE(StMalformed_A, "ST_MALFORMED", jice_pkg::ST_MALFORMED,
                   jice_ref_spec::ST_MALFORMED)
  `JICE_SPEC_VALUE(StNoKey_A, "ST_NO_KEY", jice_pkg::ST_NO_KEY, jice_ref_spec::ST_NO_KEY)
  `JICE_SPEC_VALUE(StDescRdErr_A, "ST_DESC_RD_ERR", jice_pkg::ST_DESC_RD_ERR,
                   jice_ref_spec::ST_DESC_RD_ERR)
  `JICE_SPEC_VALUE(StPolicy_A, "ST_POLICY", jice_pkg::ST_POLICY, jice_ref_spec::ST_POLICY)
  `JICE_SPEC_VALUE(StCtxErr_A, "ST_CTX_ERR", jice_pkg::ST_CTX_ERR, jice_ref_spec::ST_CTX_ERR)
  `JICE_SPEC_VALUE(DetailWidth_A, "completion DETAIL width", $bits(jice_pkg::jice_mal_e),
                   $bits(jice_ref_spec::detail_e))
  `JICE_SPEC_VALUE(MalNone_A, "MAL_NONE", jice_pkg::MAL_NONE, jice_ref_spec::MAL_NONE)
  `JICE_SPEC_VALUE(MalReserved_A, "MAL_RESERVED", jice_pkg::MAL_RESERVED,
                   jice_ref_spec::MAL_RESERVED)
  `JICE_SPEC_VALUE(MalIvLen_A, "MAL_IV_LEN", jice_pkg::MAL_IV_LEN, jice_ref_spec::MAL_IV_LEN)
  `JICE_SPEC_VALUE(MalTagLen_A, "MAL_TAG_LEN", jice_pkg::MAL_TAG_LEN, jice_ref_spec::MAL_TAG_LEN)
  `JICE_SPEC_VALUE(MalCtx_A, "MAL_CTX", jice_pkg::MAL_CTX, jice_ref_spec::MAL_CTX)
  `JICE_SPEC_VALUE(MalGmacText_A, "MAL_GMAC_TEXT", jice_pkg::MAL_GMAC_TEXT,
                   jice_ref_spec::MAL_GMAC_TEXT)
  `JICE_SPEC_VALUE(MalAddr_A, "MAL_ADDR", jice_pkg::MAL_ADDR, jice_ref_spec::MAL_ADDR)
  `JICE_SPEC_VALUE(MalList_A, "MAL_LIST", jice_pkg::MAL_LIST, jice_ref_spec::MAL_LIST)
  `JICE_SPEC_VALUE(MalCmacAad_A, "MAL_CMAC_AAD", jice_pkg::MAL_CMAC_AAD,
                   jice_ref_spec::MAL_CMAC_AAD)
  `JICE_SPEC_VALUE(MalCmacIv_A, "MAL_CMAC_IV", jice_pkg::MAL_CMAC_IV, jice_ref_spec::MAL_CMAC_IV)
  `JICE_SPEC_VALUE(MalMacLen_A, "MAL_MAC_LEN", jice_pkg::MAL_MAC_LEN, jice_ref_spec::MAL_MAC_LEN)
  `JICE_SPEC_VALUE(MalCmacGmac_A, "MAL_CMAC_GMAC", jice_pkg::MAL_CMAC_GMAC,
                   jice_ref_spec::MAL_CMAC_GMAC)

  // Descriptor word 0: the CMAC bit, the reserved mask and the MAC length limit
  `JICE_SPEC_VALUE(DescCmacBit_A, "descriptor CMAC bit", jice_pkg::DescCmacBit,
                   jice_ref_spec::CmacBit)
  `JICE_SPEC_VALUE(DescDirBit_A, "descriptor DIR bit", jice_pkg::DescDirBit, jice_ref_spec::DirBit)
  `JICE_SPEC_VALUE(DescGmacBit_A, "descriptor GMAC bit", jice_pkg::DescGmacBit,
                   jice_ref_spec::GmacBit)
  `JICE_SPEC_VALUE(DescW0RsvLo_A, "descriptor word 0 reserved bits 31:0",
                   jice_pkg::DescW0Reserved[31:0], jice_ref_spec::W0Reserved[31:0])
  `JICE_SPEC_VALUE(DescW0RsvHi_A, "descriptor word 0 reserved bits 63:32",
                   jice_pkg::DescW0Reserved[63:32], jice_ref_spec::W0Reserved[63:32])
  `JICE_SPEC_VALUE(MacMaxBytes_A, "CMAC MAC length limit", jice_pkg::MacMaxBytes,
                   jice_ref_spec::MacMaxBytes)

  // Inline sideband word: width, each field at the specification's position, the modes
  `JICE_SPEC_VALUE(SidebandWidth_A, "sideband width", jice_pkg::SidebandWidth,
                   jice_ref_spec::SidebandBits)
  `JICE_SPEC_FIELD(SbCtx_A, "sideband CTX", jice_pkg::jice_sb_t, spec_sb_t, ctx)
  `JICE_SPEC_FIELD(SbDir_A, "sideband DIR", jice_pkg::jice_sb_t, spec_sb_t, dir)
  `JICE_SPEC_FIELD(SbMode_A, "sideband MODE", jice_pkg::jice_sb_t, spec_sb_t, mode)
  `JICE_SPEC_FIELD(SbConfOffset_A, "sideband CONF_OFFSET", jice_pkg::jice_sb_t, spec_sb_t,
                   conf_offset)
  `JICE_SPEC_FIELD(SbAadLen_A, "sideband AAD_LEN", jice_pkg::jice_sb_t, spec_sb_t, aad_len)
  `JICE_SPEC_FIELD(SbPn_A, "sideband PN", jice_pkg::jice_sb_t, spec_sb_t, pn)
  `JICE_SPEC_FIELD(SbReserved_A, "sideband reserved", jice_pkg::jice_sb_t, spec_sb_t, reserved)
  `JICE_SPEC_VALUE(InlIntegrity_A, "INL_INTEGRITY", jice_pkg::INL_INTEGRITY,
                   jice_ref_spec::InlModeIntegrity)
  `JICE_SPEC_VALUE(InlConf_A, "INL_CONF", jice_pkg::INL_CONF, jice_ref_spec::InlModeConf)
  `JICE_SPEC_VALUE(InlConfOfs_A, "INL_CONF_OFS", jice_pkg::INL_CONF_OFS,
                   jice_ref_spec::InlModeConfOfs)

  // Inline egress status: width and each flag's bit
  `JICE_SPEC_VALUE(EgressStatusWidth_A, "egress status width", jice_pkg::EgressStatusWidth,
                   jice_ref_spec::EgressStatusBits)
  `JICE_SPEC_BIT(EsIcvFail_A, "egress status ICV_FAIL", jice_pkg::jice_es_t, flags.icv_fail,
                 jice_ref_spec::EsIcvFail)
  `JICE_SPEC_BIT(EsReplayFail_A, "egress status REPLAY_FAIL", jice_pkg::jice_es_t,
                 flags.replay_fail, jice_ref_spec::EsReplayFail)
  `JICE_SPEC_BIT(EsNoKey_A, "egress status NO_KEY", jice_pkg::jice_es_t, flags.no_key,
                 jice_ref_spec::EsNoKey)
  `JICE_SPEC_BIT(EsPnExhaust_A, "egress status PN_EXHAUST", jice_pkg::jice_es_t, flags.pn_exhaust,
                 jice_ref_spec::EsPnExhaust)
  `JICE_SPEC_BIT(EsMalformed_A, "egress status MALFORMED", jice_pkg::jice_es_t, flags.malformed,
                 jice_ref_spec::EsMalformed)
  `JICE_SPEC_BIT(EsPolicyFail_A, "egress status POLICY_FAIL", jice_pkg::jice_es_t,
                 flags.policy_fail, jice_ref_spec::EsPolicyFail)
  `JICE_SPEC_BIT(EsCtxErr_A, "egress status CTX_ERR", jice_pkg::jice_es_t, flags.ctx_err,
                 jice_ref_spec::EsCtxErr)
  `JICE_SPEC_BIT(EsRxErr_A, "egress status RX_ERR", jice_pkg::jice_es_t, flags.rx_err,
                 jice_ref_spec::EsRxErr)
  `JICE_SPEC_BIT(EsDir_A, "egress status direction", jice_pkg::jice_es_t, dir, jice_ref_spec::EsDir)
  `JICE_SPEC_FIELD(EsCtx_A, "egress status context", jice_pkg::jice_es_t,
                   jice_ref_spec::egress_word_t, ctx)
  `JICE_SPEC_BIT(SpecEsDir_A, "specification egress status direction",
                 jice_ref_spec::egress_word_t, dir, jice_ref_spec::EsDir)
  `JICE_SPEC_BIT(SpecEsCtx_A, "specification egress status context", jice_ref_spec::egress_word_t,
                 ctx[0], jice_ref_spec::EsCtxLsb)

  // The specification's own struct of the egress status (the unit testbenches build the expected
  // flags in it) against its bit positions
  `JICE_SPEC_BIT(SpecEsIcvFail_A, "specification egress status ICV_FAIL",
                 jice_ref_spec::egress_status_t, icv_fail, jice_ref_spec::EsIcvFail)
  `JICE_SPEC_BIT(SpecEsReplayFail_A, "specification egress status REPLAY_FAIL",
                 jice_ref_spec::egress_status_t, replay_fail, jice_ref_spec::EsReplayFail)
  `JICE_SPEC_BIT(SpecEsNoKey_A, "specification egress status NO_KEY",
                 jice_ref_spec::egress_status_t, no_key, jice_ref_spec::EsNoKey)
  `JICE_SPEC_BIT(SpecEsPnExhaust_A, "specification egress status PN_EXHAUST",
                 jice_ref_spec::egress_status_t, pn_exhaust, jice_ref_spec::EsPnExhaust)
  `JICE_SPEC_BIT(SpecEsMalformed_A, "specification egress status MALFORMED",
                 jice_ref_spec::egress_status_t, malformed, jice_ref_spec::EsMalformed)
  `JICE_SPEC_BIT(SpecEsPolicyFail_A, "specification egress status POLICY_FAIL",
                 jice_ref_spec::egress_status_t, policy_fail, jice_ref_spec::EsPolicyFail)
  `JICE_SPEC_BIT(SpecEsCtxErr_A, "specification egress status CTX_ERR",
                 jice_ref_spec::egress_status_t, ctx_err, jice_ref_spec::EsCtxErr)

endinterface : jice_ref_spec_check
