// Integrated clock gate wrapper.
//
// clk_o follows clk_i while en_i (sampled while clk_i is low) or test_en_i is high. With
// JICE_ASAP7_CELLS defined (synthesis) this is the platform's ICG cell; otherwise a latch and an
// AND gate with the same behaviour. The enable must settle before the rising edge it opens.
// Latency: the enable present before rising edge t opens the high phase of cycle t; clk_o is
// clk_i delayed by one AND gate (or the cell's clock-to-output delay).
// Handshakes: none; en_i and test_en_i are level inputs timed like D inputs of clk_i flops.
`include "jice_assert.svh"
module jice_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,  // forces the clock on for scan
  output logic clk_o
);

`ifdef JICE_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (test_en_i),
    .GCLK(clk_o)
  );
`else
  logic en_latched;

  // Transparent while the clock is low: the enable cannot glitch the high phase
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

  // Both mappings: every rising edge of the gated clock was opened by the enable (or the scan
  // enable) sampled before that edge. A latch transparent in the wrong phase, or an enable that
  // changes just after the edge, shows here. The gate has no reset: the check is always on.
  `JICE_ASSERT(GatedEdgeEnabled_A, en_i || test_en_i, clk_o, 1'b1)

endmodule : jice_clk_gate
