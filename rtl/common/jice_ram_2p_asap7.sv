// ASAP7 mapping of jice_ram_2p: a grid of the platform's register-file macros and a hold register.
//
// Used with JICE_ASAP7_MACROS (synthesis, and simulation with the macro models). The macro (one
// read and one write port, both on clk_i) is chosen at elaboration: the grid that wastes the
// fewest bits, then the one with the fewest macros (FewestMacros: the other way round, for a RAM
// whose address comes late in its cycle, as every macro of the grid loads each address bit).
// Columns split the width, rows split the depth; only the addressed rows have their read or
// write enable high; the write mask is all ones.
// Latency and contract as jice_ram_2p: rd_data_o is valid the cycle after rd_en_i and holds until
// the next read. A macro's output is undefined after an edge without a read, so the grid output is
// taken in the cycle after a read only: rd_data_o shows it then and hold_q (loaded in that cycle,
// a clock-gated bank) afterwards. Cost beside the macros: Width + 1 flops for the hold and the
// read flag, one clock gate, RowWidth flops for the row of the read. jice_ram_2p forbids a read
// of the address written in the same cycle, which the macros leave undefined. rst_ni (the
// user's reset) resets the read flag and qualifies the assertions.
module jice_ram_2p_asap7 #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 128,
  parameter bit FewestMacros = 1'b0,  // order of the grid choice: macros before bits
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,     // user's reset: read flag and assertions
  input  logic                 test_en_i,  // forces the clock gate open (scan)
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

  // Candidate macros {depth, width}, in the order of the instance selection below
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepth[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[NumMacros] = '{64, 64, 46};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned grid_macros(int unsigned macro_depth, int unsigned macro_width);
    return ceil_div(Depth, macro_depth) * ceil_div(Width, macro_width);
  endfunction

  // Fewest bits in the grid; among equal grids the fewest macros; then the first in the list.
  // FewestMacros: fewest macros, then fewest bits.
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_macros = grid_macros(MacroDepth[0], MacroWidth[0]);
    int unsigned best_bits = best_macros * MacroDepth[0] * MacroWidth[0];
    for (int unsigned i = 1; i < NumMacros; i++) begin
      int unsigned macros = grid_macros(MacroDepth[i], MacroWidth[i]);
      int unsigned bits = macros * MacroDepth[i] * MacroWidth[i];
      logic fewer_bits;
      logic fewer_macros;
      fewer_bits   = (bits < best_bits) || ((bits == best_bits) && (macros < best_macros));
      fewer_macros = (macros < best_macros) || ((macros == best_macros) && (bits < best_bits));
      if (FewestMacros ? fewer_macros : fewer_bits) begin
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

  logic [PadWidth-1:0] wr_data_pad;
  logic [PadWidth-1:0] rd_data_row [Rows];
  logic [RowWidth-1:0] wr_row;
  logic [RowWidth-1:0] rd_row;
  logic [RowWidth-1:0] rd_row_q;     // row of the last read: selects the grid output
  logic [MAddr-1:0]    macro_wr_addr;
  logic [MAddr-1:0]    macro_rd_addr;
  logic [Rows-1:0]     row_wen;
  logic [Rows-1:0]     row_ren;
  logic [Width-1:0]    grid_rd_data;
  logic                rd_valid_d;
  logic                rd_valid_q;   // a read took the last edge: the grid output is valid now
  logic [Width-1:0]    hold_q;       // grid output of the last read, shown after its cycle

  assign wr_data_pad   = PadWidth'(wr_data_i);
  assign macro_wr_addr = MAddr'(wr_addr_i);
  assign macro_rd_addr = MAddr'(rd_addr_i);

  if (Rows > 1) begin : g_rows
    assign wr_row = RowWidth'(wr_addr_i >> MAddr);
    assign rd_row = RowWidth'(rd_addr_i >> MAddr);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Macro grid
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign row_wen[r] = wr_en_i && (wr_row == RowWidth'(r));
    assign row_ren[r] = rd_en_i && (rd_row == RowWidth'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MWidth-1:0] rd;
      if (Sel == 0) begin : g_m0
        fakeregfile_128x64 u_ram (
          .wclk     (clk_i),
          .rclk     (clk_i),
          .wen_in   (row_wen[r]),
          .ren_in   (row_ren[r]),
          .waddr_in (macro_wr_addr),
          .raddr_in (macro_rd_addr),
          .wdata_in (wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in ({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end else if (Sel == 1) begin : g_m1
        fakeregfile_64x64 u_ram (
          .wclk     (clk_i),
          .rclk     (clk_i),
          .wen_in   (row_wen[r]),
          .ren_in   (row_ren[r]),
          .waddr_in (macro_wr_addr),
          .raddr_in (macro_rd_addr),
          .wdata_in (wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in ({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end else begin : g_m2
        fakeregfile_32x46 u_ram (
          .wclk     (clk_i),
          .rclk     (clk_i),
          .wen_in   (row_wen[r]),
          .ren_in   (row_ren[r]),
          .waddr_in (macro_wr_addr),
          .raddr_in (macro_rd_addr),
          .wdata_in (wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in ({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end
      assign rd_data_row[r][c*MWidth+:MWidth] = rd;
    end
  end

  assign grid_rd_data = Width'(rd_data_row[rd_row_q]);

  // ---------------------------------------------------------------------------------------------
  // Read hold: the grid output is valid only in the cycle after its read
  // ---------------------------------------------------------------------------------------------
  assign rd_valid_d = rd_en_i;

  // rd_valid_q selects the grid output or the hold register: control state, reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_d) begin
      rd_row_q <= rd_row;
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
    .d_i      (grid_rd_data),
    .q_o      (hold_q)
  );

  assign rd_data_o = rd_valid_q ? grid_rd_data : hold_q;

  `JICE_ASSERT_ONEHOT0(RowWenOneHot_A, row_wen)
  `JICE_ASSERT_ONEHOT0(RowRenOneHot_A, row_ren)
  `JICE_ASSERT(RowRenAddr_A, !rd_en_i || (row_ren != '0))
  `JICE_ASSERT(RowWenAddr_A, !wr_en_i || (row_wen != '0))

endmodule : jice_ram_2p_asap7
