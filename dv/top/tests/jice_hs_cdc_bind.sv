// Delivery checker of every jice_hs_cdc instance, attached by the bind statement below
// (input-only; testbench only, listed in the FILES of the reset tests). Each word the source
// takes is recorded; each word the destination hands on must be the oldest recorded one, so a
// word delivered twice, a word from before a source reset, or a word out of order fails at once.
// A reset of the source drops the record (words in flight at a reset are lost by design); a
// recorded word not delivered within MaxWaitCycles destination cycles is reported as lost.
module jice_hs_cdc_chk #(
  parameter type         T             = logic,
  parameter int unsigned MaxWaitCycles = 2000
) (
  input logic src_clk_i,
  input logic src_rst_ni,
  input logic src_valid_i,
  input logic src_ready_o,
  input T     src_data_i,
  input logic dst_clk_i,
  input logic dst_rst_ni,
  input logic dst_valid_o,
  input logic dst_ready_i,
  input T     dst_data_o
);

  import jice_env_pkg::jice_env_report;

  T                pending[$];
  longint unsigned waited;

  always @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      pending.delete();
    end else if (src_valid_i && src_ready_o) begin
      pending.push_back(src_data_i);
    end
  end

  always @(posedge dst_clk_i) begin
    if (dst_rst_ni && dst_valid_o && dst_ready_i) begin
      if (pending.size() == 0) begin
        jice_env_report::error($sformatf("%m: word delivered with none sent since reset"));
      end else begin
        if (dst_data_o != pending[0]) begin
          jice_env_report::error($sformatf("%m: delivered word differs from the oldest sent"));
        end
        void'(pending.pop_front());
      end
    end
    if (pending.size() == 0) waited = 0;
    else if (waited++ == MaxWaitCycles) begin
      jice_env_report::error($sformatf(
                             "%m: word sent but not delivered in %0d cycles", MaxWaitCycles));
    end
  end

endmodule : jice_hs_cdc_chk

bind jice_hs_cdc jice_hs_cdc_chk #(
  .T(T)
) u_hs_cdc_chk (
  .src_clk_i  (src_clk_i),
  .src_rst_ni (src_rst_ni),
  .src_valid_i(src_valid_i),
  .src_ready_o(src_ready_o),
  .src_data_i (src_data_i),
  .dst_clk_i  (dst_clk_i),
  .dst_rst_ni (dst_rst_ni),
  .dst_valid_o(dst_valid_o),
  .dst_ready_i(dst_ready_i),
  .dst_data_o (dst_data_o)
);
