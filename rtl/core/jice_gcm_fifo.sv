// FIFO of the crypto core's wide entries (delay, output-block and job-info FIFOs), sized by its
// caller from the configuration.
//
// Up to FlopMaxDepth entries and FlopMaxBits bits of storage: flop entries, each on its own clock
// gate opened by its push (jice_fifo, ClockGate), so the storage has no feedback multiplexer.
// Larger: RAM storage behind a three-entry output stage (jice_ram_fifo; arrays over the synthesis
// flow's 4,096-bit limit map to the register-file macros there).
// Latency: an entry written on cycle t is at the output on t+1 (flops, or the RAM FIFO's bypass
// while its RAM is empty), else t+3.
// Handshakes: valid/ready on both sides; the callers push only with room (credits).
`include "jice_assert.svh"
module jice_gcm_fifo #(
  parameter type         T            = logic,
  parameter int unsigned Depth        = 4,
  parameter int unsigned FlopMaxDepth = 16,
  parameter int unsigned FlopMaxBits  = 4096
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic test_en_i,    // forces the entry clock gates open
  // write side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  // read side
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  `JICE_STATIC_ASSERT(DepthRange_A, Depth >= 2, "Depth must be at least 2")

  localparam bit UseFlops = (Depth <= FlopMaxDepth) && (Depth * $bits(T) <= FlopMaxBits);

  if (UseFlops) begin : g_flops
    jice_fifo #(
      .T    (T),
      .Depth(Depth)
    ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end else begin : g_ram
    /* verilator lint_off UNUSEDSIGNAL */  // the RAM storage has no clock gate to force
    logic unused_test_en;
    assign unused_test_en = test_en_i;
    /* verilator lint_on UNUSEDSIGNAL */
    jice_ram_fifo #(
      .T           (T),
      .Depth       (Depth),
      .FlopMaxDepth(FlopMaxDepth),
      .FlopMaxBits (FlopMaxBits)
    ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // The callers write behind the AES, which cannot stall: every push finds room (credits)
  `JICE_ASSERT(InRoom_A, in_valid_i |-> in_ready_o)
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule : jice_gcm_fifo
