// ASAP7 mapping of jice_ram_2p: a grid of one-read one-write fakeregfile macros.
//
// Used only for synthesis with JICE_ASAP7_MACROS. The macro is chosen at elaboration as the
// one of the platform's register-file macros whose grid wastes the fewest bits. Read latency one
// cycle, as the macros; the row of a read is registered to select the output.
module jice_ram_2p_asap7 #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 128,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o
);

  `include "jice_assert.svh"

  // Candidate macros: {depth, width}
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepth[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[NumMacros] = '{64, 64, 46};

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

  logic [PadWidth-1:0] wr_data_pad;
  logic [PadWidth-1:0] rd_data_row [Rows];
  logic [RowWidth-1:0] wr_row, rd_row, rd_row_q;

  assign wr_data_pad = PadWidth'(wr_data_i);

  if (Rows > 1) begin : g_rows
    assign wr_row = RowWidth'(wr_addr_i >> MAddr);
    assign rd_row = RowWidth'(rd_addr_i >> MAddr);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic wen, ren;
    assign wen = wr_en_i && (wr_row == RowWidth'(r));
    assign ren = rd_en_i && (rd_row == RowWidth'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MWidth-1:0] rd;
      if (Sel == 0) begin : g_m0
        fakeregfile_128x64 u_ram (
          .wclk(clk_i),
          .rclk(clk_i),
          .wen_in(wen),
          .ren_in(ren),
          .waddr_in(MAddr'(wr_addr_i)),
          .raddr_in(MAddr'(rd_addr_i)),
          .wdata_in(wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end else if (Sel == 1) begin : g_m1
        fakeregfile_64x64 u_ram (
          .wclk(clk_i),
          .rclk(clk_i),
          .wen_in(wen),
          .ren_in(ren),
          .waddr_in(MAddr'(wr_addr_i)),
          .raddr_in(MAddr'(rd_addr_i)),
          .wdata_in(wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end else begin : g_m2
        fakeregfile_32x46 u_ram (
          .wclk(clk_i),
          .rclk(clk_i),
          .wen_in(wen),
          .ren_in(ren),
          .waddr_in(MAddr'(wr_addr_i)),
          .raddr_in(MAddr'(rd_addr_i)),
          .wdata_in(wr_data_pad[c*MWidth+:MWidth]),
          .wmask_in({MWidth{1'b1}}),
          .rdata_out(rd)
        );
      end
      assign rd_data_row[r][c*MWidth+:MWidth] = rd;
    end
  end

  assign rd_data_o = Width'(rd_data_row[rd_row_q]);

endmodule : jice_ram_2p_asap7
