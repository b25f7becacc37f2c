// AXI4 read-channel rule checker of the testbench, attached to the AR and R channels of a read
// master. Input only. Master rules: AR payload and valid held until the handshake, ARLEN at
// most 15 (AxiMaxBurstBeats), ARSIZE equal to log2(DataBytes), INCR bursts, no burst crossing a
// 4 KiB boundary, ARID below MaxIds (read IDs are burst slots, architecture specification,
// section "Interfaces between units"). Slave rules (checks the testbench slave itself): R payload
// and valid held until the handshake. Outstanding-burst count and ID reuse are checked by
// jice_tb_axi_rd_slave, which keeps the burst list.
`include "jice_assert.svh"
module jice_tb_axi_rd_checker
  import jice_pkg::jice_axi_ax_t;  // port type
  import jice_tb_dma_cfg_pkg::*;
#(
  parameter int unsigned MaxIds = 16
) (
  input logic         clk_i,
  input logic         rst_ni,
  // read address
  input logic         ar_valid_i,
  input logic         ar_ready_i,
  input jice_axi_ax_t ar_i,
  // read data
  input logic         r_valid_i,
  input logic         r_ready_i,
  input jice_axi_r_t  r_i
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

  `JICE_ASSERT(ArStable_A, ar_valid_i && !ar_ready_i |=> ar_valid_i && $stable(ar_i))
  `JICE_ASSERT(ArLen_A, ar_valid_i |-> ar_i.len < 8'(AxiMaxBurstBeats))
  `JICE_ASSERT(ArSize_A, ar_valid_i |-> ar_i.size == 3'(SizeLog2))
  `JICE_ASSERT(ArBurst_A, ar_valid_i |-> ar_i.burst == AxiBurstIncr)
  // The unit benches give every queue the reset value of Q_PROT
  `JICE_ASSERT(ArProt_A, ar_valid_i |-> ar_i.prot == 3'b010)
  `JICE_ASSERT(ArPage_A, ar_valid_i |-> !crosses_page(ar_i.addr, ar_i.len))
  `JICE_ASSERT(ArId_A, ar_valid_i |-> 32'(ar_i.id) < MaxIds)
  `JICE_ASSERT(RStable_A, r_valid_i && !r_ready_i |=> r_valid_i && $stable(r_i))

endmodule : jice_tb_axi_rd_checker
