// Spill register: a two-entry buffer that cuts the valid, data and ready paths.
//
// Latency one cycle; full throughput. in_ready_o comes from a register (entry B empty) and the
// output comes from entry A, so no combinational path crosses the cell in either direction.
// Handshakes: valid/ready on both sides.
module jice_spill_reg #(
  parameter type T = logic
) (
  input  logic clk_i,
  input  logic rst_ni,
  // input side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  // output side
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  `include "jice_assert.svh"

  T a_data_q;
  T b_data_q;
  logic a_full_d;
  logic a_full_q;
  logic b_full_d;
  logic b_full_q;
  logic a_load;
  logic b_load;
  logic a_from_b;

  // Entry A feeds the output. Entry B catches an input while A is stalled.
  assign out_valid_o = a_full_q;
  assign out_data_o  = a_data_q;
  assign in_ready_o  = !b_full_q;

  always_comb begin
    a_full_d = a_full_q;
    b_full_d = b_full_q;
    a_load   = 1'b0;
    b_load   = 1'b0;
    a_from_b = 1'b0;
    if (a_full_q && out_ready_i) begin
      // A leaves: refill from B if it holds data, else from the input
      if (b_full_q) begin
        a_from_b = 1'b1;
        b_full_d = 1'b0;
      end else begin
        a_load   = in_valid_i;
        a_full_d = in_valid_i;
      end
    end else if (!a_full_q) begin
      a_load   = in_valid_i && in_ready_o;
      a_full_d = in_valid_i && in_ready_o;
    end else if (in_valid_i && in_ready_o) begin
      // A stalled: the input goes to B
      b_load   = 1'b1;
      b_full_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_full_q <= 1'b0;
      b_full_q <= 1'b0;
    end else begin
      a_full_q <= a_full_d;
      b_full_q <= b_full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load) begin
      a_data_q <= in_data_i;
    end else if (a_from_b) begin
      a_data_q <= b_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_data_q <= in_data_i;
    end
  end

  `JICE_ASSERT(BOnlyWithA_A, b_full_q |-> a_full_q)
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule : jice_spill_reg
