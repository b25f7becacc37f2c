// Internal definitions of the read DMA (jice_rdma) that do not depend on the configuration: the
// registered read segment. The burst, command and beat types follow the bus width and are
// declared from the configuration by jice_rdma_types.svh.
package jice_rdma_pkg;

  import jice_pkg::*;
  import jice_dma_pkg::*;

  // Read segment in the request register, with its page number plus one computed on the way in
  // so that the splitter needs no page increment behind its load decision
  typedef struct packed {
    jice_rd_req_t            req;
    logic [PageNumWidth-1:0] page_inc;
  } jice_rdma_seg_t;

endpackage : jice_rdma_pkg
