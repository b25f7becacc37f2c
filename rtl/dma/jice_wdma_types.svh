// Write DMA internal types whose widths follow the configuration, declared from a jice_cfg_t value.
//
// JICE_WDMA_PARAM_TYPES(Cfg) declares them as localparam types in the parameter port list of a
// write DMA module, after "parameter jice_cfg_t Cfg", so that ports can use them. Two modules with
// equal Cfg get types of equal layout. The including scope imports jice_cfg_pkg, jice_pkg,
// jice_dma_pkg and jice_wdma_pkg.
`ifndef JICE_WDMA_TYPES_SVH
`define JICE_WDMA_TYPES_SVH

// Job slot: index of the job table, 2 x MaxJobs entries
`define JICE_WDMA_SEQ_T(Cfg) logic [jice_wdma_seq_width(Cfg)-1:0]

// One burst for the AW channel, from the address generator or the short-write formatter: addr
// beat aligned, len beats minus one, kind, seq the job slot (SeqT), last (WR_DATA: last data
// burst of the job; WR_TAG: last tag burst)
`define JICE_WDMA_AW_CMD_T(SeqT) struct packed { \
    logic [AddrWidth-1:0] addr; \
    logic [3:0] len; \
    jice_wdma_kind_e kind; \
    SeqT seq; \
    logic last; \
  }

// One data burst for the data path (same order as the WR_DATA AW commands): lo the first written
// byte lane of the first beat, hi the last written byte lane of the last beat, first_n the bytes
// of the first beat (1..DataBytes), last_n the bytes of the last beat (hi + 1), len beats minus
// one, job_last (last data burst of the job)
`define JICE_WDMA_W_CMD_T(Cfg) struct packed { \
    logic [jice_dma_beat_off_width(Cfg)-1:0] lo; \
    logic [jice_dma_beat_off_width(Cfg)-1:0] hi; \
    logic [jice_dma_beat_off_width(Cfg):0] first_n; \
    logic [jice_dma_beat_off_width(Cfg):0] last_n; \
    logic [3:0] len; \
    logic job_last; \
  }

// Tag or completion write request, job tracker to short-write formatter: kind (WR_TAG or
// WR_CPL), seq the job slot (SeqT), addr of any alignment, data in bus order (byte 0 goes to
// addr), nbytes 1..16
`define JICE_WDMA_SHORT_REQ_T(SeqT) struct packed { \
    jice_wdma_kind_e kind; \
    SeqT seq; \
    logic [AddrWidth-1:0] addr; \
    logic [127:0] data; \
    logic [BlkCntWidth-1:0] nbytes; \
  }

// Per committed burst, in AW order: what its B response completes (kind, job slot, last)
`define JICE_WDMA_BREC_T(SeqT) struct packed { \
    jice_wdma_kind_e kind; \
    SeqT seq; \
    logic last; \
  }

`define JICE_WDMA_PARAM_TYPES(Cfg) \
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg), \
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t), \
  localparam type jice_wdma_w_cmd_t = `JICE_WDMA_W_CMD_T(Cfg), \
  localparam type jice_wdma_short_req_t = `JICE_WDMA_SHORT_REQ_T(jice_wdma_seq_t), \
  localparam type jice_wdma_brec_t = `JICE_WDMA_BREC_T(jice_wdma_seq_t)

`endif
