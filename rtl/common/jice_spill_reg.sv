// Spill register: two entries that cut the valid, data and ready paths, with a clear of the
// empty entries.
//
// in_ready_o comes from a register (entry B empty) and the output from entry A, so no
// combinational path crosses the cell in either direction. ClockGate = 1 (the default): each
// entry is clocked only in a cycle it is loaded or cleared, through its own jice_clk_gate, so it
// has no feedback multiplexer; ClockGate = 0: the entries are on clk_i with the same load
// conditions as enables, for narrow payloads (the instance says why). clear_i zeroes every entry
// that holds no valid data after this cycle (an entry that is empty, or leaves without a
// successor), so that stale copies of secret payload fields do not stay behind; an entry that
// holds or takes valid data is left alone. Tie it low where the payload holds no secret.
// Latency one cycle; full throughput.
// Handshakes: valid/ready on both sides; test_en_i opens every gate.
`include "jice_assert.svh"
module jice_spill_reg #(
  parameter type T         = logic,
  parameter bit  ClockGate = 1'b1  // one clock gate per entry instead of enables
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic test_en_i,  // forces the clock gates open for scan
  input  logic clear_i,    // zero the entries without valid data
  // input side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  // output side
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  T     a_data_d;
  T     a_data_q;
  T     b_data_d;
  T     b_data_q;
  logic a_full_d;
  logic a_full_q;
  logic b_full_d;
  logic b_full_q;
  logic a_load;
  logic b_load;
  logic a_from_b;
  logic a_en;
  logic b_en;

  // Entry A feeds the output. Entry B catches an input while A is stalled.
  assign out_valid_o = a_full_q;
  assign out_data_o  = a_data_q;
  assign in_ready_o  = !b_full_q;

  always_comb begin : p_ctrl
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

  // Next data: a load, a move from B, or zero when cleared. An entry that is empty after this
  // cycle is neither loaded nor refilled, so a clear never meets valid data.
  always_comb begin : p_data
    a_data_d = '0;
    if (a_load) begin
      a_data_d = in_data_i;
    end else if (a_from_b) begin
      a_data_d = b_data_q;
    end
    b_data_d = b_load ? in_data_i : '0;
  end

  assign a_en = a_load || a_from_b || (clear_i && !a_full_d);
  assign b_en = b_load || (clear_i && !b_full_d);

  // Datapath entries, no reset
  jice_gated_reg #(
    .T        (T),
    .ClockGate(ClockGate)
  ) u_a_reg (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (a_en),
    .d_i      (a_data_d),
    .q_o      (a_data_q)
  );

  jice_gated_reg #(
    .T        (T),
    .ClockGate(ClockGate)
  ) u_b_reg (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (b_en),
    .d_i      (b_data_d),
    .q_o      (b_data_q)
  );

  `JICE_ASSERT(BOnlyWithA_A, b_full_q |-> a_full_q)
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  // A cleared entry holds zero until it is loaded again
  `JICE_ASSERT(ClearA_A, clear_i && !a_full_d |=> (a_data_q == '0))
  `JICE_ASSERT(ClearB_A, clear_i && !b_full_d |=> (b_data_q == '0))

endmodule : jice_spill_reg
