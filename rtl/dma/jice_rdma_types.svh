// Read DMA internal types whose widths follow the configuration, declared from a jice_cfg_t value.
//
// JICE_RDMA_PARAM_TYPES(Cfg) declares them as localparam types in the parameter port list of a
// read DMA module, after "parameter jice_cfg_t Cfg", so that ports can use them. Two modules with
// equal Cfg get types of equal layout. The including scope imports jice_cfg_pkg, jice_pkg and
// jice_dma_pkg.
`ifndef JICE_RDMA_TYPES_SVH
`define JICE_RDMA_TYPES_SVH

// Attributes of one burst, kept in its slot from AR issue until its last beat has drained:
// len_m1 beats minus one (ARLEN), lo the first valid byte of the first beat, hi the last valid
// byte of the last beat, stream_last (the last beat of the burst ends the stream), client, user
`define JICE_RDMA_BURST_T(Cfg) struct packed { \
    logic [3:0] len_m1; \
    logic [jice_dma_beat_off_width(Cfg)-1:0] lo; \
    logic [jice_dma_beat_off_width(Cfg)-1:0] hi; \
    logic stream_last; \
    jice_rd_client_e client; \
    logic [UserWidth-1:0] user; \
  }

// Burst command, splitter to AR issue (through the command FIFO): beat-aligned address, ARPROT
// (the Q_PROT of the stream's queue) and the burst attributes (BurstT, a type of the form above)
`define JICE_RDMA_CMD_T(BurstT) struct packed { \
    logic [AddrWidth-1:0] addr; \
    logic [2:0] prot; \
    BurstT burst; \
  }

// One beat in request order, reorder buffer to packer: data in bus order (zero when the beat
// returned an error), lo and hi the first and last valid byte, err (SLVERR or DECERR), last
// (last beat of the stream), client, user
`define JICE_RDMA_BEAT_T(Cfg) struct packed { \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [jice_dma_beat_off_width(Cfg)-1:0] lo; \
    logic [jice_dma_beat_off_width(Cfg)-1:0] hi; \
    logic err; \
    logic last; \
    jice_rd_client_e client; \
    logic [UserWidth-1:0] user; \
  }

`define JICE_RDMA_PARAM_TYPES(Cfg) \
  localparam type jice_rdma_burst_t = `JICE_RDMA_BURST_T(Cfg), \
  localparam type jice_rdma_cmd_t = `JICE_RDMA_CMD_T(jice_rdma_burst_t), \
  localparam type jice_rdma_beat_t = `JICE_RDMA_BEAT_T(Cfg)

`endif
