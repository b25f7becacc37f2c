// Behaviour of an ASAP7 fakeregfile macro (one read and one write port), for simulation only.
//
// From the platform's Liberty view: on the rising edge of wclk_i, wen_i high writes the bits of
// wdata_i selected by wmask_i to waddr_i; on the rising edge of rclk_i, ren_i high reads raddr_i
// and rdata_o shows the word after the edge. After a read edge with ren_i low, rdata_o is
// undefined; so is a read of the address written at the same edge (the two clocks are one net in
// every use here, so a write enabled at the read edge is a write at that edge). Undefined is X in
// a 4-state simulator and, in Verilator (2-state), a new pseudo-random value on every such edge.
// An unknown enable or address in a 4-state simulator corrupts the array (write) or the output
// (read). The contents start undefined.
module jice_asap7_regfile_model #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  // write port
  input  logic                 wclk_i,
  input  logic                 wen_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic [Width-1:0]     wmask_i,  // bits written (high)
  // read port
  input  logic                 rclk_i,
  input  logic                 ren_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

  localparam int unsigned RandWords = (Width + 63) / 64;

  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rdata_q;
  logic [63:0]      rng_state;             // xorshift64 state of this instance
  bit               rng_seeded = 1'b0;

  // A new undefined word. Verilator draws $urandom from one generator shared with the
  // testbench, so the models keep their own, seeded from the instance path and +seed: the
  // stimulus of a test is then the same at the flop and at the macro mapping.
  function automatic logic [Width-1:0] undefined_word();
`ifdef VERILATOR
    logic [Width-1:0] value = '0;
    if (!rng_seeded) begin
      string       path = $sformatf("%m");
      int unsigned seed = 0;
      void'($value$plusargs("seed=%d", seed));
      rng_state = 64'hcbf2_9ce4_8422_2325 ^ (64'(seed) << 32);
      for (int i = 0; i < path.len(); i++) begin
        rng_state = (rng_state ^ 64'(path[i])) * 64'h0000_0100_0000_01b3;
      end
      rng_state  = rng_state | 64'd1;
      rng_seeded = 1'b1;
    end
    for (int unsigned i = 0; i < RandWords; i++) begin
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 7);
      rng_state = rng_state ^ (rng_state << 17);
      value     = (value << 64) ^ Width'(rng_state);
    end
    return value;
`else
    return 'x;
`endif
  endfunction

  always @(posedge wclk_i) begin
    if ($isunknown(wen_i) || (wen_i && $isunknown(waddr_i))) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        mem_q[i] <= 'x;
      end
    end else if (wen_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always @(posedge rclk_i) begin
    if (ren_i && !$isunknown(raddr_i) && !(wen_i && (waddr_i == raddr_i))) begin
      rdata_q <= mem_q[raddr_i];
    end else begin
      rdata_q <= undefined_word();
    end
  end

  assign rdata_o = rdata_q;

endmodule : jice_asap7_regfile_model
