// Concurrent SVA form of the jice_sched_wrr properties proved by jice_sched_wrr_fv.sv, run in
// simulation on random stimulus. Inputs are the cell's ports; the checker keeps the same
// reference (credits of the round, the holder, waiting counts, the grant of the last cycle) and
// asserts the same properties, written with |-> and |=>. It also asserts the stimulus side of
// the contract (a landed descriptor is work, an acceptance only with a grant), so the
// assumptions of the proof are checked to hold. Outputs give the run statistics to the test bench.
module jice_sched_wrr_sva #(
  parameter int unsigned N = 3,
  localparam int unsigned WeightWidth = 4,
  localparam int unsigned MaxWeight = (2 ** WeightWidth) - 1,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned MaxWait = (N > 1) ? MaxWeight * (2 * N - 3) : 0,
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2),
  localparam int unsigned RefWidth = WeightWidth + 2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [N-1:0]                  landed_i,
  input  logic [N-1:0]                  work_i,
  input  logic [N-1:0][WeightWidth-1:0] weight_i,
  input  logic [N-1:0]                  gnt_i,
  input  logic [IdxWidth-1:0]           gnt_idx_i,
  input  logic                          gnt_valid_i,
  input  logic                          gnt_accept_i,
  input  logic [N-1:0][WeightWidth-1:0] credit_i,
  // statistics
  output logic                          round_end_o,   // a round ends in this cycle
  output logic                          full_turn_o,   // 15th accepted grant of queue 0 in a row
  output logic                          held_accept_o, // a held grant accepted, another waiting
  output logic [WaitWidth-1:0]          wait_max_o
);

  logic                       accept;
  logic signed [RefWidth-1:0] ref_credit_q[N];
  logic [N-1:0]               ref_owed;
  logic [N-1:0]               cand;
  logic                       ref_round_end;
  logic [WaitWidth-1:0]       wait_q[N];
  logic                       gnt_wait_q;
  logic [IdxWidth-1:0]        gnt_idx_q;
  logic [WeightWidth-1:0]     run_q;
  logic                       wait_ok;
  logic [IdxWidth-1:0]        ref_holder_q;  // last accepted queue; after a round end the next
  logic [N-1:0]               ref_cand;      // landed and reference credit left
  logic                       ref_sel_valid;
  logic [IdxWidth-1:0]        ref_sel_idx;   // first reference candidate from the holder
  logic                       held_exp;      // the grant of the last cycle must be held

  assign accept = gnt_valid_i && gnt_accept_i;

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      ref_owed[q] = work_i[q] && (ref_credit_q[q] != '0);
      cand[q]     = landed_i[q] && (credit_i[q] != '0);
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

  assign held_exp = gnt_wait_q && ref_cand[gnt_idx_q];

  // Credits that can still be spent before a waiting queue q (see jice_sched_wrr_fv.sv): from the
  // holder up to q in round-robin order (seg_credit), or every other queue's (other_credit)
  localparam int unsigned SumWidth = $clog2(MaxWeight * N + MaxWait + 2);

  logic [SumWidth-1:0] seg_credit  [N];
  logic [SumWidth-1:0] other_credit[N];
  logic                wait_credit_ok;

  always_comb begin
    wait_credit_ok = 1'b1;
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
      if (ref_credit_q[q] != '0 && 32'(SumWidth'(wait_q[q]) + seg_credit[q]) > MaxWait) begin
        wait_credit_ok = 1'b0;
      end
      if (ref_credit_q[q] == '0 &&
          32'(SumWidth'(wait_q[q]) + other_credit[q]) > MaxWeight * (N - 1)) begin
        wait_credit_ok = 1'b0;
      end
      if (ref_credit_q[q] == '0 && 32'(ref_holder_q) == q && wait_q[q] != '0) begin
        wait_credit_ok = 1'b0;
      end
    end
  end
  assign round_end_o   = ref_round_end;
  assign full_turn_o   = accept && gnt_idx_i == '0 && run_q == WeightWidth'(MaxWeight - 1)
                       && (landed_i & ~gnt_i) != '0;
  assign held_accept_o = gnt_wait_q && accept && gnt_idx_i == gnt_idx_q && (cand & ~gnt_i) != '0;

  always_comb begin
    wait_ok    = 1'b1;
    wait_max_o = '0;
    for (int unsigned q = 0; q < N; q++) begin
      if (32'(wait_q[q]) > MaxWait) begin
        wait_ok = 1'b0;
      end
      if (wait_q[q] > wait_max_o) begin
        wait_max_o = wait_q[q];
      end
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
        if (ref_round_end) begin
          ref_credit_q[q] <= (weight_i[q] == '0) ? RefWidth'(1) : RefWidth'(weight_i[q]);
        end else if (accept && 32'(gnt_idx_i) == q) begin
          ref_credit_q[q] <= ref_credit_q[q] - 1'b1;
        end
        if (!landed_i[q] || (accept && 32'(gnt_idx_i) == q)) begin
          wait_q[q] <= '0;
        end else if (accept && 32'(wait_q[q]) <= MaxWait) begin
          wait_q[q] <= wait_q[q] + 1'b1;
        end
      end
      gnt_wait_q <= gnt_valid_i && !gnt_accept_i;
      gnt_idx_q  <= gnt_idx_i;
      if (ref_round_end) begin
        ref_holder_q <= (32'(ref_holder_q) == N - 1) ? '0 : ref_holder_q + 1'b1;
      end else if (accept) begin
        ref_holder_q <= gnt_idx_i;
      end
      if (accept) begin
        run_q <= (gnt_idx_i == '0) ? run_q + 1'b1 : '0;
      end
    end
  end

  // verilog_format: off  (one clause of a property per line)
  LandedIsWork_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (landed_i & ~work_i) == '0)
    else $error("%m: stimulus: landed %b without work %b", landed_i, work_i);

  AcceptWithGrant_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_accept_i |-> gnt_valid_i)
    else $error("%m: stimulus accepted without a grant");

  GntOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(gnt_i))
    else $error("%m: more than one grant");

  GntMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_i == (gnt_valid_i ? (N'(1) << gnt_idx_i) : '0))
    else $error("%m: gnt_o %b does not match gnt_idx_o and gnt_valid_o", gnt_i);

  GntToCandidate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_i |-> landed_i[gnt_idx_i] && credit_i[gnt_idx_i] != '0)
    else $error("%m: grant to %0d without a landed descriptor and credit", gnt_idx_i);

  GntWhenCandidate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_i == (cand != '0))
    else $error("%m: candidates %b, grant valid %0d", cand, gnt_valid_i);

  NoGntAtRoundEnd_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_round_end |-> !gnt_valid_i)
    else $error("%m: grant in the cycle the round ends");

  Hold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_i && !gnt_accept_i |=> !landed_i[$past(gnt_idx_i)]
    || (gnt_valid_i && gnt_idx_i == $past(gnt_idx_i)))
    else $error("%m: grant moved from %0d to %0d before it was accepted", $past(gnt_idx_i),
                gnt_idx_i);

  Order_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_exp && ref_sel_valid |-> gnt_valid_i && gnt_idx_i == ref_sel_idx)
    else $error("%m: grant %0d (valid %0d), round-robin order from holder %0d gives %0d",
                gnt_idx_i, gnt_valid_i, ref_holder_q, ref_sel_idx);

  WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_ok)
    else $error("%m: a queue waited for more than %0d accepted grants", MaxWait);

  WaitCredit_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_credit_ok)
    else $error("%m: a waiting count exceeds the credit bound of its queue");
  // verilog_format: on

  // Credits, over whole vectors (see doc/formal.rst on generate loops in Verilator)
  logic credit_ok;
  logic credit_nonneg;
  always_comb begin
    credit_ok     = 1'b1;
    credit_nonneg = 1'b1;
    for (int unsigned q = 0; q < N; q++) begin
      if (RefWidth'(credit_i[q]) != ref_credit_q[q]) begin
        credit_ok = 1'b0;
      end
      if (ref_credit_q[q] < 0) begin
        credit_nonneg = 1'b0;
      end
    end
  end

  // verilog_format: off  (one clause of a property per line)
  CreditNotNegative_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_nonneg)
    else $error("%m: a credit went below zero");

  CreditMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_ok)
    else $error("%m: credit_o differs from the credit rounds of the specification");
  // verilog_format: on

endmodule : jice_sched_wrr_sva
