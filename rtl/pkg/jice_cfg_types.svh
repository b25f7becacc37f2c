// Shared stream types whose widths follow the configuration, declared from a jice_cfg_t value.
//
// JICE_CFG_PARAM_TYPES(Cfg) declares them as localparam types in a module's parameter port list,
// after "parameter jice_cfg_t Cfg", so that ports can use them; JICE_CFG_TYPEDEFS(Cfg) declares
// the same types as typedefs in a package or module body (testbench). Two modules with equal Cfg
// get types of equal layout; the fields are those of the architecture specification, section
// "Interfaces between units". The including scope imports jice_cfg_pkg and jice_pkg.
`ifndef JICE_CFG_TYPES_SVH
`define JICE_CFG_TYPES_SVH

// AXI4 R and W channels
`define JICE_AXI_R_T(Cfg) struct packed { \
    logic [IdWidth-1:0] id; \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [1:0] resp; \
    logic last; \
  }

`define JICE_AXI_W_T(Cfg) struct packed { \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [(Cfg).DataWidth/8-1:0] strb; \
    logic last; \
  }

// One word of a packed read stream (read DMA to scheduler and formatter)
`define JICE_RD_DATA_T(Cfg) struct packed { \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [jice_beat_cnt_width(Cfg)-1:0] nbytes; \
    logic last; \
    logic err; \
    jice_rd_client_e client; \
    logic [UserWidth-1:0] user; \
  }

// Job (scheduler to formatter)
`define JICE_JOB_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [IdxWidth-1:0] idx; \
    logic [jice_ctx_idx_width(Cfg)-1:0] ctx; \
    logic dir; \
    logic gmac; \
    logic cmac; \
    logic [IvLenWidth-1:0] iv_len; \
    logic [127:0] iv_inline; \
    logic [AddrWidth-1:0] iv_ptr; \
    logic [LenWidth-1:0] aad_len; \
    logic [LenWidth-1:0] text_len; \
    logic [TagLenWidth-1:0] tag_len; \
    logic [AddrWidth-1:0] tag_ptr; \
    logic [SegCountWidth-1:0] aad_segs; \
    logic [SegCountWidth-1:0] text_segs; \
    jice_status_e status; \
    jice_mal_e detail; \
  }

// Write job (scheduler to write DMA)
`define JICE_WJOB_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [IdxWidth-1:0] idx; \
    logic [CookieWidth-1:0] cookie; \
    logic [AddrWidth-1:0] cpl_addr; \
    logic [AddrWidth-1:0] tag_ptr; \
    logic [TagLenWidth-1:0] tag_len; \
    logic tag_wr; \
    logic [LenWidth-1:0] text_len; \
    logic [SegCountWidth-1:0] dst_segs; \
    logic irq; \
    logic cpl_phase; \
  }

// Completion written and acknowledged (write DMA to scheduler and register file)
`define JICE_CPL_EVT_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [IdxWidth-1:0] idx; \
    jice_status_e status; \
    jice_mal_e detail; \
    logic irq; \
    logic cpl_err; \
  }

// Crypto item (formatter to crypto core)
`define JICE_ITEM_T(Cfg) struct packed { \
    jice_item_kind_e kind; \
    logic [127:0] data; \
    logic [BlkCntWidth-1:0] nbytes; \
    logic hash_first; \
    logic hash_last; \
    logic text_last; \
    logic job_last; \
    logic [jice_job_tag_width(Cfg)-1:0] job; \
    logic dir; \
    logic [TagLenWidth-1:0] tag_len; \
    jice_status_e status; \
    jice_mal_e detail; \
  }

// H powers of one hash: hpow[i] = H^(i+1), block order
`define JICE_HPOW_T(Cfg) logic [(Cfg).GhashLanes-1:0][127:0]

// Job result (crypto core to write DMA)
`define JICE_JRES_T(Cfg) struct packed { \
    logic [jice_job_tag_width(Cfg)-1:0] job; \
    jice_status_e status; \
    jice_mal_e detail; \
    logic [127:0] tag; \
    logic [TagLenWidth-1:0] tag_len; \
  }

// Context record (context store to formatter)
`define JICE_CTX_T(Cfg) struct packed { \
    logic ecc_error; \
    logic installed; \
    jice_key_size_e key_size; \
    logic [255:0] key; \
    logic [(Cfg).GhashLanes-1:0][127:0] hpow; \
  }

`define JICE_CFG_PARAM_TYPES(Cfg) \
  localparam type jice_axi_r_t = `JICE_AXI_R_T(Cfg), \
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg), \
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg), \
  localparam type jice_job_t = `JICE_JOB_T(Cfg), \
  localparam type jice_wjob_t = `JICE_WJOB_T(Cfg), \
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg), \
  localparam type jice_item_t = `JICE_ITEM_T(Cfg), \
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg), \
  localparam type jice_jres_t = `JICE_JRES_T(Cfg), \
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg)

`define JICE_CFG_TYPEDEFS(Cfg) \
  typedef `JICE_AXI_R_T(Cfg) jice_axi_r_t; \
  typedef `JICE_AXI_W_T(Cfg) jice_axi_w_t; \
  typedef `JICE_RD_DATA_T(Cfg) jice_rd_data_t; \
  typedef `JICE_JOB_T(Cfg) jice_job_t; \
  typedef `JICE_WJOB_T(Cfg) jice_wjob_t; \
  typedef `JICE_CPL_EVT_T(Cfg) jice_cpl_evt_t; \
  typedef `JICE_ITEM_T(Cfg) jice_item_t; \
  typedef `JICE_HPOW_T(Cfg) jice_hpow_t; \
  typedef `JICE_JRES_T(Cfg) jice_jres_t; \
  typedef `JICE_CTX_T(Cfg) jice_ctx_t;

`endif
