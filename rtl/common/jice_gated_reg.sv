// Register bank loaded on an enable: through a clock gate of its own, or with an enable
// multiplexer.
//
// ClockGate = 1: q_o takes d_i at the rising edges of clk_i on which en_i is high, through a
// jice_clk_gate opened by en_i, so the bank has no feedback multiplexer; en_i must settle before
// the rising edge like any D input. ClockGate = 0: the same behaviour on clk_i with en_i as the
// enable (for banks narrow enough that a multiplexer per bit costs less than a gate). No reset:
// a datapath bank, undefined until its first load.
// Latency: d_i at a rising edge with en_i high shows on q_o after that edge.
// Handshakes: none; test_en_i opens the gate (scan: the bank loads on every edge).
`include "jice_assert.svh"
module jice_gated_reg #(
  parameter type T         = logic,
  parameter bit  ClockGate = 1'b1  // a clock gate instead of an enable multiplexer
) (
  input  logic clk_i,
  input  logic test_en_i,  // forces the clock gate open for scan
  input  logic en_i,       // load d_i at this edge
  input  T     d_i,
  output T     q_o
);

  T bank_q;

  if (ClockGate) begin : g_gated
    logic bank_clk;

    jice_clk_gate u_cg (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (bank_clk)
    );

    always_ff @(posedge bank_clk) begin
      bank_q <= d_i;
    end
  end else begin : g_enable
    logic unused_test_en;
    assign unused_test_en = test_en_i;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        bank_q <= d_i;
      end
    end
  end

  assign q_o = bank_q;

  // An unknown enable would load or keep the bank at random (4-state simulation and formal)
  `JICE_ASSERT_KNOWN(EnKnown_A, en_i, clk_i, 1'b1)

endmodule : jice_gated_reg
