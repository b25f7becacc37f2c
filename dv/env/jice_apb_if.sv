// APB4 bus between the testbench master and the register file of jice_top (APB clock domain).
//
// The master drives through the clocking block cb (outputs change after the rising edge, inputs
// are sampled just before it). The properties check the master side of the APB4 protocol: the
// access phase follows one setup phase, and address, control and write data are stable from the
// setup phase until PREADY ends the access.
interface jice_apb_if (
  input logic clk,
  input logic rst_n
);

  `include "jice_assert.svh"

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;      // interrupt of jice_top, APB clock domain

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr, irq, rst_n;
  endclocking

  // The access phase (PENABLE) only follows a setup phase of the same transfer
  `JICE_ASSERT(ApbSetupFirst_A, $rose(penable) |-> psel && $past(psel && !penable), clk, rst_n)
  // A transfer keeps PSEL and PENABLE until PREADY
  `JICE_ASSERT(ApbHoldUntilReady_A, psel && penable && !pready |=> psel && penable, clk, rst_n)
  // Address, direction, data, strobes and protection stay stable for the whole transfer
  `JICE_ASSERT(ApbStable_A, psel && !(penable && pready) |=> $stable({paddr, pwrite, pwdata, pstrb,
                                                                      pprot}), clk, rst_n)

endinterface : jice_apb_if
