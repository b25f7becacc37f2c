// Clock and active-low reset of a unit testbench. The testbench module generates clk_i; the test
// class drives rst_ni through this interface (asserted and released after a falling clock edge).
// The test classes drive and read the signals through virtual interfaces, which lint does not
// follow; the design ports connected to them are checked where they are declared.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface jice_tb_rst_if (
  input logic clk_i
);

  logic rst_ni;

endinterface : jice_tb_rst_if
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
