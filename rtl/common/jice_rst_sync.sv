// Reset synchronizer: asynchronous assertion, release synchronous to clk_i after two flops.
//
// rst_no goes low as soon as rst_ni goes low and rises two rising edges of clk_i after rst_ni
// rises. test_en_i passes rst_ni straight through so that scan controls the reset.
module jice_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic test_en_i,
  output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = test_en_i ? rst_ni : sync_q;

endmodule : jice_rst_sync
