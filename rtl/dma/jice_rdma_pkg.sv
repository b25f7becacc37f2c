// Internal types of the read DMA (jice_rdma): the registered read segment, the burst command
// from the splitter to the AR issue stage, the attributes kept per burst slot until the burst
// has drained, and the beat handed from the reorder buffer to the packer.
package jice_rdma_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;

  // Read segment in the request register, with its page number plus one computed on the way in
  // so that the splitter needs no page increment behind its load decision
  typedef struct packed {
    jice_rd_req_t            req;
    logic [PageNumWidth-1:0] page_inc;
  } jice_rdma_seg_t;

  // Attributes of one burst, kept in its slot from AR issue until its last beat has drained
  typedef struct packed {
    logic [3:0]              len_m1;       // beats minus one (ARLEN)
    logic [BeatOffWidth-1:0] lo;           // first valid byte of the first beat
    logic [BeatOffWidth-1:0] hi;           // last valid byte of the last beat
    logic                    stream_last;  // the last beat of the burst ends the stream
    jice_rd_client_e         client;
    logic [UserWidth-1:0]    user;
  } jice_rdma_burst_t;

  // Burst command, splitter to AR issue (through the command FIFO)
  typedef struct packed {
    logic [AddrWidth-1:0] addr;  // beat aligned
    jice_rdma_burst_t     burst;
  } jice_rdma_cmd_t;

  // One beat in request order, reorder buffer to packer
  typedef struct packed {
    logic [DataWidth-1:0]    data;  // bus order; zero when the beat returned an error
    logic [BeatOffWidth-1:0] lo;    // first valid byte
    logic [BeatOffWidth-1:0] hi;    // last valid byte
    logic                    err;   // SLVERR or DECERR
    logic                    last;  // last beat of the stream
    jice_rd_client_e         client;
    logic [UserWidth-1:0]    user;
  } jice_rdma_beat_t;

endpackage : jice_rdma_pkg
