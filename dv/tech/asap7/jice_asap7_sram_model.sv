// Behaviour of an ASAP7 single-port fakeram macro, for simulation only.
//
// From the platform's Liberty view: one port on the rising edge of clk_i. With ce_i high, we_i
// high writes wdata_i to addr_i (the whole word: the macros have no write mask) and we_i low
// reads addr_i; rdata_o shows the word after the edge. After an edge with ce_i low, or with a
// write, rdata_o is undefined: X in a 4-state simulator, in Verilator (2-state) a new
// pseudo-random value on every such edge, so a design that uses it fails its data checks. An
// unknown ce_i, we_i or address in a 4-state simulator corrupts the whole array. The contents
// start undefined.
module jice_asap7_sram_model #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,     // chip enable
  input  logic                 we_i,     // write (high) or read (low)
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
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

  always @(posedge clk_i) begin
    if ($isunknown({ce_i, we_i}) || (ce_i && $isunknown(addr_i))) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        mem_q[i] <= 'x;
      end
      rdata_q <= 'x;
    end else if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
      rdata_q       <= undefined_word();
    end else if (ce_i) begin
      rdata_q <= mem_q[addr_i];
    end else begin
      rdata_q <= undefined_word();
    end
  end

  assign rdata_o = rdata_q;

endmodule : jice_asap7_sram_model
