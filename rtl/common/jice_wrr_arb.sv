// Weighted round-robin arbiter (grant only, no data).
//
// The granted requester keeps the grant for up to max(weight, 1) accepted grants while it
// requests; then, or when it stops requesting, the grant moves to the next requester in
// round-robin order. gnt_o is combinational from req_i and the state. A grant that is not
// accepted can move when another requester raises its request ahead of it in round-robin
// order (a listed known issue); users sample the grant only with gnt_accept_i.
// gnt_accept_i counts one grant.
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

  logic [IdxWidth-1:0] cur_d, cur_q;  // current holder
  logic [WeightWidth-1:0] used_d, used_q;  // grants accepted by the holder in this turn
  logic [WeightWidth-1:0] cur_weight;
  logic                   keep;
  logic [IdxWidth-1:0]    next;
  logic                   next_valid;
  logic [IdxWidth-1:0]    gnt_idx;

  assign cur_weight = (weight_i[cur_q] == '0) ? WeightWidth'(1) : weight_i[cur_q];
  assign keep       = req_i[cur_q] && (used_q < cur_weight);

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

  assign gnt_idx     = keep ? cur_q : next;
  assign gnt_valid_o = keep || next_valid;
  assign gnt_idx_o   = gnt_idx;

  always_comb begin
    gnt_o          = '0;
    gnt_o[gnt_idx] = gnt_valid_o;
  end

  always_comb begin
    cur_d  = cur_q;
    used_d = used_q;
    if (gnt_valid_o && gnt_accept_i) begin
      if (keep) begin
        used_d = used_q + 1'b1;
      end else begin
        cur_d  = next;
        used_d = WeightWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= '0;
      used_q <= '0;
    end else begin
      cur_q  <= cur_d;
      used_q <= used_d;
    end
  end

  `JICE_ASSERT_ONEHOT0(GntOneHot_A, gnt_o)
  `JICE_ASSERT(AcceptNeedsGrant_A, !gnt_accept_i || gnt_valid_o)
  `JICE_ASSERT(GntToRequester_A, !gnt_valid_o || req_i[gnt_idx])

endmodule : jice_wrr_arb
