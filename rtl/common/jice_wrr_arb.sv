// Weighted round-robin arbiter (grant only, no data).
//
// The granted requester keeps the grant for up to max(weight, 1) accepted grants while it
// requests; then, or when it stops requesting, the grant moves to the next requester in
// round-robin order. gnt_o is combinational from req_i and the state (no latency). A grant
// that is valid and not accepted holds on the next cycle while its requester keeps requesting,
// whatever the other requests and the weights do, so a valid/ready payload selected by it is
// stable until the transfer; when the requester drops its request the grant is recomputed.
// The turn accounting of a grant (continue the holder's turn or start a new turn) is decided
// in the cycle the grant is first given and applied when it is accepted, so a held grant
// never extends a turn past max(weight, 1). gnt_accept_i counts one grant.
module jice_wrr_arb #(
  parameter int unsigned N           = 2,
  parameter int unsigned WeightWidth = 4,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [N-1:0]           req_i,
  input  logic [WeightWidth-1:0] weight_i [N],
  output logic [N-1:0]           gnt_o,
  output logic [IdxWidth-1:0]    gnt_idx_o,
  output logic                   gnt_valid_o,
  input  logic                   gnt_accept_i
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(NCheck_A, N >= 1, "N must be at least 1")

  // current holder
  logic [IdxWidth-1:0] cur_d;
  logic [IdxWidth-1:0] cur_q;
  // grants accepted by the holder in this turn
  logic [WeightWidth-1:0] used_d;
  logic [WeightWidth-1:0] used_q;
  // requester of the grant held from the last cycle
  logic [IdxWidth-1:0] held_d;
  logic [IdxWidth-1:0] held_q;
  // the held grant continues the holder's turn
  logic held_cont_d;
  logic held_cont_q;
  // a valid grant was not accepted in the last cycle
  logic hold_d;
  logic hold_q;
  logic [WeightWidth-1:0] cur_weight;
  logic                   keep;
  logic                   use_held;
  logic                   cont;
  logic [IdxWidth-1:0]    next;
  logic                   next_valid;
  logic [IdxWidth-1:0]    gnt_idx;

  assign cur_weight = (weight_i[cur_q] == '0) ? WeightWidth'(1) : weight_i[cur_q];
  assign keep       = req_i[cur_q] && (used_q < cur_weight);
  assign use_held   = hold_q && req_i[held_q];

  // Next requester after the current holder, in round-robin order (the holder itself last)
  always_comb begin
    next       = cur_q;
    next_valid = 1'b0;
    for (int unsigned k = 1; k <= N; k++) begin
      logic [IdxWidth:0] i;
      i = {1'b0, cur_q} + (IdxWidth + 1)'(k);
      if (i >= (IdxWidth + 1)'(N)) begin
        i = i - (IdxWidth + 1)'(N);
      end
      if (!next_valid && req_i[i[IdxWidth-1:0]]) begin
        next       = i[IdxWidth-1:0];
        next_valid = 1'b1;
      end
    end
  end

  // A held grant keeps its requester and the turn decision of the cycle it was first given
  assign gnt_idx     = use_held ? held_q : (keep ? cur_q : next);
  assign cont        = use_held ? held_cont_q : keep;
  assign gnt_valid_o = use_held || keep || next_valid;
  assign gnt_idx_o   = gnt_idx;

  always_comb begin
    gnt_o          = '0;
    gnt_o[gnt_idx] = gnt_valid_o;
  end

  // Turn accounting on an accepted grant
  always_comb begin
    cur_d  = cur_q;
    used_d = used_q;
    if (gnt_valid_o && gnt_accept_i) begin
      if (cont) begin
        used_d = used_q + 1'b1;
      end else begin
        cur_d  = gnt_idx;
        used_d = WeightWidth'(1);
      end
    end
  end

  // Hold a valid grant that is not accepted, with its turn decision
  always_comb begin
    hold_d      = gnt_valid_o && !gnt_accept_i;
    held_d      = held_q;
    held_cont_d = held_cont_q;
    if (hold_d) begin
      held_d      = gnt_idx;
      held_cont_d = cont;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q       <= '0;
      used_q      <= '0;
      hold_q      <= 1'b0;
      held_q      <= '0;
      held_cont_q <= 1'b0;
    end else begin
      cur_q       <= cur_d;
      used_q      <= used_d;
      hold_q      <= hold_d;
      held_q      <= held_d;
      held_cont_q <= held_cont_d;
    end
  end

  `JICE_ASSERT_ONEHOT0(GntOneHot_A, gnt_o)
  `JICE_ASSERT(AcceptNeedsGrant_A, !gnt_accept_i || gnt_valid_o)
  `JICE_ASSERT(GntToRequester_A, !gnt_valid_o || req_i[gnt_idx])
  // A continued turn belongs to the current holder
  `JICE_ASSERT(ContIsHolder_A, !(gnt_valid_o && cont) || gnt_idx == cur_q)
  // A continued turn was below its weight when the grant was given: used_q cannot wrap
  `JICE_ASSERT(ContNoWrap_A, !(gnt_valid_o && cont) || used_q != '1)

endmodule : jice_wrr_arb
