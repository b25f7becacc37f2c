// Two-port (one write, one read) synchronous RAM wrapper.
//
// Read latency one cycle: rd_data_o is valid the cycle after rd_en_i and holds until the next
// read, whatever is written meanwhile. A read of the address written in the same cycle is not
// allowed (the register-file macros leave its data undefined; an assertion checks it); a read in
// the cycle after a write returns the new data. Every mapping keeps this contract. With
// JICE_ASAP7_MACROS defined, arrays over 4,096 bits map to a grid of the ASAP7 register-file
// macros with a hold register on its output (jice_ram_2p_asap7); otherwise, and for smaller
// arrays, a flop array. Flop array of rows of 8 bits or more: each row is clocked through its own
// jice_clk_gate opened by a write of that row, and the read-data register through one opened by
// the read, so no bank has a feedback multiplexer; narrower rows, and the rows of an array over
// 4,096 bits (the macros' simulation model), keep enables. The grid's hold
// register is gated likewise. The contents are not reset. rst_ni is the reset of the RAM's user:
// it resets the grid's read flag and qualifies the assertions (the storage holds nothing of
// meaning in reset, so a port driven from the user's control state in reset is not checked;
// every access outside reset is). FewestMacros picks the macro grid with the fewest macros: each
// macro is one more load on the address and data nets, which synthesis does not buffer.
module jice_ram_2p #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  // macro grid: the fewest macros rather than the fewest bits; not used by the flop mapping
  /* verilator lint_off UNUSEDPARAM */
  parameter bit FewestMacros = 1'b0,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,     // user's reset: grid read flag, assertions
  input  logic                 test_en_i,  // forces the clock gates open (scan)
  // write port
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  // read port
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(DepthCheck_A, Depth >= 2, "Depth must be at least 2")

`ifdef JICE_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef JICE_ASAP7_MACROS
    jice_ram_2p_asap7 #(
      .Depth       (Depth),
      .Width       (Width),
      .FewestMacros(FewestMacros)
    ) u_macro (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
    );
`endif
  end else begin : g_flops
    // Rows of fewer than GateMinWidth bits keep write enables: an ICG is about three NAND2
    // equivalents and a flop's enable multiplexer about one, and each gate is one more branch
    // of the clock tree
    localparam int unsigned GateMinWidth = 8;
    // An array over MacroMinBits is a macro grid in every build that maps to the technology
    // (the flow refuses such an array as flops), so without the macro mapping these flops are
    // only the macro's simulation model: its rows and read register keep enables on clk_i, with
    // the same load at every edge as the gated banks, since each gated clock is one more clock
    // domain for the simulator (thousands for the block pool of the CMAC unit)
    localparam int unsigned MacroMinBits = 4096;
    localparam bit GateBanks = (Width >= GateMinWidth) && (Depth * Width <= MacroMinBits);

    logic [Width-1:0] mem       [Depth];  // the rows, read at rd_addr_i
    logic [Width-1:0] rd_data_q;

    // Row r: loaded by a write of r, through a clock gate of its own (a gate shared by several
    // rows would still need a multiplexer per row to pick the written one)
    for (genvar r = 0; r < Depth; r++) begin : g_row
      jice_gated_reg #(
        .T        (logic [Width-1:0]),
        .ClockGate(GateBanks)
      ) u_row (
        .clk_i    (clk_i),
        .test_en_i(test_en_i),
        .en_i     (wr_en_i && (wr_addr_i == AddrWidth'(r))),
        .d_i      (wr_data_i),
        .q_o      (mem[r])
      );
    end

    // Read data: loaded by a read
    jice_gated_reg #(
      .T        (logic [Width-1:0]),
      .ClockGate(GateBanks)
    ) u_rd_reg (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .en_i     (rd_en_i),
      .d_i      (mem[rd_addr_i]),
      .q_o      (rd_data_q)
    );

    assign rd_data_o = rd_data_q;
  end

  `JICE_ASSERT(WrAddrRange_A, !wr_en_i || (32'(wr_addr_i) < Depth))
  `JICE_ASSERT(RdAddrRange_A, !rd_en_i || (32'(rd_addr_i) < Depth))
  // Same-cycle read and write of one address: undefined data from the macros
  `JICE_ASSERT(RdWrSameAddr_A, !(wr_en_i && rd_en_i && (wr_addr_i == rd_addr_i)))

endmodule : jice_ram_2p
