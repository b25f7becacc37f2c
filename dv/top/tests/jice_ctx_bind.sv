// Probe of the context store's key-load state, bound into every instance of jice_ctx by the
// bind statement below (read-only hierarchical references into the store): the store is in its
// H-power state (an install computes H = E(K, 0^128) and the powers while the context keeps
// serving its old key), the context of the operation in progress and each inline frame start
// taken (the frame's read of its context). Copied into the static
// members of jice_top_test_pkg::jice_ctx_probe on every core clock edge. Testbench only; listed
// in the FILES of the key tests and of the inline ECC and random tests.
module jice_ctx_bind (
  input logic       clk_i,
  input logic       rst_ni,
  // store state
  input logic       hpow_i,
  input logic [7:0] op_ctx_i,
  // inline frame start taken (the read of its context) and its context
  input logic       inl_start_i,
  input logic [7:0] inl_start_ctx_i
);

  import jice_top_test_pkg::jice_ctx_probe;

  initial jice_ctx_probe::present = 1'b1;

  always @(posedge clk_i) begin
    jice_ctx_probe::hpow   = rst_ni && hpow_i;
    jice_ctx_probe::op_ctx = op_ctx_i;
    if (rst_ni && hpow_i) jice_ctx_probe::hpow_cycles++;
    if (rst_ni && inl_start_i) jice_ctx_probe::inl_starts[inl_start_ctx_i]++;
  end

endmodule : jice_ctx_bind

bind jice_ctx jice_ctx_bind u_ctx_bind (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .hpow_i  (state_q == CS_HPOW),
  .op_ctx_i(8'(ctx_q)),
  .inl_start_i(inl_start_req_valid_i && inl_start_req_ready_o),
  .inl_start_ctx_i(8'(inl_start_req_i.ctx))
);
