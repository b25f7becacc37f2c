// Specification constants of the environment and the top-level tests, under the names they use:
// descriptor, list and completion layouts, field limits, status and detail codes and AXI4
// response encodings of the programming model. Every value is the one typed in from the
// specification by jice_ref_spec (the reference model's scope of constants); none comes from the
// RTL packages, so a wrong field position, mask, limit or code in the design shows as a mismatch
// instead of being copied into the stimulus or the check. The RTL packages give the environment
// only what it drives on or reads from the ports (widths, the key-size and key-load
// encodings); jice_env_pkg imports those by name.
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

  // -----------------------------------------------------------------------------------------------
  // Usage policy of the key-load request (programming model, "Key-load port", field POLICY): the
  // environment drives the port's POLICY bits in this layout
  // -----------------------------------------------------------------------------------------------
  typedef jice_ref_spec::policy_t jice_policy_t;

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
  localparam int unsigned AddrWidth = jice_ref_spec::AddrWidth;  // pointer bits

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
