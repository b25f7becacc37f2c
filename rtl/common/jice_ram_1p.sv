// Single-port synchronous RAM wrapper.
//
// Read latency one cycle: rdata_o is valid the cycle after req_i && !we_i and holds until the
// next read; a write returns no data and leaves rdata_o unchanged. Every mapping keeps this
// contract. With JICE_ASAP7_MACROS defined, arrays over 4,096 bits map to a grid of the ASAP7
// single-port macros with a hold register on its output (jice_ram_1p_asap7); otherwise, and for
// smaller arrays, a flop array. Each row of the flop array (rows of 8 bits or more, arrays of
// at most 4,096 bits), its read-data register and the grid's hold register are clock-gated banks
// (jice_clk_gate) opened by their load conditions (a row by a write of it), with no feedback
// multiplexer; a larger flop array (the macros' simulation model) keeps enables; rst_ni (the
// user's reset) resets the grid's read flag and qualifies the assertions: a port driven in reset
// is not checked, as the storage holds nothing of meaning then. The contents are not reset;
// nothing may rely on them before they are written, nor on rdata_o before the first read.
module jice_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  // macro grid: a read enables every row, so that no macro output keeps a word read before the
  // last write (RAMs that hold secrets); not used by the flop mapping
  /* verilator lint_off UNUSEDPARAM */
  parameter bit ReadAllRows = 1'b0,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // forces the clock gate open (scan)
  // port: read (req_i && !we_i) or write (req_i && we_i) of one whole word
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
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
    jice_ram_1p_asap7 #(
      .Depth      (Depth),
      .Width      (Width),
      .ReadAllRows(ReadAllRows)
    ) u_macro (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .req_i    (req_i),
      .we_i     (we_i),
      .addr_i   (addr_i),
      .wdata_i  (wdata_i),
      .rdata_o  (rdata_o)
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

    logic [Width-1:0] mem       [Depth];  // the rows, read at addr_i
    logic [Width-1:0] rdata_q;

    // Row r: loaded by a write of r, through a clock gate of its own (a gate shared by several
    // rows would still need a multiplexer per row to pick the written one)
    for (genvar r = 0; r < Depth; r++) begin : g_row
      jice_gated_reg #(
        .T        (logic [Width-1:0]),
        .ClockGate(GateBanks)
      ) u_row (
        .clk_i    (clk_i),
        .test_en_i(test_en_i),
        .en_i     (req_i && we_i && (addr_i == AddrWidth'(r))),
        .d_i      (wdata_i),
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
      .en_i     (req_i && !we_i),
      .d_i      (mem[addr_i]),
      .q_o      (rdata_q)
    );

    assign rdata_o = rdata_q;
  end

  `JICE_ASSERT(AddrRange_A, !req_i || (32'(addr_i) < Depth))

endmodule : jice_ram_1p
