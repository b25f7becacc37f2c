// ASAP7 mapping of jice_ram_1p: a grid of the platform's single-port macros and a hold register.
//
// Used with JICE_ASAP7_MACROS (synthesis, and simulation with the macro models). The macro is
// chosen at elaboration: the grid that wastes the fewest bits, then the one with the fewest
// macros. Columns split the width, rows split the depth; only the addressed row has its chip
// enable high, except for reads with ReadAllRows set: then every row reads the same row address,
// so no macro output keeps a word read before the last write (for RAMs that hold secrets; the
// output still comes from the addressed row). The macros have no write mask: a write is a whole
// word.
// Latency and contract as jice_ram_1p: rdata_o is valid the cycle after a read (req_i && !we_i)
// and holds until the next read. A macro's output is undefined after an edge where it was not
// enabled or wrote, so the grid output is taken in the cycle after a read only: rdata_o shows it
// then and hold_q (loaded in that cycle, a clock-gated bank) afterwards. Cost beside the macros:
// Width flops for the hold, one clock gate, 1 + RowWidth flops with reset for the read flag and
// the row of the read.
module jice_ram_1p_asap7 #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 1024,
  parameter bit ReadAllRows = 1'b0,  // a read enables every row (see above)
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // forces the clock gate open (scan)
  // port, as jice_ram_1p
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "jice_assert.svh"

  // Candidate macros {depth, width}, in the order of the instance selection below
  localparam int unsigned NumMacros = 6;
  localparam int unsigned MacroDepth[NumMacros] = '{256, 64, 128, 256, 256, 256};
  localparam int unsigned MacroWidth[NumMacros] = '{256, 256, 64, 128, 64, 32};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned grid_macros(int unsigned macro_depth, int unsigned macro_width);
    return ceil_div(Depth, macro_depth) * ceil_div(Width, macro_width);
  endfunction

  // Fewest bits in the grid; among equal grids the fewest macros; then the first in the list
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_macros = grid_macros(MacroDepth[0], MacroWidth[0]);
    int unsigned best_bits = best_macros * MacroDepth[0] * MacroWidth[0];
    for (int unsigned i = 1; i < NumMacros; i++) begin
      int unsigned macros = grid_macros(MacroDepth[i], MacroWidth[i]);
      int unsigned bits = macros * MacroDepth[i] * MacroWidth[i];
      if ((bits < best_bits) || ((bits == best_bits) && (macros < best_macros))) begin
        best        = i;
        best_macros = macros;
        best_bits   = bits;
      end
    end
    return best;
  endfunction

  localparam int unsigned Sel = pick_macro();
  localparam int unsigned MDepth = MacroDepth[Sel];
  localparam int unsigned MWidth = MacroWidth[Sel];
  localparam int unsigned MAddr = $clog2(MDepth);
  localparam int unsigned Rows = ceil_div(Depth, MDepth);
  localparam int unsigned Cols = ceil_div(Width, MWidth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MWidth;

  `JICE_STATIC_ASSERT(DepthCheck_A, Depth >= 2, "Depth must be at least 2")
  `JICE_STATIC_ASSERT(GridCheck_A, (Rows * MDepth >= Depth) && (PadWidth >= Width),
                      "the macro grid must cover Depth x Width")

  logic [PadWidth-1:0] wdata_pad;
  logic [PadWidth-1:0] rdata_row [Rows];
  logic [RowWidth-1:0] row;
  logic [RowWidth-1:0] row_q;        // row of the last read: selects the grid output
  logic [MAddr-1:0]    macro_addr;
  logic [Rows-1:0]     row_ce;
  logic [Width-1:0]    grid_rdata;
  logic                rd_valid_d;
  logic                rd_valid_q;   // a read took the last edge: the grid output is valid now
  logic [Width-1:0]    hold_q;       // grid output of the last read, shown after its cycle

  assign wdata_pad  = PadWidth'(wdata_i);
  assign macro_addr = MAddr'(addr_i);

  if (Rows > 1) begin : g_rows
    assign row = RowWidth'(addr_i >> MAddr);
  end else begin : g_one_row
    assign row = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Macro grid
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign row_ce[r] = req_i && ((ReadAllRows && !we_i) || (row == RowWidth'(r)));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MWidth-1:0] rd;
      if (Sel == 0) begin : g_m0
        fakeram7_256x256 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end else if (Sel == 1) begin : g_m1
        fakeram7_64x256 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end else if (Sel == 2) begin : g_m2
        fakeram7_128x64 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end else if (Sel == 3) begin : g_m3
        fakeram_256x128 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end else if (Sel == 4) begin : g_m4
        fakeram_256x64 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end else begin : g_m5
        fakeram7_256x32 u_ram (
          .clk    (clk_i),
          .ce_in  (row_ce[r]),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MWidth+:MWidth]),
          .rd_out (rd)
        );
      end
      assign rdata_row[r][c*MWidth+:MWidth] = rd;
    end
  end

  assign grid_rdata = Width'(rdata_row[row_q]);

  // ---------------------------------------------------------------------------------------------
  // Read hold: the grid output is valid only in the cycle after its read
  // ---------------------------------------------------------------------------------------------
  assign rd_valid_d = req_i && !we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (rd_valid_d) begin
      row_q <= row;
    end
  end

  // Hold register: a clock-gated bank loaded in the cycle after each read
  jice_gated_reg #(
    .T        (logic [Width-1:0]),
    .ClockGate(1'b1)
  ) u_hold (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (rd_valid_q),
    .d_i      (grid_rdata),
    .q_o      (hold_q)
  );

  assign rdata_o = rd_valid_q ? grid_rdata : hold_q;

  `JICE_ASSERT(RowCeOneHot_A, (ReadAllRows && !we_i) || $onehot0(row_ce))
  `JICE_ASSERT(RowCeAddr_A, !req_i || (row_ce != '0))

endmodule : jice_ram_1p_asap7
