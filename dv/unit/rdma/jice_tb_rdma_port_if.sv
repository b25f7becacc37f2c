// Request, data, dropped-response and idle ports of jice_rdma as seen by its unit testbench. The
// testbench drives req_valid, req and data_ready on the falling clock edge.
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_rdma_port_if (
  input logic clk_i
);

  import jice_pkg::jice_rd_req_t;  // port type
  import jice_tb_dma_cfg_pkg::*;

  jice_tb_dma_spec_check u_spec_check ();

  // read segments to the read DMA
  logic          req_valid;
  logic          req_ready;
  jice_rd_req_t  req;
  // packed stream words from the read DMA
  logic          data_valid;
  logic          data_ready;
  jice_rd_data_t data;
  // dropped R beat (one pulse each) and read DMA idle
  logic          stale;
  logic          idle;

endinterface : jice_tb_rdma_port_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
