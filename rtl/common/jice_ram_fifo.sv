// FIFO with RAM storage behind a three-entry flop output stage.
//
// Depth <= FlopMaxDepth with at most FlopMaxBits of storage builds a flop jice_fifo. Larger FIFOs
// keep the entries in a jice_ram_2p (arrays over the synthesis flow's 4,096-bit limit for flop
// arrays go to the register-file macros there) and prefetch them into a three-entry output FIFO,
// so that out_data_o comes from a register and the read sustains one entry per cycle. While the
// RAM and the read in flight are empty and the output stage has room, an input bypasses the RAM
// straight into the output stage. For entries of 8 bits or more every bank is clock-gated: the
// flop build's entries, the RAM's rows (flop mapping) and the three output entries, each through
// its own jice_clk_gate; narrower entries keep enables, as in jice_ram_2p.
// Latency: an entry written on cycle t is at the output on t+1 (bypass or flop build) or t+3
// (through the RAM). in_ready_o depends on registers only.
// Handshakes: valid/ready on both sides; count_o is the number of entries held. FewestMacros
// goes to the RAM (its macro grid choice).
module jice_ram_fifo #(
  parameter type          T            = logic,
  parameter int unsigned  Depth        = 64,
  parameter int unsigned  FlopMaxDepth = 16,
  parameter int unsigned  FlopMaxBits  = 4096,
  parameter bit           FewestMacros = 1'b0,
  localparam int unsigned CntWidth     = $clog2(Depth + 4)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                test_en_i,  // forces the clock gates open (scan)
  // write side
  input  logic                in_valid_i,
  output logic                in_ready_o,
  input  T                    in_data_i,
  // read side
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output T                    out_data_o,
  // entries held
  output logic [CntWidth-1:0] count_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(DepthRange_A, Depth >= 2, "Depth must be at least 2")

  // The flop entries are clock-gated from the width at which jice_ram_2p gates its rows
  localparam bit GateEntries = ($bits(T) >= 8);

  if ((Depth <= FlopMaxDepth) && (Depth * $bits(T) <= FlopMaxBits)) begin : g_flops
    localparam int unsigned FifoCntWidth = $clog2(Depth + 1);
    logic [FifoCntWidth-1:0] fifo_count;

    jice_fifo #(
      .T        (T),
      .Depth    (Depth),
      .ClockGate(GateEntries)
    ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (fifo_count)
    );

    assign count_o = CntWidth'(fifo_count);
  end else begin : g_ram
    localparam int unsigned Width = $bits(T);
    localparam int unsigned PtrWidth = $clog2(Depth);
    localparam int unsigned RamCntW = $clog2(Depth + 1);
    localparam int unsigned OutDepth = 3;
    localparam int unsigned OutCntW = $clog2(OutDepth + 1);

    logic [PtrWidth-1:0] wr_ptr_d;
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_d;
    logic [PtrWidth-1:0] rd_ptr_q;
    logic [RamCntW-1:0]  ram_cnt_d;
    logic [RamCntW-1:0]  ram_cnt_q;
    logic                rd_pend_q;   // RAM read issued last cycle: its data arrives now
    logic                bypass;      // input straight into the output stage
    logic                ram_wr;
    logic                ram_rd;
    logic [Width-1:0]    ram_rdata;
    logic                out_push;
    logic                out_push_ready;
    T                    out_push_data;
    logic [OutCntW-1:0]  out_cnt;

    function automatic logic [PtrWidth-1:0] ptr_after(logic [PtrWidth-1:0] ptr);
      return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    assign in_ready_o = (ram_cnt_q != RamCntW'(Depth));
    // Older entries are all in the output stage when the RAM and the read in flight are empty
    assign bypass     = in_valid_i && (ram_cnt_q == '0) && !rd_pend_q && out_push_ready;
    assign ram_wr     = in_valid_i && in_ready_o && !bypass;
    // A read is issued only when its data will find room: the output stage holds at most
    // out_cnt + rd_pend_q entries next cycle
    assign ram_rd     = (ram_cnt_q != '0) && ((32'(out_cnt) + 32'(rd_pend_q)) < OutDepth);
    assign out_push      = rd_pend_q || bypass;
    assign out_push_data = rd_pend_q ? T'(ram_rdata) : in_data_i;

    always_comb begin : p_ptrs
      wr_ptr_d  = ram_wr ? ptr_after(wr_ptr_q) : wr_ptr_q;
      rd_ptr_d  = ram_rd ? ptr_after(rd_ptr_q) : rd_ptr_q;
      ram_cnt_d = ram_cnt_q;
      if (ram_wr && !ram_rd) begin
        ram_cnt_d = ram_cnt_q + 1'b1;
      end else if (ram_rd && !ram_wr) begin
        ram_cnt_d = ram_cnt_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q  <= '0;
        rd_ptr_q  <= '0;
        ram_cnt_q <= '0;
        rd_pend_q <= 1'b0;
      end else begin
        wr_ptr_q  <= wr_ptr_d;
        rd_ptr_q  <= rd_ptr_d;
        ram_cnt_q <= ram_cnt_d;
        rd_pend_q <= ram_rd;
      end
    end

    // A read addresses only entries written in earlier cycles (ram_cnt_q counts them)
    jice_ram_2p #(
      .Depth       (Depth),
      .Width       (Width),
      .FewestMacros(FewestMacros)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .wr_en_i  (ram_wr),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .rd_en_i  (ram_rd),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rdata)
    );

    jice_fifo #(
      .T        (T),
      .Depth    (OutDepth),
      .ClockGate(GateEntries)
    ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_push_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_cnt)
    );

    assign count_o = CntWidth'(ram_cnt_q) + CntWidth'(rd_pend_q) + CntWidth'(out_cnt);

    `JICE_ASSERT(RamCount_A, ram_cnt_q <= RamCntW'(Depth))
    `JICE_ASSERT(OutRoom_A, rd_pend_q |-> out_push_ready)
    `JICE_ASSERT(BypassOrder_A, bypass |-> !rd_pend_q && (ram_cnt_q == '0))
  end

  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule : jice_ram_fifo
