// Concurrent SVA form of the GHASH properties of jice_ghash_take_fv.sv and jice_gcm_pend_fv.sv
// (dv/formal/pend_room), for Verilator: the claim of the inline take (InlTake_A, CheckTake set)
// and the stream assumptions of both proofs (HpowHold_A, HpowAhead_A), asserted here where the
// crypto core drives them. Attached to both streams of every jice_ghash instance by
// jice_ghash_take_bind.sv (input-only, testbench only), so the crypto core unit tests that list
// it check the proofs' environment as the core's H-power tables and AES output drive it. The
// same reference as the wrappers counts the first blocks taken whose H powers are not yet taken.
module jice_ghash_take_sva #(
  parameter int unsigned HpowBits  = 256,  // width of one stream's H-power set
  parameter bit          CheckTake = 1'b1  // the stream's blocks are always taken (inline)
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                blk_valid_i,   // blocks of the stream
  input logic                blk_ready_i,
  input logic                blk_first_i,
  input logic                hpow_valid_i,
  input logic                hpow_ready_i,
  input logic [HpowBits-1:0] hpow_i
);

  logic       first_take;
  logic       hpow_take;
  logic [3:0] firsts_q;  // first blocks taken whose powers have not been taken

  assign first_take = blk_valid_i && blk_ready_i && blk_first_i;
  assign hpow_take  = hpow_valid_i && hpow_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firsts_q <= '0;
    end else begin
      firsts_q <= firsts_q + 4'(first_take) - 4'(hpow_take);
    end
  end

  // verilog_format: off  (one clause of a property per line)
  if (CheckTake) begin : g_take
    InlTake_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_valid_i |-> blk_ready_i);
  end

  HpowHold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hpow_valid_i && !hpow_ready_i |=> hpow_valid_i && $stable(hpow_i));

  HpowAhead_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (blk_valid_i && blk_first_i) || (firsts_q != '0) |-> hpow_valid_i);
  // verilog_format: on

endmodule : jice_ghash_take_sva
