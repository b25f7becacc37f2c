// Two-flop synchronizer for level signals entering the clock domain of clk_i.
//
// Latency two cycles of clk_i. Each bit is synchronized on its own: use it only for single bits
// or for buses that change one bit at a time (Gray code); multi-bit data crosses through
// jice_hs_cdc. Reset value ResetValue on both flops.
module jice_sync #(
  parameter int unsigned     Width      = 1,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] d_i,
  output logic [Width-1:0] q_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(WidthCheck_A, Width >= 1, "Width must be at least 1")

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule : jice_sync
