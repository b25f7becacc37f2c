// Synchronous FIFO with flop storage.
//
// Latency: an entry written on cycle t is visible at the output on cycle t+1. in_ready_o depends
// only on the fill level (no combinational path from out_ready_i), so Depth 1 accepts a new
// entry the cycle after the old one leaves and Depth >= 2 sustains one transfer per cycle.
// flush_i empties the FIFO; an input transfer in the same cycle is dropped.
// Handshakes: valid/ready on both sides; count_o is the fill level.
module jice_fifo #(
  parameter type         T     = logic,
  parameter int unsigned Depth = 2,
  localparam int unsigned CntWidth = $clog2(Depth + 1),
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                flush_i,
  // write side
  input  logic                in_valid_i,
  output logic                in_ready_o,
  input  T                    in_data_i,
  // read side
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output T                    out_data_o,
  // fill level
  output logic [CntWidth-1:0] count_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(DepthCheck_A, Depth >= 1, "Depth must be at least 1")

  T mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CntWidth-1:0] count_d;
  logic [CntWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o  = (count_q != CntWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) begin
        wr_ptr_d = next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_d = next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !push) begin
        count_d = count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage: written only on a push, no reset (datapath)
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // The fill level cannot exceed Depth by construction when Depth + 1 is a power of two
  if ((2 ** CntWidth) - 1 != Depth) begin : g_count_range
    `JICE_ASSERT(CountRange_A, count_q <= CntWidth'(Depth))
  end
  `JICE_ASSERT(NoPushWhenFull_A,
               !(in_valid_i && !in_ready_o && !flush_i) || count_q == CntWidth'(Depth))
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                            (out_data_o))

endmodule : jice_fifo
