// Round-robin stream arbiter of N valid/ready inputs onto one output.
//
// Combinational from inputs to output (no latency); add a spill register behind it to cut the
// path. The grant holds while the output is valid and not taken, so the output payload is stable
// until the transfer. With Lock set, the grant also holds after a transfer without in_last_i
// until the input's transfer with in_last_i (keeps a packet or a stream together). After a
// transfer the priority moves to the input after the granted one.
module jice_rr_arb #(
  parameter int unsigned N    = 2,
  parameter type         T    = logic,
  parameter bit          Lock = 1'b0,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // inputs
  input  logic [N-1:0]        in_valid_i,
  output logic [N-1:0]        in_ready_o,
  input  T                    in_data_i [N],
  input  logic [N-1:0]        in_last_i,
  // output
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output T                    out_data_o,
  output logic [IdxWidth-1:0] out_idx_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(NCheck_A, N >= 1, "N must be at least 1")

  // highest-priority input
  logic [IdxWidth-1:0] prio_d;
  logic [IdxWidth-1:0] prio_q;
  // input whose grant is held
  logic [IdxWidth-1:0] held_d;
  logic [IdxWidth-1:0] held_q;
  logic hold_d;
  logic hold_q;
  logic [IdxWidth-1:0] pick;
  logic                pick_valid;
  logic [IdxWidth-1:0] gnt_idx;
  logic                xfer;

  // Round-robin pick: first valid input at or after prio_q
  always_comb begin
    pick       = prio_q;
    pick_valid = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      logic [IdxWidth:0] i;
      i = {1'b0, prio_q} + (IdxWidth + 1)'(k);
      if (i >= (IdxWidth + 1)'(N)) begin
        i = i - (IdxWidth + 1)'(N);
      end
      if (!pick_valid && in_valid_i[i[IdxWidth-1:0]]) begin
        pick       = i[IdxWidth-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign gnt_idx     = hold_q ? held_q : pick;
  assign out_valid_o = hold_q ? in_valid_i[held_q] : pick_valid;
  assign out_data_o  = in_data_i[gnt_idx];
  assign out_idx_o   = gnt_idx;
  assign xfer        = out_valid_o && out_ready_i;

  always_comb begin
    in_ready_o          = '0;
    in_ready_o[gnt_idx] = out_ready_i && out_valid_o;
  end

  // Hold the grant while the output waits, and under Lock until the last transfer
  always_comb begin
    hold_d = hold_q;
    held_d = held_q;
    prio_d = prio_q;
    if (out_valid_o && !out_ready_i) begin
      hold_d = 1'b1;
      held_d = gnt_idx;
    end else if (xfer) begin
      if (Lock && !in_last_i[gnt_idx]) begin
        hold_d = 1'b1;
        held_d = gnt_idx;
      end else begin
        hold_d = 1'b0;
        prio_d = (32'(gnt_idx) == N - 1) ? '0 : gnt_idx + 1'b1;
      end
    end else if (!Lock) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
      held_q <= '0;
      hold_q <= 1'b0;
    end else begin
      prio_q <= prio_d;
      held_q <= held_d;
      hold_q <= hold_d;
    end
  end

  `JICE_ASSERT_ONEHOT0(ReadyOneHot_A, in_ready_o)
  `JICE_ASSERT(OutStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_idx_o))

endmodule : jice_rr_arb
