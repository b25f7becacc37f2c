// AXI4 write-channel rule checker of the testbench, attached to the AW, W and B channels of a
// write master. Input only. Master rules: AW and W payload and valid held until the handshake,
// AWLEN at most 15 (AxiMaxBurstBeats), AWSIZE equal to log2(DataBytes), INCR bursts, no burst
// crossing a 4 KiB boundary. Rule of this design (write DMA specification, section "Bus side"):
// a burst's AW is issued only when all its beats are buffered, so while an accepted AW still
// waits for its last W beat a W beat is offered in every cycle (W may lead AW). Slave rule
// (checks the testbench slave itself): B payload and valid held until the handshake. Beats per
// burst, WLAST, strobes against the addressed buffers and response ordering are checked by
// jice_tb_axi_wr_slave, which pairs W bursts with AW commands.
`include "jice_assert.svh"
module jice_tb_axi_wr_checker
  import jice_pkg::jice_axi_ax_t;  // port types
  import jice_pkg::jice_axi_b_t;
  import jice_tb_dma_cfg_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  // write address
  input logic         aw_valid_i,
  input logic         aw_ready_i,
  input jice_axi_ax_t aw_i,
  // write data
  input logic         w_valid_i,
  input logic         w_ready_i,
  input jice_axi_w_t  w_i,
  // write response
  input logic         b_valid_i,
  input logic         b_ready_i,
  input jice_axi_b_t  b_i
);

  localparam int unsigned SizeLog2 = $clog2(DataBytes);

  // Page of the first and of the last byte of a burst of len + 1 beats
  function automatic logic crosses_page(logic [AddrWidth-1:0] addr, logic [7:0] len);
    logic [63:0] first;
    logic [63:0] last;
    first = 64'(addr) & ~64'(DataBytes - 1);
    last  = first + (64'(len) + 64'd1) * 64'(DataBytes) - 64'd1;
    return ((first ^ last) >> 12) != 64'd0;
  endfunction

  `JICE_ASSERT(AwStable_A, aw_valid_i && !aw_ready_i |=> aw_valid_i && $stable(aw_i))
  `JICE_ASSERT(WStable_A, w_valid_i && !w_ready_i |=> w_valid_i && $stable(w_i))
  `JICE_ASSERT(AwLen_A, aw_valid_i |-> aw_i.len < 8'(AxiMaxBurstBeats))
  `JICE_ASSERT(AwSize_A, aw_valid_i |-> aw_i.size == 3'(SizeLog2))
  // The unit benches give every queue the reset value of Q_PROT
  `JICE_ASSERT(AwProt_A, aw_valid_i |-> aw_i.prot == 3'b010)
  `JICE_ASSERT(AwBurst_A, aw_valid_i |-> aw_i.burst == AxiBurstIncr)
  `JICE_ASSERT(AwPage_A, aw_valid_i |-> !crosses_page(aw_i.addr, aw_i.len))
  `JICE_ASSERT(BStable_A, b_valid_i && !b_ready_i |=> b_valid_i && $stable(b_i))

  // AW handshakes minus W handshakes with WLAST: above zero while an accepted AW waits for the
  // rest of its burst
  int aw_ahead_d;
  int aw_ahead_q;

  assign aw_ahead_d = aw_ahead_q + int'(aw_valid_i && aw_ready_i) -
                      int'(w_valid_i && w_ready_i && w_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= 0;
    end else begin
      aw_ahead_q <= aw_ahead_d;
    end
  end

  `JICE_ASSERT(AwWholeBurst_A, (aw_ahead_q > 0) |-> w_valid_i)

endmodule : jice_tb_axi_wr_checker
