// Formal wrapper of jice_sched_wrr (the scheduler's weighted round robin) for SymbiYosys through
// the read_slang frontend.
//
// Inputs free: landed and work per queue, the 4-bit weights (any change on any cycle) and the
// acceptance. Assumptions: reset in the first cycle, a landed descriptor is work, an acceptance
// only with a grant (the cell's input contract). The reference follows the credit rounds of the
// specification (scheduler document, "Queue selection and inline priority"): at a round end
// every queue gets max(weight, 1) credits and the holder moves to the next queue; an accepted
// grant takes one credit of its queue and makes it the holder; a round ends when no queue with
// work has credit left. Assertions, one expression each ($past instead of |=>): gnt_o one-hot
// and matching gnt_idx_o and gnt_valid_o; a grant only to a queue with a landed descriptor and
// credit, and whenever there is one; none at a round end; credit_o equal to the reference,
// never negative; a refused grant held while its queue keeps a landed descriptor, else the first
// such queue with credit in round-robin order from the holder (Order_A); a queue that keeps a
// landed descriptor sees at most MaxWait = 15 * (2N - 3) accepted grants of others before its
// own (WaitBound_A), with its inductive form on the reference state (WaitCredit_A).
// jice_sched_wrr_sva.sv holds the same properties as concurrent SVA for Verilator.
module jice_sched_wrr_fv #(
  parameter int unsigned N = 3,
  localparam int unsigned WeightWidth = 4,  // fixed by jice_sched_wrr (Q_CTRL.WEIGHT)
  localparam int unsigned MaxWeight = (2 ** WeightWidth) - 1,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned MaxWait = (N > 1) ? MaxWeight * (2 * N - 3) : 0,
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2),
  localparam int unsigned RefWidth = WeightWidth + 2  // signed: shows a credit below zero
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic [N-1:0]                  landed_i,
  input logic [N-1:0]                  work_i,
  input logic [N-1:0][WeightWidth-1:0] weight_i,
  input logic                          gnt_accept_i
);

  logic [WeightWidth-1:0] weight[N];
  logic [N-1:0]           gnt;
  logic [IdxWidth-1:0]    gnt_idx;
  logic                   gnt_valid;
  logic [WeightWidth-1:0] credit[N];

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      weight[q] = weight_i[q];
    end
  end

  jice_sched_wrr #(
    .N(N)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .landed_i    (landed_i),
    .work_i      (work_i),
    .weight_i    (weight),
    .gnt_o       (gnt),
    .gnt_idx_o   (gnt_idx),
    .gnt_valid_o (gnt_valid),
    .gnt_accept_i(gnt_accept_i),
    .credit_o    (credit)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------------
  // The initializer marks the first cycle of the proof (formal only; no hardware relies on it)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
    LandedIsWork_M : assume ((landed_i & ~work_i) == '0);
    AcceptWithGrant_M : assume (!gnt_accept_i || gnt_valid);
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reference: credits of the round, waiting counts
  // ---------------------------------------------------------------------------------------------
  logic                        accept;
  logic signed [RefWidth-1:0]  ref_credit_d[N];
  logic signed [RefWidth-1:0]  ref_credit_q[N];
  logic [N-1:0]                ref_owed;  // work and credit left
  logic [N-1:0]                cand;      // landed and credit left, from the outputs
  logic                        ref_round_end;
  logic [WaitWidth-1:0]        wait_d[N];
  logic [WaitWidth-1:0]        wait_q[N];
  logic                        gnt_wait_q;  // a grant valid and not accepted in the last cycle
  logic [IdxWidth-1:0]         gnt_idx_q;
  logic [WeightWidth-1:0]      run_d;  // accepted grants of queue 0 in a row (cover only)
  logic [WeightWidth-1:0]      run_q;
  logic [IdxWidth-1:0]         ref_holder_d;  // last accepted queue; after a round end the next
  logic [IdxWidth-1:0]         ref_holder_q;
  logic [N-1:0]                ref_cand;  // landed and reference credit left
  logic                        ref_sel_valid;
  logic [IdxWidth-1:0]         ref_sel_idx;  // first reference candidate from the holder
  logic                        held_exp;  // the grant of the last cycle must be held

  assign accept = gnt_valid && gnt_accept_i;

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      ref_owed[q] = work_i[q] && (ref_credit_q[q] != '0);
      cand[q]     = landed_i[q] && (credit[q] != '0);
    end
  end

  assign ref_round_end = !(|ref_owed) && (|work_i);

  // Round-robin order from the holder, the holder first
  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      ref_cand[q] = landed_i[q] && (ref_credit_q[q] != '0);
    end
    ref_sel_valid = 1'b0;
    ref_sel_idx   = '0;
    for (int unsigned k = 0; k < N; k++) begin
      logic [IdxWidth:0] q;
      q = {1'b0, ref_holder_q} + (IdxWidth + 1)'(k);
      if (q >= (IdxWidth + 1)'(N)) begin
        q = q - (IdxWidth + 1)'(N);
      end
      if (!ref_sel_valid && ref_cand[q[IdxWidth-1:0]]) begin
        ref_sel_valid = 1'b1;
        ref_sel_idx   = q[IdxWidth-1:0];
      end
    end
  end

  always_comb begin
    ref_holder_d = ref_holder_q;
    if (ref_round_end) begin
      ref_holder_d = (32'(ref_holder_q) == N - 1) ? '0 : ref_holder_q + 1'b1;
    end else if (accept) begin
      ref_holder_d = gnt_idx;
    end
  end

  assign held_exp = gnt_wait_q && ref_cand[gnt_idx_q];

  // Credits that can still be spent before a waiting queue q, by the specification: while q has
  // credit, only the queues from the holder up to q in round-robin order can be granted
  // (seg_credit); while q has none, every other queue's credit of this round (other_credit).
  // The lemmas below bound the waiting count by them; they make WaitBound_A inductive.
  localparam int unsigned SumWidth = $clog2(MaxWeight * N + MaxWait + 2);

  logic [SumWidth-1:0] seg_credit  [N];
  logic [SumWidth-1:0] other_credit[N];

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      logic in_seg;
      seg_credit[q]   = '0;
      other_credit[q] = '0;
      in_seg          = 1'b1;
      for (int unsigned k = 0; k < N; k++) begin
        logic [IdxWidth:0] p;
        p = {1'b0, ref_holder_q} + (IdxWidth + 1)'(k);
        if (p >= (IdxWidth + 1)'(N)) begin
          p = p - (IdxWidth + 1)'(N);
        end
        if (32'(p) == q) begin
          in_seg = 1'b0;
        end
        if (in_seg) begin
          seg_credit[q] = seg_credit[q] + SumWidth'(ref_credit_q[p[IdxWidth-1:0]]);
        end
        if (32'(p) != q) begin
          other_credit[q] = other_credit[q] + SumWidth'(ref_credit_q[p[IdxWidth-1:0]]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      ref_credit_d[q] = ref_credit_q[q];
      if (ref_round_end) begin
        ref_credit_d[q] = (weight_i[q] == '0) ? RefWidth'(1) : RefWidth'(weight_i[q]);
      end else if (accept && 32'(gnt_idx) == q) begin
        ref_credit_d[q] = ref_credit_q[q] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      wait_d[q] = wait_q[q];
      if (!landed_i[q] || (accept && 32'(gnt_idx) == q)) begin
        wait_d[q] = '0;
      end else if (accept && 32'(wait_q[q]) <= MaxWait) begin
        wait_d[q] = wait_q[q] + 1'b1;
      end
    end
  end

  always_comb begin
    run_d = run_q;
    if (accept) begin
      run_d = (gnt_idx == '0) ? run_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < N; q++) begin
        ref_credit_q[q] <= '0;
        wait_q[q]       <= '0;
      end
      gnt_wait_q   <= 1'b0;
      gnt_idx_q    <= '0;
      run_q        <= '0;
      ref_holder_q <= '0;
    end else begin
      for (int unsigned q = 0; q < N; q++) begin
        ref_credit_q[q] <= ref_credit_d[q];
        wait_q[q]       <= wait_d[q];
      end
      gnt_wait_q   <= gnt_valid && !gnt_accept_i;
      gnt_idx_q    <= gnt_idx;
      run_q        <= run_d;
      ref_holder_q <= ref_holder_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  // verilog_format: off  (one clause of a property per line)
  GntOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt & (gnt - 1'b1)) == '0);

  GntMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt == (gnt_valid ? (N'(1) << gnt_idx) : '0));

  GntToCandidate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !gnt_valid || (landed_i[gnt_idx] && credit[gnt_idx] != '0));

  GntWhenCandidate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid == (cand != '0));

  NoGntAtRoundEnd_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ref_round_end && gnt_valid));

  Hold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(gnt_wait_q && landed_i[gnt_idx_q]) || (gnt_valid && gnt_idx == gnt_idx_q));

  Order_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_exp || !ref_sel_valid || (gnt_valid && gnt_idx == ref_sel_idx));

  for (genvar q = 0; q < N; q++) begin : g_queue
    CreditNotNegative_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_credit_q[q] >= 0);

    CreditMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      RefWidth'(credit[q]) == ref_credit_q[q]);

    WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wait_q[q]) <= MaxWait);

    // Lemma (the inductive form of the bound): a queue with credit left waits at most for the
    // credit ahead of it in round-robin order; without credit, for the other queues' credit of
    // the round, then in the next round for at most N - 2 queues (the round starts after the
    // last holder); as the last holder without credit, it has seen no grant since its own.
    WaitCredit_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_credit_q[q] == '0 || 32'(SumWidth'(wait_q[q]) + seg_credit[q]) <= MaxWait)
      && (ref_credit_q[q] != '0
          || 32'(SumWidth'(wait_q[q]) + other_credit[q]) <= MaxWeight * (N - 1))
      && (ref_credit_q[q] != '0 || 32'(ref_holder_q) != q || wait_q[q] == '0));
  end

  // Reachability (cover runs): the bound is reached; a full turn of weight 15; a held grant
  // accepted after a wait while another queue is a candidate; a round end
  WaitMax_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wait_q[0]) == MaxWait && accept && gnt_idx == '0);

  FullTurn_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    run_q == WeightWidth'(MaxWeight - 1) && accept && gnt_idx == '0 && (landed_i & ~gnt) != '0);

  HeldAccept_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_wait_q && accept && gnt_idx == gnt_idx_q && (cand & ~gnt) != '0);

  RoundEnd_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    ref_round_end && work_i == '1);
  // verilog_format: on

endmodule : jice_sched_wrr_fv
