// Reset synchronizer: asynchronous assertion, release synchronous to clk_i after two flops.
//
// The cell resets while any of its NumResets active-low inputs is low (their AND is the reset of
// both flops), so one cell per clock domain taking every reset input gives domains that always
// reset together. rst_no goes low as soon as an input goes low and rises two rising edges of
// clk_i after the last input rises. test_en_i passes the AND of the inputs straight through so
// that scan controls the reset.
module jice_rst_sync #(
  parameter int unsigned NumResets = 1
) (
  input  logic                 clk_i,
  input  logic [NumResets-1:0] rst_ni,
  input  logic                 test_en_i,
  output logic                 rst_no
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(NumResetsRange_A, NumResets >= 1, "NumResets must be at least 1")

  logic rst_n;
  logic meta_q;
  logic sync_q;

  assign rst_n = &rst_ni;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = test_en_i ? rst_n : sync_q;

endmodule : jice_rst_sync
