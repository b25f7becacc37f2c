// Order checker of every jice_ram_fifo instance, attached by the bind statement below
// (input-only, testbench only; listed in the crypto core unit test's and the top-level tests'
// file lists). Each entry pushed is recorded in order; each entry popped must be the oldest
// recorded one and no entry may be offered while none is recorded. Covers the flop build, the
// RAM path, the bypass into the output stage and the three-entry output stage alike, as the
// record is taken at the ports only. A reset drops the record (the FIFO is emptied by design).
module jice_ram_fifo_order_chk #(
  parameter type T = logic
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic in_ready_o,
  input T     in_data_i,
  input logic out_valid_o,
  input logic out_ready_i,
  input T     out_data_o
);

  T held[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held.delete();
    end else begin
      if (out_valid_o && (held.size() == 0)) begin
        $error("%m: output valid with no entry pushed");
      end
      if (out_valid_o && out_ready_i && (held.size() != 0)) begin
        if (out_data_o != held[0]) $error("%m: popped entry is not the oldest one pushed");
        void'(held.pop_front());
      end
      if (in_valid_i && in_ready_o) held.push_back(in_data_i);
    end
  end

endmodule : jice_ram_fifo_order_chk

bind jice_ram_fifo jice_ram_fifo_order_chk #(
  .T(T)
) u_order_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o)
);
