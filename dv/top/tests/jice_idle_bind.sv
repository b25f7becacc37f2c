// Probe of the idle outputs of the units of jice_top, bound into every instance of jice_top by
// the bind statement below. Copies the idle flags into the static members of
// jice_top_test_pkg::jice_test_idle_probe on every core clock edge and counts the stale-response
// pulses of the read and write DMA engines (responses no burst was waiting for). Testbench
// only; listed in the FILES of the tests that check the engine's idle state.
module jice_idle_bind (
  input logic clk_i,
  input logic rst_ni,
  // idle outputs of the units
  input logic sched_idle_i,
  input logic rdma_idle_i,
  input logic fmt_idle_i,
  input logic core_idle_i,
  input logic wdma_idle_i,
  input logic inl_idle_i,
  input logic kl_busy_i,
  // stale R and B responses dropped by the DMA engines
  input logic rd_stale_i,
  input logic wr_stale_i
);

  import jice_top_test_pkg::jice_test_idle_probe;

  initial jice_test_idle_probe::present = 1'b1;

  always @(posedge clk_i) begin
    jice_test_idle_probe::sched_idle = sched_idle_i;
    jice_test_idle_probe::rdma_idle  = rdma_idle_i;
    jice_test_idle_probe::fmt_idle   = fmt_idle_i;
    jice_test_idle_probe::core_idle  = core_idle_i;
    jice_test_idle_probe::wdma_idle  = wdma_idle_i;
    jice_test_idle_probe::inl_idle   = inl_idle_i;
    jice_test_idle_probe::kl_busy    = kl_busy_i;
    if (rst_ni && rd_stale_i) jice_test_idle_probe::rd_stale++;
    if (rst_ni && wr_stale_i) jice_test_idle_probe::wr_stale++;
  end

endmodule : jice_idle_bind

bind jice_top jice_idle_bind u_idle_bind (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .sched_idle_i(sched_idle),
  .rdma_idle_i (rdma_idle),
  .fmt_idle_i  (fmt_idle),
  .core_idle_i (core_idle),
  .wdma_idle_i (wdma_idle),
  .inl_idle_i  (inl_idle),
  .kl_busy_i   (kl_busy),
  .rd_stale_i  (rd_stale),
  .wr_stale_i  (wr_stale)
);
