// Clocks and resets of jice_top as the testbench drives them: the core clock and reset, the APB
// clock and reset, and the design-for-test enable. The clocks come from the testbench module;
// the resets and test_en are driven by the environment.
interface jice_rst_if (
  input logic clk,
  input logic apb_clk
);

  logic rst_n;
  logic apb_rst_n;
  logic test_en;

endinterface : jice_rst_if
