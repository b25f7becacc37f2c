// Weighted round robin of the scheduler queues, by rounds of credit.
//
// At the start of a round every queue gets max(weight, 1) credits; a hand-over takes one credit
// of its queue. The grant goes to the first queue in round-robin order from the current holder
// (the holder first) that has a landed descriptor and credit left, so a holder keeps the grant
// for up to its credit. A queue with work (a descriptor not yet handed over) whose descriptors
// have not landed keeps its credit: the grant passes to the next queue with a landed descriptor
// and credit, and comes back to it in the same round. The round ends only when no queue with
// work has credit left; the new round starts with the queue after the last holder. Under
// saturation each queue therefore gets exactly max(weight, 1) hand-overs per round.
// Latency: gnt_o is combinational from the inputs and the state; the credit reload takes the
// cycle after the round ends (no grant in that cycle). A grant that is not accepted is held on
// the next cycle while its queue still has a landed descriptor, so the hand-over payload it
// selects is stable until the transfer.
// credit_o: credit left in the round per queue (fetch refills a queue at once while it is more
// than the descriptors the queue holds).
// Handshakes: gnt_valid_o with gnt_accept_i (one hand-over per accepted grant).
`include "jice_assert.svh"
module jice_sched_wrr #(
  parameter int unsigned N = 8,
  localparam int unsigned WeightWidth = 4,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // per queue: a landed descriptor may be handed over; a descriptor is not yet handed over
  input  logic [N-1:0]           landed_i,
  input  logic [N-1:0]           work_i,
  input  logic [WeightWidth-1:0] weight_i [N],
  // grant and its acceptance (one hand-over)
  output logic [N-1:0]           gnt_o,
  output logic [IdxWidth-1:0]    gnt_idx_o,
  output logic                   gnt_valid_o,
  input  logic                   gnt_accept_i,
  // credit left in the round
  output logic [WeightWidth-1:0] credit_o [N]
);

  `JICE_STATIC_ASSERT(NRange_A, N >= 1 && N <= 8, "N (Cfg.NumQueues) must be 1..8")

  logic [WeightWidth-1:0] credit_d    [N];
  logic [WeightWidth-1:0] credit_q    [N];
  logic [IdxWidth-1:0]    holder_d;  // queue of the last hand-over, or the round's first queue
  logic [IdxWidth-1:0]    holder_q;
  logic                   held_valid_d;  // a grant was given and not accepted last cycle
  logic                   held_valid_q;
  logic [IdxWidth-1:0]    held_idx_d;
  logic [IdxWidth-1:0]    held_idx_q;

  logic [N-1:0]           cand;  // landed descriptor and credit left
  logic [N-1:0]           owed;  // work and credit left: the round is not over
  logic                   round_end;
  logic                   sel_valid;
  logic [IdxWidth-1:0]    sel_idx;
  logic                   use_held;
  logic [IdxWidth-1:0]    gnt_idx;
  logic [IdxWidth-1:0]    holder_next;  // queue after the holder

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      cand[q] = landed_i[q] && (credit_q[q] != '0);
      owed[q] = work_i[q] && (credit_q[q] != '0);
    end
  end

  // A round ends when every queue with work has spent its credit (and some queue has work)
  assign round_end = !(|owed) && (|work_i);

  // First candidate in round-robin order from the holder, the holder itself first
  always_comb begin
    sel_valid = 1'b0;
    sel_idx   = holder_q;
    for (int unsigned k = 0; k < N; k++) begin
      logic [IdxWidth:0] i;
      i = {1'b0, holder_q} + (IdxWidth + 1)'(k);
      if (i >= (IdxWidth + 1)'(N)) begin
        i = i - (IdxWidth + 1)'(N);
      end
      if (!sel_valid && cand[i[IdxWidth-1:0]]) begin
        sel_valid = 1'b1;
        sel_idx   = i[IdxWidth-1:0];
      end
    end
  end

  assign use_held    = held_valid_q && cand[held_idx_q];
  assign gnt_idx     = use_held ? held_idx_q : sel_idx;
  assign gnt_valid_o = use_held || sel_valid;
  assign gnt_idx_o   = gnt_idx;
  assign holder_next = (32'(holder_q) == N - 1) ? '0 : holder_q + 1'b1;

  always_comb begin
    gnt_o          = '0;
    gnt_o[gnt_idx] = gnt_valid_o;
  end

  // Credit: reload at the round end, one credit per accepted grant
  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      credit_d[q] = credit_q[q];
      if (round_end) begin
        credit_d[q] = (weight_i[q] == '0) ? WeightWidth'(1) : weight_i[q];
      end else if (gnt_valid_o && gnt_accept_i && (gnt_idx == IdxWidth'(q))) begin
        credit_d[q] = credit_q[q] - 1'b1;
      end
      credit_o[q] = credit_q[q];
    end
  end

  // Holder: the granted queue; a new round starts after the last holder
  always_comb begin
    holder_d = holder_q;
    if (round_end) begin
      holder_d = holder_next;
    end else if (gnt_valid_o && gnt_accept_i) begin
      holder_d = gnt_idx;
    end
  end

  // Hold a grant that is not accepted
  always_comb begin
    held_valid_d = gnt_valid_o && !gnt_accept_i;
    held_idx_d   = held_valid_d ? gnt_idx : held_idx_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < N; q++) begin
        credit_q[q] <= '0;
      end
      holder_q     <= '0;
      held_valid_q <= 1'b0;
      held_idx_q   <= '0;
    end else begin
      for (int unsigned q = 0; q < N; q++) begin
        credit_q[q] <= credit_d[q];
      end
      holder_q     <= holder_d;
      held_valid_q <= held_valid_d;
      held_idx_q   <= held_idx_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT_ONEHOT0(GntOneHot_A, gnt_o)
  `JICE_ASSERT(AcceptNeedsGrant_A, !gnt_accept_i || gnt_valid_o)
  // A grant goes only to a queue with a landed descriptor and credit left in the round
  `JICE_ASSERT(GntToCandidate_A, !gnt_valid_o || (landed_i[gnt_idx] && (credit_q[gnt_idx] != '0)))
  // No grant in the reload cycle: every queue with work has spent its credit
  `JICE_ASSERT(NoGntAtRoundEnd_A, !(round_end && gnt_valid_o))
  // A grant not accepted stays with its queue while that queue still has a landed descriptor
  `JICE_ASSERT(GntHeld_A, gnt_valid_o && !gnt_accept_i |=> !landed_i[$past(gnt_idx)
                          ] || (gnt_valid_o && (gnt_idx == $past(gnt_idx))))
  // Input contract: a landed descriptor is work
  `JICE_ASSERT(LandedIsWork_A, (landed_i & ~work_i) == '0)
  for (genvar q = 0; q < N; q++) begin : g_chk
    // Credit rises only at a round end; within a round it falls by the queue's hand-overs
    `JICE_ASSERT(CreditRisesAtReload_A, (credit_d[q] <= credit_q[q]) || round_end)
  end
  // Work conserving: a grant whenever a queue has a landed descriptor and credit
  `JICE_ASSERT(GntWhenCandidate_A, gnt_valid_o == (|cand))
  // A credit never goes below zero: no hand-over is accepted from a queue without credit
  `JICE_ASSERT(CreditNotNegative_A, gnt_valid_o && gnt_accept_i |-> credit_q[gnt_idx] != '0)

`ifndef JICE_NO_ASSERT
  // Starvation bound: a queue that keeps a landed descriptor sees at most MaxWait accepted
  // grants of other queues before its own: the rest of the round (15 per other queue), then the
  // queues ahead of it in the next round (at most N - 2, as the round starts after the last
  // holder). dv/formal/sched_wrr proves the same bound through the ports.
  localparam int unsigned MaxWait = (N > 1) ? ((2 ** WeightWidth) - 1) * (2 * N - 3) : 0;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);

  logic [WaitWidth-1:0] chk_wait_d[N];
  logic [WaitWidth-1:0] chk_wait_q[N];

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      chk_wait_d[q] = chk_wait_q[q];
      if (!landed_i[q] || (gnt_valid_o && gnt_accept_i && 32'(gnt_idx) == q)) begin
        chk_wait_d[q] = '0;
      end else if (gnt_valid_o && gnt_accept_i && 32'(chk_wait_q[q]) <= MaxWait) begin
        chk_wait_d[q] = chk_wait_q[q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < N; q++) begin
        chk_wait_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < N; q++) begin
        chk_wait_q[q] <= chk_wait_d[q];
      end
    end
  end

  for (genvar q = 0; q < N; q++) begin : g_wait_chk
    `JICE_ASSERT(WaitBound_A, 32'(chk_wait_q[q]) <= MaxWait)
  end
`endif

endmodule : jice_sched_wrr
