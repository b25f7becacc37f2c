// ASAP7 mapping of jice_ram_1p: a grid of single-port fakeram macros.
//
// Used only for synthesis with JICE_ASAP7_MACROS. The macro is chosen at elaboration as the
// one of the platform's single-port macros whose grid wastes the fewest bits; columns split the
// width, rows split the depth. Read latency one cycle, as the macros; the row of a read is
// registered to select the output. The macros have no write mask, so a write is a whole word.
module jice_ram_1p_asap7 #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 1024,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "jice_assert.svh"

  // Candidate macros: {depth, width}
  localparam int unsigned NumMacros = 6;
  localparam int unsigned MacroDepth[NumMacros] = '{256, 64, 128, 256, 256, 256};
  localparam int unsigned MacroWidth[NumMacros] = '{256, 256, 64, 128, 64, 32};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best      = 0;
    int unsigned best_bits = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      int unsigned bits = ceil_div(
        Depth, MacroDepth[i]
      ) * ceil_div(
        Width, MacroWidth[i]
      ) * MacroDepth[i] * MacroWidth[i];
      if (bits < best_bits) begin
        best      = i;
        best_bits = bits;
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

  logic [PadWidth-1:0] wdata_pad;
  logic [PadWidth-1:0] rdata_row [Rows];
  logic [RowWidth-1:0] row, row_q;
  logic [MAddr-1:0] maddr;

  assign wdata_pad = PadWidth'(wdata_i);
  assign maddr     = MAddr'(addr_i);

  if (Rows > 1) begin : g_rows
    assign row = RowWidth'(addr_i >> MAddr);
  end else begin : g_one_row
    assign row = '0;
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_q <= row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ce;
    assign ce = req_i && (row == RowWidth'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MWidth-1:0] rd;
      if (Sel == 0) begin : g_m0
        fakeram7_256x256 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end else if (Sel == 1) begin : g_m1
        fakeram7_64x256 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end else if (Sel == 2) begin : g_m2
        fakeram7_128x64 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end else if (Sel == 3) begin : g_m3
        fakeram_256x128 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end else if (Sel == 4) begin : g_m4
        fakeram_256x64 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end else begin : g_m5
        fakeram7_256x32 u_ram (
          .clk(clk_i),
          .ce_in(ce),
          .we_in(we_i),
          .addr_in(maddr),
          .wd_in(wdata_pad[c*MWidth+:MWidth]),
          .rd_out(rd)
        );
      end
      assign rdata_row[r][c*MWidth+:MWidth] = rd;
    end
  end

  assign rdata_o = Width'(rdata_row[row_q]);

endmodule : jice_ram_1p_asap7
