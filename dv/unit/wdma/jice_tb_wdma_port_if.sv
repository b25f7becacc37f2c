// Job-side ports of jice_wdma as seen by its unit testbench: write jobs and output segments (from
// the scheduler), output blocks and job results (from the crypto core), completion events,
// dropped write responses and idle. The testbench drives the four input streams on the falling
// clock edge.
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_wdma_port_if (
  input logic clk_i
);

  import jice_pkg::jice_seg_t;  // port types
  import jice_pkg::jice_oblk_t;
  import jice_tb_dma_cfg_pkg::*;

  jice_tb_dma_spec_check u_spec_check ();

  // write jobs and output segments
  logic          wjob_valid;
  logic          wjob_ready;
  jice_wjob_t    wjob;
  logic          seg_valid;
  logic          seg_ready;
  jice_seg_t     seg;
  // output blocks and job results
  logic          oblk_valid;
  logic          oblk_ready;
  jice_oblk_t    oblk;
  logic          jres_valid;
  logic          jres_ready;
  jice_jres_t    jres;
  // completion events
  logic          cpl_evt_valid;
  jice_cpl_evt_t cpl_evt;
  // dropped B response (one pulse each) and write DMA idle
  logic          stale;
  logic          idle;

endinterface : jice_tb_wdma_port_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
