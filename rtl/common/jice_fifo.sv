// Synchronous FIFO with flop storage, clock-gated or with enable multiplexers.
//
// ClockGate = 1 (the default): each entry is clocked only in the cycle it is written, through its
// own jice_clk_gate opened by the push and the write pointer, so the storage has no feedback
// multiplexer; the push must settle before the rising edge like any D input. ClockGate = 0: the
// entries are on clk_i with a write enable, for entries narrow enough that a multiplexer per bit
// costs less than a gate (the instance says why). The control state is on clk_i with reset; the
// storage has no reset. Both variants behave the same at the ports, cycle for cycle.
// Latency: an entry written on cycle t is visible at the output on cycle t+1. in_ready_o depends
// only on the fill level (no combinational path from out_ready_i), so Depth 1 accepts a new
// entry the cycle after the old one leaves and Depth >= 2 sustains one transfer per cycle.
// flush_i empties the FIFO; an input transfer in the same cycle is dropped.
// Handshakes: valid/ready on both sides; count_o is the fill level; test_en_i opens every gate.
`include "jice_assert.svh"
module jice_fifo #(
  parameter type         T         = logic,
  parameter int unsigned Depth     = 2,
  parameter bit          ClockGate = 1'b1,  // one clock gate per entry instead of enables
  localparam int unsigned CntWidth = $clog2(Depth + 1),
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                test_en_i,  // forces the clock gates open for scan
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

  `JICE_STATIC_ASSERT(DepthCheck_A, Depth >= 1, "Depth must be at least 1")

  T                    mem[Depth];  // the entries, read at rd_ptr_q
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CntWidth-1:0] count_d;
  logic [CntWidth-1:0] count_q;
  logic                push;
  logic                pop;

  assign in_ready_o  = (count_q != CntWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem[rd_ptr_q];
  assign count_o     = count_q;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin : p_ptr
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
    end else begin
      if (push) begin
        wr_ptr_d = next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_d = next_ptr(rd_ptr_q);
      end
    end
  end

  always_comb begin : p_count
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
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

  // Storage: entry e takes the input when a push writes it (datapath, no reset)
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic entry_en;

    assign entry_en = push && (wr_ptr_q == PtrWidth'(e));

    jice_gated_reg #(
      .T        (T),
      .ClockGate(ClockGate)
    ) u_entry (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .en_i     (entry_en),
      .d_i      (in_data_i),
      .q_o      (mem[e])
    );
  end

  // The fill level cannot exceed Depth by construction when Depth + 1 is a power of two
  if ((2 ** CntWidth) - 1 != Depth) begin : g_count_range
    `JICE_ASSERT(CountRange_A, count_q <= CntWidth'(Depth))
  end
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                            (out_data_o))
  // The entry at the read pointer is never the one being written while it is read
  `JICE_ASSERT(NoWriteOverHead_A, push && out_valid_o |-> (wr_ptr_q != rd_ptr_q))

endmodule : jice_fifo
