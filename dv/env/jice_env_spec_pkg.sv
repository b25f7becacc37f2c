// Specification constants of the environment and the top-level tests, under the names they use:
// descriptor, list and completion layouts, field limits, status and detail codes, the key-load
// port's widths and encodings, the inline sideband and egress status widths, the AXI4 widths
// and response encodings. Every value is the one typed in from the specification by
// jice_ref_spec (the reference model's scope of constants); none comes from the RTL packages,
// so a wrong field position, mask, limit or code in the design shows as a mismatch instead of
// being copied into the stimulus or the check. The environment imports no RTL package: the
// ports are plain vectors of the specified widths, and jice_ref_spec_check (instantiated by the
// testbench top) fails the build, naming the field, when an RTL encoding or width differs.
package jice_env_spec_pkg;

  import jice_ref_pkg::jice_ref_spec;

  // -----------------------------------------------------------------------------------------------
  // Completion status and ST_MALFORMED detail codes (programming model, "Status codes")
  // -----------------------------------------------------------------------------------------------
  typedef jice_ref_spec::status_e jice_status_e;
  typedef jice_ref_spec::detail_e jice_mal_e;

  localparam jice_status_e ST_OK = jice_ref_spec::ST_OK;
  localparam jice_status_e ST_AUTH_FAIL = jice_ref_spec::ST_AUTH_FAIL;
  localparam jice_status_e ST_RD_ERR = jice_ref_spec::ST_RD_ERR;
  localparam jice_status_e ST_WR_ERR = jice_ref_spec::ST_WR_ERR;
  localparam jice_status_e ST_MALFORMED = jice_ref_spec::ST_MALFORMED;
  localparam jice_status_e ST_NO_KEY = jice_ref_spec::ST_NO_KEY;
  localparam jice_status_e ST_DESC_RD_ERR = jice_ref_spec::ST_DESC_RD_ERR;
  localparam jice_status_e ST_POLICY = jice_ref_spec::ST_POLICY;
  localparam jice_status_e ST_CTX_ERR = jice_ref_spec::ST_CTX_ERR;

  localparam jice_mal_e MAL_NONE = jice_ref_spec::MAL_NONE;
  localparam jice_mal_e MAL_RESERVED = jice_ref_spec::MAL_RESERVED;
  localparam jice_mal_e MAL_IV_LEN = jice_ref_spec::MAL_IV_LEN;
  localparam jice_mal_e MAL_TAG_LEN = jice_ref_spec::MAL_TAG_LEN;
  localparam jice_mal_e MAL_CTX = jice_ref_spec::MAL_CTX;
  localparam jice_mal_e MAL_GMAC_TEXT = jice_ref_spec::MAL_GMAC_TEXT;
  localparam jice_mal_e MAL_ADDR = jice_ref_spec::MAL_ADDR;
  localparam jice_mal_e MAL_LIST = jice_ref_spec::MAL_LIST;
  localparam jice_mal_e MAL_CMAC_AAD = jice_ref_spec::MAL_CMAC_AAD;
  localparam jice_mal_e MAL_CMAC_IV = jice_ref_spec::MAL_CMAC_IV;
  localparam jice_mal_e MAL_MAC_LEN = jice_ref_spec::MAL_MAC_LEN;
  localparam jice_mal_e MAL_CMAC_GMAC = jice_ref_spec::MAL_CMAC_GMAC;

  // -----------------------------------------------------------------------------------------------
  // Key-load port (programming model, "Key-load port"): operations, key sizes, response codes,
  // and the usage policy, whose layout the environment drives on the port's POLICY bits
  // -----------------------------------------------------------------------------------------------
  typedef jice_ref_spec::kl_op_e jice_kl_op_e;
  typedef jice_ref_spec::key_size_e jice_key_size_e;
  typedef jice_ref_spec::kl_status_e jice_kl_status_e;
  typedef jice_ref_spec::policy_t jice_policy_t;

  localparam jice_kl_op_e KL_INSTALL = jice_ref_spec::KL_INSTALL;
  localparam jice_kl_op_e KL_ZERO_ONE = jice_ref_spec::KL_ZERO_ONE;
  localparam jice_kl_op_e KL_ZERO_ALL = jice_ref_spec::KL_ZERO_ALL;
  localparam jice_key_size_e KEY_128 = jice_ref_spec::KEY_128;
  localparam jice_key_size_e KEY_192 = jice_ref_spec::KEY_192;
  localparam jice_key_size_e KEY_256 = jice_ref_spec::KEY_256;
  localparam jice_kl_status_e KLR_OK = jice_ref_spec::KLR_OK;
  localparam jice_kl_status_e KLR_BAD_CTX = jice_ref_spec::KLR_BAD_CTX;
  localparam jice_kl_status_e KLR_BAD_SIZE = jice_ref_spec::KLR_BAD_SIZE;
  localparam jice_kl_status_e KLR_BAD_OP = jice_ref_spec::KLR_BAD_OP;

  // Port field widths
  localparam int unsigned KlOpBits = jice_ref_spec::KlOpBits;
  localparam int unsigned KlCtxBits = jice_ref_spec::CtxBits;
  localparam int unsigned KeySizeBits = jice_ref_spec::KeySizeBits;
  localparam int unsigned KeyBits = jice_ref_spec::KeyBits;
  localparam int unsigned SciBits = jice_ref_spec::SciBits;
  localparam int unsigned ReplayWindowBits = jice_ref_spec::ReplayWindowBits;
  localparam int unsigned NextPnBits = jice_ref_spec::NextPnBits;
  localparam int unsigned PolicyWidth = jice_ref_spec::PolicyBits;
  localparam int unsigned KlStatusBits = jice_ref_spec::KlStatusBits;

  // -----------------------------------------------------------------------------------------------
  // Inline stream port: sideband word and egress status widths ("Inline stream port")
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned SidebandWidth = jice_ref_spec::SidebandBits;
  localparam int unsigned EgressStatusWidth = jice_ref_spec::EgressStatusBits;

  // -----------------------------------------------------------------------------------------------
  // Descriptor, list entry and completion record (programming model)
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned DescBytes = jice_ref_spec::DescBytes;
  localparam bit [63:0] DescW0Reserved = jice_ref_spec::W0Reserved;
  localparam int unsigned IvMinBytes = jice_ref_spec::IvMinBytes;
  localparam int unsigned IvMaxBytes = jice_ref_spec::IvMaxBytes;
  localparam int unsigned IvInlineBytes = jice_ref_spec::IvInlineBytes;
  localparam int unsigned ListEntryBytes = jice_ref_spec::ListEntryBytes;
  localparam int unsigned MaxListEntries = jice_ref_spec::MaxListEntries;
  localparam int unsigned CplBytes = jice_ref_spec::CplBytes;
  localparam int unsigned AddrWidth = jice_ref_spec::AddrWidth;  // pointer and AXI4 address bits
  localparam int unsigned IdWidth = jice_ref_spec::IdWidth;  // AXI4 ID bits

  // -----------------------------------------------------------------------------------------------
  // AXI4 (protocol encodings and limits)
  // -----------------------------------------------------------------------------------------------
  localparam bit [1:0] AxiRespOkay = jice_ref_spec::AxiRespOkay;
  localparam bit [1:0] AxiRespSlv = jice_ref_spec::AxiRespSlv;
  localparam bit [1:0] AxiRespDec = jice_ref_spec::AxiRespDec;
  localparam bit [1:0] AxiBurstIncr = jice_ref_spec::AxiBurstIncr;
  localparam int unsigned AxiMaxBurstBeats = jice_ref_spec::AxiMaxBurstBeats;
  localparam int unsigned AxiPageBytes = jice_ref_spec::AxiPageBytes;

endpackage : jice_env_spec_pkg
